#include <string.h>

#include "dm_model.h"

#define MEAS_LEAD 64
#define PERIOD_MIN 562500u
#define PERIOD_MAX 56250000u
#define PERIOD_RESET 56250000u
#define HISTORY 4

/*
 * The loop processor publishes a status word some cycles after the dump that
 * it follows, at most 13,248 cycles (1,656 samples) with all 32 channels
 * dumping at once. A run whose dump ended this close before an epoch may or
 * may not be in the status that dm_time stores, so both values are allowed.
 */
#define STATUS_WINDOW 2048

typedef struct {
  uint64_t index;
  uint32_t status;
} status_change_t;

typedef struct {
  int running;
  uint64_t next_epoch;
  uint32_t epoch;
  uint32_t period;
  uint32_t dropped;
  int pending;
  uint32_t pending_period;
  uint64_t pending_index;
  int channels;

  int latching;
  uint64_t latch_index;
  uint32_t latch_epoch;
  uint32_t latch_period;
  uint32_t latch_dropped;
  uint32_t latch_status[MODEL_CHANNELS];
  int latch_alternates[MODEL_CHANNELS];
  uint32_t latch_alternate[MODEL_CHANNELS][HISTORY];
} time_model_t;

static time_model_t model;
static status_change_t history[MODEL_CHANNELS][HISTORY];
static int history_count[MODEL_CHANNELS];

static uint32_t clamp_period(uint32_t period) {
  if (period < PERIOD_MIN) return PERIOD_MIN;
  if (period > PERIOD_MAX) return PERIOD_MAX;
  return period;
}

void time_reset(int channels) {
  memset(&model, 0, sizeof(model));
  memset(history, 0, sizeof(history));
  memset(history_count, 0, sizeof(history_count));
  model.period = PERIOD_RESET;
  model.channels = channels;
}

void model_status_changed(int channel, uint64_t index, uint32_t status) {
  int k;
  if (channel < 0 || channel >= MODEL_CHANNELS) return;
  if (history_count[channel] == HISTORY) {
    for (k = 1; k < HISTORY; k++) history[channel][k - 1] = history[channel][k];
    history_count[channel]--;
  }
  history[channel][history_count[channel]].index = index;
  history[channel][history_count[channel]].status = status & 0xffff;
  history_count[channel]++;
}

/* the status held in the decision cycle, slot 7 of sample epoch - 1 */
static void status_at(int channel, uint64_t epoch) {
  uint32_t settled = 0;
  int k;
  model.latch_alternates[channel] = 0;
  for (k = 0; k < history_count[channel]; k++) {
    const status_change_t *change = &history[channel][k];
    if (change->index + STATUS_WINDOW <= epoch - 1) {
      settled = change->status;
      model.latch_alternates[channel] = 0;
    } else if (change->index < epoch - 1) {
      model.latch_alternate[channel][model.latch_alternates[channel]++] = change->status;
    }
  }
  model.latch_status[channel] = settled;
}

int time_sample(uint64_t index) {
  int channel;
  if (!model.running || index != model.next_epoch) return 0;

  /* an apply whose write came two samples or more before the epoch is seen in its decision cycle */
  if (model.pending && model.pending_index + 2 <= index) {
    model.period = clamp_period(model.pending_period);
    model.pending = 0;
  }

  model.latching = 1;
  model.latch_index = index;
  model.latch_epoch = model.epoch;
  model.latch_period = model.period;
  model.latch_dropped = model.dropped;
  for (channel = 0; channel < model.channels; channel++) status_at(channel, index);
  regs_meas_event(0, 1, 0);

  model.epoch++;
  model.next_epoch = index + model.period;
  return 1;
}

void time_latch(const latch_t *latch) {
  record_t record;
  int channel = latch->channel;
  int k;
  uint64_t word5;

  if (!model.latching || latch->index != model.latch_index || channel >= model.channels) return;
  memset(&record, 0, sizeof(record));
  record.ring = RING_MEAS;
  record.words = 8;
  record.word[0] = REC_MEAS | ((uint64_t)(latch->running & 1) << 10) | ((uint64_t)(latch->gps & 1) << 11) |
                   ((uint64_t)(channel & 0xff) << 16);
  record.word[1] = latch->index;
  record.word[2] = (uint64_t)latch->phase.fraction | ((uint64_t)(latch->phase.chip & 0xfff) << 32) |
                   ((uint64_t)(latch->phase.code_count & 0x1f) << 44) |
                   ((uint64_t)(latch->phase.second & 0x7fff) << 49);
  record.word[3] = (latch->carrier & 0xffffffffffffull) | ((uint64_t)(latch->slews & 0xff) << 48) |
                   ((uint64_t)(latch->jumps & 0xff) << 56);
  record.word[4] = (uint64_t)latch->code_rate | ((uint64_t)(uint32_t)latch->carr_rate << 32);
  word5 = (uint64_t)model.latch_epoch | ((uint64_t)(model.latch_dropped & 0xffff) << 32);
  record.word[5] = word5 | ((uint64_t)model.latch_status[channel] << 48);
  record.word[6] = model.latch_period;
  record.alternate_word = 5;
  record.alternates = model.latch_alternates[channel];
  for (k = 0; k < record.alternates; k++) record.alternate[k] = word5 | ((uint64_t)model.latch_alternate[channel][k] << 48);
  model_emit_meas_record(&record);
}

void time_start(uint64_t origin, uint64_t index) {
  model.running = 0;
  model.latching = 0;
  if (origin < index + MEAS_LEAD) {
    regs_meas_event(1, 0, 0);
    if (model.pending) {
      model.period = clamp_period(model.pending_period);
      model.pending = 0;
    }
    return;
  }
  model.running = 1;
  model.next_epoch = origin;
  model.epoch = 0;
  model.dropped = 0;
}

void time_stop(uint64_t index) {
  (void)index;
  model.running = 0;
}

void time_apply(uint32_t period, uint64_t index) {
  if (!model.running) {
    model.period = clamp_period(period);
    model.pending = 0;
    return;
  }
  model.pending = 1;
  model.pending_period = period;
  model.pending_index = index;
}

int model_meas_running(void) { return model.running; }
int model_meas_epoch(void) { return model.epoch == 0 ? 0 : (int)(model.epoch - 1); }
int model_meas_dropped(void) { return (int)model.dropped; }
int model_meas_period(void) { return (int)model.period; }
