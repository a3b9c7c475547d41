#ifndef SYNC_MODEL_H
#define SYNC_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define SYNC_CHANNELS 32
#define SYNC_CHIPS 25
#define SYNC_SYMBOLS 16
#define SYNC_RECORD_WORDS 8
#define SYNC_QUEUE_LIMIT 4096

enum {
  SYNC_SEARCH,
  SYNC_CONFIRM,
  SYNC_SLEW,
  SYNC_SYNCED,
  SYNC_STEP_MEASURE,
  SYNC_STEP_SETTLE,
  SYNC_STEP_AFTER,
  SYNC_STEP_BACK
};

enum { SYNC_FLAG_PARTIAL = 1, SYNC_FLAG_START = 2, SYNC_FLAG_JUMPED = 16, SYNC_FLAG_SLEWED = 32, SYNC_FLAG_GPS = 64 };

typedef struct {
  int channel;
  uint32_t flags;
  int32_t pilot_i;
  int32_t pilot_q;
  int32_t data_i;
  uint64_t first_index;
  uint32_t epoch;
  uint32_t slews;
  uint32_t length;
} sync_beat_t;

typedef struct {
  int state;
  uint32_t hist;
  int fill;
  int last_epoch;
  int last_valid;
  uint32_t last_slews;
  int d;
  int half;
  int pol;
  int count;
  uint32_t before;
  uint32_t acc;
  int data_pol;
  int steps;
  int gps;
  int sym_count;
  uint64_t rec_index;
  uint32_t rec_number;
  int rec_epoch;
  int rec_pol;
  uint8_t syms[SYNC_SYMBOLS];
  uint32_t number;

  int done;
  int polarity;
  int slew_sent;
  int lost_pending;
  int lost_sticky;
  int starts;
  uint16_t status;
} sync_channel_model_t;

typedef struct {
  uint64_t words[SYNC_RECORD_WORDS];
  int starts;
  int closed_by_run;
} sync_record_t;

typedef struct {
  int channel;
  int dir;
} sync_step_t;

typedef struct {
  int channel;
  int32_t chips;
} sync_slew_t;

typedef struct {
  sync_channel_model_t channels[SYNC_CHANNELS];
  int slew_valid;
  sync_slew_t slew;

  sync_record_t records[SYNC_QUEUE_LIMIT];
  int record_head;
  int record_count;
  sync_step_t steps[64];
  int step_head;
  int step_count;
  sync_slew_t slews[64];
  int slew_head;
  int slew_count;
  long irq_count;
  long gained;
  long lost;
  long candidates;
  long closes;
} sync_model_t;

typedef struct {
  uint32_t phase_lock;
  uint32_t sec_code[4];
  uint64_t sec_sel;
  uint32_t cfg;
} sync_inputs_t;

void sync_model_reset(sync_model_t *model);
void sync_model_beat(sync_model_t *model, const sync_beat_t *beat, const sync_inputs_t *inputs);
void sync_model_run(sync_model_t *model, int channel);
void sync_model_slew_fire(sync_model_t *model);
uint16_t sync_model_status(const sync_model_t *model, int channel);

#ifdef __cplusplus
}
#endif

#endif
