#ifndef TRK_LOOP_H
#define TRK_LOOP_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define TRK_CFG_WORDS 10
#define TRK_RECORD_WORDS 16
#define TRK_EVENT_WORDS 8
#define TRK_UPDATE_LEAD 16384
#define TRK_MAX_EVENTS 4

/* dump flags */
#define TRK_FLAG_PARTIAL 0x01
#define TRK_FLAG_START 0x02
#define TRK_FLAG_MODE_APPLIED 0x04
#define TRK_FLAG_LATE_UPDATE 0x08
#define TRK_FLAG_JUMPED 0x10
#define TRK_FLAG_SLEWED 0x20
#define TRK_FLAG_GPS 0x40

/* configuration words */
#define TRK_CFG_CTRL 0
#define TRK_CFG_DLL_K1 1
#define TRK_CFG_DLL_K2 2
#define TRK_CFG_PLL_K1 3
#define TRK_CFG_PLL_K2 4
#define TRK_CFG_PLL_K3 5
#define TRK_CFG_FLL_K1 6
#define TRK_CFG_LOCK 7
#define TRK_CFG_OVR_CODE 8
#define TRK_CFG_OVR_CARR 9

/* events */
#define TRK_EVT_CODE_LOCK 0x10
#define TRK_EVT_CODE_UNLOCK 0x11
#define TRK_EVT_PHASE_LOCK 0x12
#define TRK_EVT_PHASE_UNLOCK 0x13

enum { TRK_PULL_IN, TRK_LOCKED, TRK_LOST };
enum { TRK_MODE_FLL, TRK_MODE_FLL_PLL, TRK_MODE_PLL };

typedef struct {
  int channel;
  int32_t sums[12];
  uint64_t first_index;
  uint32_t length;
  uint64_t code_phase;
  uint32_t epoch;
  uint32_t second;
  uint32_t jumps;
  uint32_t slews;
  uint32_t code_rate;
  uint32_t carr_rate;
  uint32_t flags;
} trk_dump_t;

typedef struct {
  int done;
  int polarity;
  uint32_t sec_code;
} trk_sync_t;

typedef struct {
  uint32_t code_rate;
  uint32_t carr_rate;
  int jump;
  uint64_t not_before;
} trk_update_t;

typedef struct {
  trk_update_t update;
  uint32_t loop_code_rate;
  uint32_t loop_carr_rate;
  int override;
  uint64_t words[5];
  int events;
  int event_code[TRK_MAX_EVENTS];
  uint16_t status;
} trk_result_t;

typedef struct {
  int initialized;
  int break_flag;
  uint16_t status;

  int64_t vel;
  int64_t acc;
  int64_t code_int;
  uint32_t code_res;
  uint32_t carr_res;
  int32_t phi_last;
  int32_t e_last;

  int code_state;
  int code_counter;
  int phase_lock;
  int phase_counter;
  int mode;
  int fll_counter;

  int coh_count;
  int coh_length;
  int32_t coh_sum[6];

  int32_t theta_prev;
  int theta_valid;
  int theta_wiped;

  int32_t prev_prompt[2];
  int prev_prompt_valid;

  uint32_t r;
  int32_t lm;

  int step_pending;
  int step_dir;
  int jump_pending;
  int unverified;
} trk_loop_t;

/* channel state */
void trk_loop_reset(trk_loop_t *loop);
void trk_loop_bump(trk_loop_t *loop, int dir);
void trk_loop_step(trk_loop_t *loop, int dir);
void trk_loop_restart(trk_loop_t *loop);
void trk_loop_overrun(trk_loop_t *loop);
/* bj_verified bit of the channel at dispatch; a reset channel reads as verified */
void trk_loop_verify(trk_loop_t *loop, int verified);
uint16_t trk_loop_status(const trk_loop_t *loop);

/* dumps: a partial dump takes the record path only, a full dump runs the loops */
void trk_loop_partial(trk_loop_t *loop, const trk_dump_t *dump);
void trk_loop_run(trk_loop_t *loop, const trk_dump_t *dump, const uint32_t cfg[TRK_CFG_WORDS],
                  const trk_sync_t *sync, trk_result_t *result);

/* records; result is NULL for a partial dump */
void trk_dump_record(const trk_dump_t *dump, const trk_result_t *result, uint64_t record[TRK_RECORD_WORDS]);
void trk_event_record(const trk_dump_t *dump, const trk_result_t *result, int code,
                      uint64_t event[TRK_EVENT_WORDS]);

/* arithmetic blocks, shared with the testbenches */
int32_t trk_cordic_angle(int32_t x, int32_t y, int32_t *magnitude);
int32_t trk_cordic_divide(int32_t x, int32_t y);
int32_t trk_ndiff(uint64_t a, uint64_t b);
void trk_normalize(const int32_t *in, int count, int32_t *out);
int64_t trk_term(uint32_t coefficient, int32_t x);
int64_t trk_aid(int64_t vel);
uint32_t trk_cn0(uint32_t r, int gps);

#ifdef __cplusplus
}
#endif

#endif
