#ifndef BJ_MODEL_H
#define BJ_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* bjm_feed result bits */
#define BJM_REQUEST 0x1
#define BJM_DIR_SHIFT 1
#define BJM_EVENT 0x8
#define BJM_FAIL 0x10

void bjm_reset(int nch);
int bjm_feed(int channel, int flags, const int *sums, long long first_index, int length,
             int jumps, int slews, int cfg, int enable, int replica, int trk_word);
int bjm_status(int channel);
int bjm_passed(int channel);
long long bjm_event_word(int word);

#ifdef __cplusplus
}
#endif

#endif
