#ifndef DM_MODEL_H
#define DM_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define MODEL_CHANNELS 32
#define MODEL_CODE_WORDS 13824
#define MODEL_RECORD_WORDS 16
#define MODEL_RINGS 4
#define MODEL_IFM_LATENCY 1032

#define RING_MEAS 0
#define RING_DUMP 1
#define RING_ACQ 2
#define RING_EVENT 3

#define REC_MEAS 1
#define REC_DUMP 2
#define REC_ACQ 3
#define REC_EVENT 4
#define REC_FRONT_END 6

#define OP_START 1
#define OP_STOP 2
#define OP_SLEW 3
#define OP_MODE 4

#define EVT_CODE_LOCK 0x10
#define EVT_CODE_UNLOCK 0x11
#define EVT_PHASE_LOCK 0x12
#define EVT_PHASE_UNLOCK 0x13
#define EVT_START_LATE 0x14
#define EVT_UPDATE_LATE 0x15
#define EVT_RUN_REFUSED 0x16

/* engine dump flags */
#define DUMP_PARTIAL 0x01
#define DUMP_START 0x02
#define DUMP_MODE_APPLIED 0x04
#define DUMP_LATE_UPDATE 0x08
#define DUMP_JUMPED 0x10
#define DUMP_SLEWED 0x20
#define DUMP_GPS 0x40

#define MODEL_ALTERNATES 4

/* a record word whose value depends on cycle timing that the model does not keep
   may take one of the alternates instead, and the loose bits of word 0 either value */
typedef struct {
  int ring;
  int words;
  uint64_t word[MODEL_RECORD_WORDS];
  uint64_t loose_word0;
  int alternate_word;
  int alternates;
  uint64_t alternate[MODEL_ALTERNATES];
} record_t;

typedef struct {
  uint32_t fraction;
  uint32_t chip;
  uint32_t code_count;
  uint32_t second;
} code_phase_t;

typedef struct {
  int channel;
  int32_t sums[12];
  uint64_t first_index;
  uint32_t length;
  code_phase_t phase;
  uint32_t jumps;
  uint32_t slews;
  uint32_t code_rate;
  int32_t carr_rate;
  uint32_t flags;
  uint32_t run;
} dump_t;

typedef struct {
  int channel;
  uint32_t code_rate;
  int32_t carr_rate;
  int jump;
  uint64_t not_before;
} update_t;

/* the loop fields of an APPLY, which travel with its MODE command; number 0 for a MODE without them */
typedef struct {
  uint32_t number;
  uint32_t words[10];
  uint32_t ch_mode;
  uint32_t ch_bj;
} loop_set_t;

typedef struct {
  int channel;
  uint64_t index;
  code_phase_t phase;
  uint64_t carrier;
  uint32_t code_rate;
  int32_t carr_rate;
  uint32_t slews;
  uint32_t jumps;
  int running;
  int gps;
} latch_t;

/* code memory */
void model_code_store(int word, uint32_t value);
int model_code_chip(int slot, int chip);

/* engines */
void engine_reset(void);
int engine_command(int op, int channel, uint64_t index, uint64_t start_index, code_phase_t phase,
                   uint32_t carr_phase, uint32_t code_rate, int32_t carr_rate, uint64_t mode, int64_t slew,
                   const loop_set_t *set);
void engine_sample(uint64_t index, int sample_i, int sample_q, int latch_now);
void engine_update(const update_t *update);
int engine_running(int channel);
int engine_slew_pending(int channel);
uint32_t engine_run_issued(int channel);
void engine_channel_state(int channel, code_phase_t *phase, uint64_t *carrier, uint32_t *code_rate,
                          int32_t *carr_rate);

/* loop processor */
void trk_reset(void);
void trk_config(int channel, int word, uint32_t value);
void trk_set_sync(int channel, int done, int polarity);
void trk_set_secondary_code(int index, uint32_t code);
void trk_set_secondary_select(int channel, int index);
void trk_dump(const dump_t *dump);
void trk_restart(int channel, uint32_t run);
uint32_t trk_status(int channel);

/* outputs of the units, consumed by the top */
void model_emit_dump_record(const record_t *record);
void model_emit_stale_dump_record(const record_t *record);
void model_emit_event(int channel, int code, uint64_t index, const uint64_t *words);
void model_emit_event_record(const record_t *record);
void model_emit_update(const update_t *update);
void model_emit_latch(const latch_t *latch);
void model_emit_mode_applied(int channel, const loop_set_t *set);
void model_emit_run(int channel, uint32_t tag);

/* measurement epochs */
#define TIME_EPOCH_ACCEPTED 1
#define TIME_EPOCH_DROPPED 2
void time_reset(int channels);
int time_sample(uint64_t index);
void time_latch(const latch_t *latch);
void time_start(uint64_t origin, uint64_t index, long long cycle);
void time_stop(uint64_t index);
void time_apply(uint32_t period, uint64_t index);
void model_status_changed(int channel, uint64_t index, uint32_t status);
void model_emit_meas_record(const record_t *record);
int time_armed_at(long long cycle);
uint64_t time_epoch_index_at(long long cycle);
void time_front_end_record(int flags, const uint64_t *words, uint64_t epoch);

/* registers */
int regs_mode_applied(int channel, const loop_set_t *set);
void regs_meas_event(int late, int epoch, int dropped);
void regs_start_late(int channel);
void regs_run_refused(int channel);
void regs_ifm_irq(void);
int regs_start_refused(int channel);
uint32_t regs_value(uint32_t address);
void regs_pps_fired(uint32_t qerr);
void regs_pps_skipped(void);
void regs_pps_armed(int armed);
void regs_tm_mark(uint64_t index, uint32_t fraction);
void regs_tm_missed(uint32_t missed);
void regs_chan_status(int unit, int channel, uint64_t index, uint32_t value);
void regs_irq_event(int bit, uint64_t index);

/* bump-jump and sync units */
#define DM_MODEL_JUMP_LATE 1
#define DM_MODEL_JUMP_EARLY 2
void model_emit_chan_record(const record_t *record);
void bj_reset(void);
int bj_feed(const dump_t *dump, uint32_t trk_word);
int bj_verified(int channel);
uint32_t bj_status(int channel);
void sync_reset(void);
void sync_feed(const dump_t *dump, uint32_t trk_word);
void sync_queue_drain(void);
void sync_run(int channel);
int sync_open_symbols(int channel);
uint32_t sync_next_number(int channel);
uint32_t sync_status(int channel);
int sync_slews_sent(void);
void sync_slew_arrival(uint64_t index);
int sync_request_unseen(void);
int chan_secondary_select(int channel);
void chan_set_step(int channel, int dir);
int chan_fault_count(void);
const char *chan_fault_reason(void);

/* PPS and time mark */
void pps_global_apply(int mode, long long cycle);
void pps_arm(uint64_t time_hi, uint32_t time_lo, uint32_t time_frac, long long handshake);

#ifdef __cplusplus
}
#endif

#endif
