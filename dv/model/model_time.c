#include <string.h>

#include "dm_dpi.h"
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

static void pps_reset(void);
static void pps_global_taken(uint64_t epoch, int at_once);

void time_reset(int channels) {
  pps_reset();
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
    pps_global_taken(index, 0);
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
      pps_global_taken(index, 1);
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
    pps_global_taken(index, 1);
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

/* PPS and time mark */

#define PPS_MIN_LEAD 14
#define PPS_DECISION_CYCLES 5
#define PPS_NEXT_CYCLES 3
#define PPS_DUE_CYCLES 2
#define PPS_PERIOD_MIN 16
#define PPS_EDGES 8
#define TM_MIN_SPACING 16
#define TM_MISSED_MAX 255
#define MODE_HISTORY 16
#define PPS_MODE_OFF 0
#define PPS_MODE_FREE 1
#define PPS_MODE_STEERED 2
#define PPS_MODE_TIME_MARK 3
#define GLOBAL_AT_ONCE_CYCLES 4
#define GLOBAL_AT_EPOCH_CYCLES 3
#define PPS_NEVER ((long long)1 << 62)

typedef unsigned __int128 time96_t;

typedef struct {
  long long cycle;
  int mode;
} mode_change_t;

/* an edge from its start cycle: skipped in start + 5 when late, else fired in its own cycle */
typedef struct {
  long long start;
  long long fire;
  int late;
  int series;
  int steered;
  time96_t time;
} pps_edge_t;

typedef struct {
  int pending;
  int pending_mode;
  long long write_cycle;
  mode_change_t changes[MODE_HISTORY];
  int change_count;
  int applied;

  pps_edge_t edges[PPS_EDGES];
  int edge_count;
  time96_t period;

  long long pulse_start;
  long long pulse_end;
  int fired;
  int skipped;
  int rises;

  int have_mark;
  long long last_rise;
  int missed;
  int marks;
} pps_model_t;

static pps_model_t pps;

static void pps_reset(void) {
  memset(&pps, 0, sizeof(pps));
  pps.pulse_start = -1;
  pps.pulse_end = -1;
  pps.write_cycle = -1;
}

/* the capture edge of sample 0, where sample time 0 lies */
static long long pps_origin(void) { return model_fe_input_cycle(0) + 1; }

/* the cycle that begins at the edge nearest T, ties up, and the error T - edge in 2^-32 sample */
static long long pps_edge_cycle(time96_t time, int32_t *qerr) {
  time96_t eighths = (time + ((time96_t)1 << 28)) >> 29;
  if (qerr) *qerr = (int32_t)(int64_t)(time - (eighths << 29));
  if (eighths >= ((time96_t)1 << 61)) return PPS_NEVER;
  return pps_origin() + (long long)eighths;
}

static int pps_mode_at(long long cycle) {
  int mode = PPS_MODE_OFF;
  int k;
  for (k = 0; k < pps.applied; k++) {
    if (pps.changes[k].cycle <= cycle) mode = pps.changes[k].mode;
  }
  return mode;
}

static long long edge_event(const pps_edge_t *edge) { return edge->late ? edge->start + PPS_DECISION_CYCLES : edge->fire; }

static void update_armed(void) {
  int armed = 0;
  int k;
  for (k = 0; k < pps.edge_count; k++) armed |= pps.edges[k].steered && !pps.edges[k].late;
  regs_pps_armed(armed);
}

static void add_edge(long long start, time96_t time, int series, int steered) {
  pps_edge_t *edge;
  if (pps.edge_count == PPS_EDGES) return;
  edge = &pps.edges[pps.edge_count++];
  edge->start = start;
  edge->time = time;
  edge->fire = pps_edge_cycle(time, NULL);
  edge->late = edge->fire < start + PPS_MIN_LEAD;
  edge->series = series;
  edge->steered = steered;
  update_armed();
}

static void remove_edge(int index) {
  int k;
  for (k = index + 1; k < pps.edge_count; k++) pps.edges[k - 1] = pps.edges[k];
  pps.edge_count--;
}

static void pps_fire(const pps_edge_t *edge) {
  uint64_t words[6];
  int32_t qerr;
  long long position = edge->fire - pps_origin();
  uint32_t width = regs_value(0x10234);

  (void)pps_edge_cycle(edge->time, &qerr);
  memset(words, 0, sizeof(words));
  words[0] = (uint64_t)(edge->time >> 32);
  words[1] = (uint64_t)(uint32_t)edge->time | ((uint64_t)(uint32_t)qerr << 32);
  words[2] = (uint64_t)(position & 7);
  model_emit_event(0, 0x20, (uint64_t)(position >> 3), words);
  regs_pps_fired((uint32_t)qerr);
  if (!(edge->fire - 1 >= pps.pulse_start && edge->fire - 1 < pps.pulse_end)) pps.rises++;
  pps.pulse_start = edge->fire;
  pps.pulse_end = edge->fire + 8 * (long long)(width ? width : 1);
  pps.fired++;
}

static void pps_skip(const pps_edge_t *edge) {
  uint64_t words[6];
  memset(words, 0, sizeof(words));
  words[0] = (uint64_t)(edge->time >> 32);
  words[1] = (uint64_t)(uint32_t)edge->time;
  model_emit_event(0, 0x21, (uint64_t)model_fe_index_at(edge->start + PPS_DECISION_CYCLES), words);
  regs_pps_skipped();
  pps.skipped++;
}

/* a change of mode in cycle t drops every edge whose event would come later, and pps falls after t */
static void pps_drop_all(long long cycle) {
  pps.edge_count = 0;
  update_armed();
  if (pps.pulse_end > cycle + 1) pps.pulse_end = cycle + 1;
}

/* bring the model up to a cycle: edge events first, then mode changes, in cycle order */
static void pps_advance(long long cycle) {
  for (;;) {
    long long next = cycle + 1;
    int chosen = -1;
    int k;
    for (k = 0; k < pps.edge_count; k++) {
      if (edge_event(&pps.edges[k]) < next) {
        next = edge_event(&pps.edges[k]);
        chosen = k;
      }
    }
    if (pps.applied < pps.change_count && pps.changes[pps.applied].cycle < next) {
      int before = pps_mode_at(pps.changes[pps.applied].cycle - 1);
      pps.applied++;
      if (pps.changes[pps.applied - 1].mode != before) pps_drop_all(pps.changes[pps.applied - 1].cycle);
      continue;
    }
    if (chosen < 0) break;

    {
      pps_edge_t edge = pps.edges[chosen];
      remove_edge(chosen);
      if (edge.late) {
        pps_skip(&edge);
      } else {
        pps_fire(&edge);
      }
      if (edge.series) add_edge(next + PPS_NEXT_CYCLES, edge.time + pps.period, 1, 0);
      update_armed();
    }
  }
}

static void pps_mode_change(long long cycle, int mode) {
  if (pps.change_count == MODE_HISTORY) {
    int k;
    if (pps.applied == 0) return;
    for (k = 1; k < MODE_HISTORY; k++) pps.changes[k - 1] = pps.changes[k];
    pps.change_count--;
    pps.applied--;
  }
  pps.changes[pps.change_count].cycle = cycle;
  pps.changes[pps.change_count].mode = mode;
  pps.change_count++;
}

/*
 * The register file copies PPS_MODE into the pending global set at an apply.
 * dm_time takes the set at once while epochs are stopped, and pps_mode
 * changes four cycles after the write's handshake, or in the decision cycle
 * of an epoch, and pps_mode changes in slot 1 of the epoch sample.
 */
void pps_global_apply(int mode, long long cycle) {
  pps.pending = 1;
  pps.pending_mode = mode & 3;
  pps.write_cycle = cycle;
}

static void pps_global_taken(uint64_t epoch, int at_once) {
  long long cycle;
  if (!pps.pending) return;
  pps.pending = 0;
  if (at_once) {
    cycle = pps.write_cycle >= 0 ? pps.write_cycle + GLOBAL_AT_ONCE_CYCLES
                                 : model_fe_input_cycle((long long)epoch + 1) + 1;
  } else {
    cycle = model_fe_input_cycle((long long)epoch) + 1 + GLOBAL_AT_EPOCH_CYCLES;
  }
  pps_mode_change(cycle, pps.pending_mode);
}

/*
 * The write of PPS_TIME_HI in its handshake cycle; pps_arm follows two
 * cycles later. The new command drops every edge whose skip would come
 * after the arm and every armed edge not yet due.
 */
void pps_arm(uint64_t time_hi, uint32_t time_lo, uint32_t time_frac, long long handshake) {
  time96_t time = ((time96_t)time_hi << 64) | ((time96_t)time_lo << 32) | time_frac;
  long long arm = handshake + 2;
  int mode;
  int k;

  pps_advance(arm);
  mode = pps_mode_at(arm);
  if (mode != PPS_MODE_STEERED && mode != PPS_MODE_FREE) return;

  for (k = pps.edge_count - 1; k >= 0; k--) {
    pps_edge_t *edge = &pps.edges[k];
    if (edge->late ? edge->start + PPS_DECISION_CYCLES > arm : edge->fire > arm + PPS_DUE_CYCLES) {
      remove_edge(k);
    } else {
      edge->series = 0;
      edge->steered = 0;
    }
  }
  if (mode == PPS_MODE_FREE) {
    uint32_t whole = regs_value(0x10230);
    pps.period = ((time96_t)whole << 32) | regs_value(0x10250);
    if (whole < PPS_PERIOD_MIN) pps.period = (time96_t)PPS_PERIOD_MIN << 32;
  }
  add_edge(arm, time, mode == PPS_MODE_FREE, mode == PPS_MODE_STEERED);
}

/* expected level of pps in a cycle; cycles must be asked in increasing order */
int model_pps_level(long long cycle) {
  pps_advance(cycle);
  return cycle >= pps.pulse_start && cycle < pps.pulse_end;
}

/*
 * A time mark whose pin edge lies clear of the clock edges, in the cycle
 * before the edge that takes it. The synchronized level rises in the cycle
 * after that edge, and the stamp is the edge itself.
 */
int model_tm_mark(long long edge) {
  long long position = edge - pps_origin();
  long long rise = edge + 1;
  uint64_t words[6];

  pps_advance(rise);
  if (pps_mode_at(rise) != PPS_MODE_TIME_MARK) return 0;
  if (pps.have_mark && rise - pps.last_rise < TM_MIN_SPACING) {
    if (pps.missed < TM_MISSED_MAX) pps.missed++;
    regs_tm_missed((uint32_t)pps.missed);
    return 2;
  }
  pps.have_mark = 1;
  pps.last_rise = rise;
  pps.marks++;
  memset(words, 0, sizeof(words));
  words[0] = (uint64_t)(position >> 3);
  words[1] = (uint64_t)(position & 7) << 29;
  model_emit_event(0, 0x22, (uint64_t)(position >> 3), words);
  regs_tm_mark((uint64_t)(position >> 3), (uint32_t)((position & 7) << 29));
  return 1;
}

static int pulse_meets(long long fire, long long first, long long last) {
  uint32_t width = regs_value(0x10234);
  long long end = fire + 8 * (long long)(width ? width : 1);
  return fire <= last && end > first;
}

/* no pulse is high and no edge fires or is skipped from cycle first to cycle last, as far as the model knows now */
int model_pps_quiet(long long first, long long last) {
  int k;
  if (pps.pulse_end > first && pps.pulse_start <= last) return 0;
  for (k = 0; k < pps.edge_count; k++) {
    const pps_edge_t *edge = &pps.edges[k];
    time96_t time = edge->time;
    long long fire = edge->fire;
    if (edge->late) {
      if (edge->start + PPS_DECISION_CYCLES >= first && edge->start + PPS_DECISION_CYCLES <= last) return 0;
      if (!edge->series) continue;
      time += pps.period;
      fire = pps_edge_cycle(time, NULL);
    }
    for (;;) {
      if (pulse_meets(fire, first, last)) return 0;
      if (!edge->series || fire > last) break;
      time += pps.period;
      fire = pps_edge_cycle(time, NULL);
    }
  }
  return 1;
}

int model_pps_fired(void) { return pps.fired; }
int model_pps_skipped(void) { return pps.skipped; }
int model_pps_rises(void) { return pps.rises; }
int model_pps_mode(long long cycle) {
  pps_advance(cycle);
  return pps_mode_at(cycle);
}
long long model_pps_origin(void) { return pps_origin(); }
