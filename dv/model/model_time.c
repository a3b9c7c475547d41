#include <limits.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dm_dpi.h"
#include "dm_model.h"

#define MEAS_LEAD 64
#define START_CHECK_CYCLES 6
#define PERIOD_MIN 562500u
#define PERIOD_MAX 56250000u
#define PERIOD_RESET 56250000u
#define DROPPED_MAX 65535u
#define HISTORY 4
#define BANKS 2
#define EPOCH_DROPPED_BIT 9
#define FE_FLAG_STATES 0x1f
#define FE_FLAG_SHIFT 10
#define FE_SOURCE_FLAG 5
#define FE_SOURCE_SHIFT 16

/*
 * The loop processor publishes a status word some cycles after the dump that
 * it follows, at most 13,248 cycles (1,656 samples) with all 32 channels
 * dumping at once. A run whose dump ended this close before an epoch may or
 * may not be in the status that dm_time stores, so both values are allowed.
 */
#define STATUS_WINDOW 2048

/*
 * A latch bank drains as fast as dm_dma takes its 32 records, which the model
 * does not time. With the memory answering, a bank is free well within this
 * many samples of its epoch or of the end of a hold of the record port, and it
 * is never free before the hold ends, because the measurement queue holds
 * only eight records. An epoch decided in between has no model answer.
 */
#define DRAIN_SAMPLES 20000

typedef struct {
  uint64_t index;
  uint32_t status;
} status_change_t;

typedef struct {
  int busy;
  uint64_t busy_until;
  uint64_t free_by;
} bank_t;

typedef struct {
  int running;
  uint64_t next_epoch;

  /* epoch_armed and epoch_index as shown before the last start or stop, up to its change cycle */
  int armed_before;
  uint64_t index_before;
  long long change_cycle;
  long long rise_cycle;

  uint32_t epoch;
  uint32_t period;
  uint32_t dropped;
  int pending;
  uint32_t pending_period;
  uint64_t pending_index;
  int channels;

  bank_t banks[BANKS];
  int last_filled;
  int hold_valid;
  uint64_t hold_from;
  uint64_t hold_until;
  int hold_dropped;
  int flag_episodes;

  int latching;
  int latch_loose;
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

static int faults;
static char fault_reason[256];

static void time_fault(const char *reason) {
  if (faults++ == 0) snprintf(fault_reason, sizeof(fault_reason), "%s", reason);
}

static uint32_t clamp_period(uint32_t period) {
  if (period < PERIOD_MIN) return PERIOD_MIN;
  if (period > PERIOD_MAX) return PERIOD_MAX;
  return period;
}

static void pps_reset(void);
static void pps_global_taken(uint64_t epoch, int at_once);
static void pps_advance(long long cycle);
static void writer_reset(void);
static void writer_run(long long until);
static void writer_offer(int source, long long cycle, int code, uint64_t index, const uint64_t *words);

#define SOURCE_PPS 0
#define SOURCE_MARK 1
#define SOURCE_DROP 2
#define SOURCES 3

/* the cycle in which the bus shows slot 0 of sample n */
static long long sample_cycle(uint64_t n) { return model_fe_bus_input_cycle((long long)n) + 3; }

void time_reset(int channels) {
  pps_reset();
  writer_reset();
  memset(&model, 0, sizeof(model));
  memset(history, 0, sizeof(history));
  memset(history_count, 0, sizeof(history_count));
  model.period = PERIOD_RESET;
  model.channels = channels;
  model.last_filled = BANKS - 1;
  model.change_cycle = LLONG_MIN;
  model.rise_cycle = LLONG_MAX;
  faults = 0;
  fault_reason[0] = 0;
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

static int hold_covers(uint64_t index) {
  return model.hold_valid && model.hold_from <= index && index < model.hold_until;
}

/* a bank filled at an epoch: busy until its records have left, which a hold of the record port delays */
static void fill_bank(int bank, uint64_t epoch) {
  bank_t *b = &model.banks[bank];
  b->busy = 1;
  if (hold_covers(epoch)) {
    b->busy_until = model.hold_until;
    b->free_by = model.hold_until + DRAIN_SAMPLES;
  } else {
    if (model.hold_valid && model.hold_from > epoch && model.hold_from < epoch + DRAIN_SAMPLES) {
      time_fault("the record port was held while a latch bank was draining");
    }
    b->busy_until = epoch + 1;
    b->free_by = epoch + DRAIN_SAMPLES;
  }
}

/* in the decision cycle of an epoch: is the bank free? */
static int bank_free(int bank, uint64_t epoch) {
  bank_t *b = &model.banks[bank];
  if (!b->busy) return 1;
  if (epoch < b->busy_until) return 0;
  if (epoch < b->free_by) time_fault("an epoch was decided while a latch bank could still be draining");
  b->busy = 0;
  return 1;
}

static void drop_epoch(uint64_t index) {
  uint64_t words[6];
  if (model.dropped < DROPPED_MAX) model.dropped++;
  regs_meas_event(0, 1, 1);

  /* EPOCH_DROPPED goes into the next record that dm_time shows, one of a bank held back with the record port */
  if (!model.hold_dropped) model.flag_episodes++;
  model.hold_dropped = 1;

  memset(words, 0, sizeof(words));
  words[0] = model.epoch;
  writer_offer(SOURCE_DROP, sample_cycle(index), 0x23, index, words);
}

int time_sample(uint64_t index) {
  int channel;
  int bank;
  long long now = model_fe_bus_input_cycle((long long)index) + 1;

  pps_advance(now);
  writer_run(now + 1);
  if (!model.running || index != model.next_epoch) return 0;

  /* an apply whose write came two samples or more before the epoch is seen in its decision cycle */
  if (model.pending && model.pending_index + 2 <= index) {
    model.period = clamp_period(model.pending_period);
    model.pending = 0;
    pps_global_taken(index, 0);
  }

  bank = 1 - model.last_filled;
  if (!bank_free(bank, index)) {
    drop_epoch(index);
    model.epoch++;
    model.next_epoch = index + model.period;
    return TIME_EPOCH_DROPPED;
  }

  model.last_filled = bank;
  fill_bank(bank, index);
  model.latching = 1;
  model.latch_loose = hold_covers(index);
  model.latch_index = index;
  model.latch_epoch = model.epoch;
  model.latch_period = model.period;
  model.latch_dropped = model.dropped;
  for (channel = 0; channel < model.channels; channel++) status_at(channel, index);
  regs_meas_event(0, 1, 0);

  model.epoch++;
  model.next_epoch = index + model.period;
  return TIME_EPOCH_ACCEPTED;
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
  if (model.latch_loose) record.loose_word0 = (uint64_t)1 << EPOCH_DROPPED_BIT;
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

/* epoch_armed in a cycle: low from the cycle after a start or stop, high again from the sixth after an accepted start */
int time_armed_at(long long cycle) {
  if (cycle < model.change_cycle) return model.armed_before;
  return model.running && cycle >= model.rise_cycle;
}

/* epoch_index in a cycle, which keeps the old start's next epoch through the check of a new one */
uint64_t time_epoch_index_at(long long cycle) {
  if (cycle < model.change_cycle) return model.index_before;
  return model.next_epoch;
}

/* the front-end record of a latched epoch, after its channel records: header flags and words 2 to 7 */
void time_front_end_record(int flags, const uint64_t *words, uint64_t epoch) {
  record_t record;
  int k;
  memset(&record, 0, sizeof(record));
  record.ring = RING_MEAS;
  record.words = 8;
  record.word[0] = REC_FRONT_END | ((uint64_t)(flags & FE_FLAG_STATES) << FE_FLAG_SHIFT) |
                   ((uint64_t)((flags >> FE_SOURCE_FLAG) & 3) << FE_SOURCE_SHIFT);
  if (hold_covers(epoch)) record.loose_word0 = (uint64_t)1 << EPOCH_DROPPED_BIT;
  record.word[1] = epoch;
  for (k = 2; k < 8; k++) record.word[k] = words[k];
  model_emit_meas_record(&record);
}

/* a start pulse in a cycle; the testbench gives it at the write's handshake, ahead of any step it affects */
void time_start(uint64_t origin, uint64_t index, long long cycle) {
  model.armed_before = time_armed_at(cycle);
  model.index_before = time_epoch_index_at(cycle);
  model.change_cycle = cycle + 1;
  model.rise_cycle = LLONG_MAX;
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
  model.rise_cycle = cycle + START_CHECK_CYCLES;
  model.next_epoch = origin;
  model.epoch = 0;
  model.dropped = 0;
}

/* a stop reaches the model after its write's response, so it acts at once */
void time_stop(uint64_t index) {
  (void)index;
  model.running = 0;
  model.change_cycle = LLONG_MIN;
  model.rise_cycle = LLONG_MAX;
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

/*
 * The testbench holds the memory's write channels from one sample to another,
 * so that dm_dma stops taking measurement records and the latch banks stay
 * full. A bank filled while the hold lasts is busy until it ends.
 */
void model_meas_hold(long long from, long long until) {
  int bank;
  for (bank = 0; bank < BANKS; bank++) {
    const bank_t *b = &model.banks[bank];
    if (b->busy && (uint64_t)from < b->free_by && (uint64_t)from >= b->busy_until) {
      time_fault("the record port was held while a latch bank was draining");
    }
  }
  model.hold_valid = 1;
  model.hold_from = (uint64_t)from;
  model.hold_until = (uint64_t)until;
  model.hold_dropped = 0;
}

int model_meas_running(void) { return model.running; }
int model_meas_epoch(void) { return model.epoch == 0 ? 0 : (int)(model.epoch - 1); }
int model_meas_dropped(void) { return (int)model.dropped; }
int model_meas_period(void) { return (int)model.period; }
int model_meas_flag_episodes(void) { return model.flag_episodes; }
int model_time_faults(void) { return faults; }
const char *model_time_fault_reason(void) { return fault_reason; }

/*
 * Event writer: the PPS, time-mark and dropped-epoch queues of two records
 * each, served by whole records in turn. dm_dma keeps the event port ready,
 * so a record leaves eight cycles after it is chosen. A pulse in cycle p
 * enters at the end of p when its queue then holds fewer than two records; a
 * record leaves at the start of the cycle of its beat 7.
 */

#define QUEUE_DEPTH 2
#define RECORD_BEATS 8
#define LOST_MAX 65535u
#define LOST_BIT 9
#define FAR_CYCLE ((long long)1 << 62)

typedef struct {
  int source;
  long long cycle;
  record_t record;
} pulse_t;

typedef struct {
  long long enter;
  long long leave;
} entry_t;

typedef struct {
  pulse_t *pulses;
  int pulse_count;
  int pulse_capacity;
  entry_t entries[SOURCES][QUEUE_DEPTH];
  int count[SOURCES];
  int last_served;
  long long free_from;
  long long horizon;
  uint32_t lost[SOURCES];
  int lost_since[SOURCES];
} writer_t;

static writer_t writer;

static void writer_reset(void) {
  writer.pulse_count = 0;
  memset(writer.entries, 0, sizeof(writer.entries));
  memset(writer.count, 0, sizeof(writer.count));
  memset(writer.lost, 0, sizeof(writer.lost));
  memset(writer.lost_since, 0, sizeof(writer.lost_since));
  writer.last_served = SOURCES - 1;
  writer.free_from = -FAR_CYCLE;
  writer.horizon = -FAR_CYCLE;
}

static pulse_t *new_pulse(int source, long long cycle) {
  pulse_t *pulse;
  if (cycle < writer.horizon) time_fault("an event pulse reached the model after its cycle was decided");
  if (writer.pulse_count == writer.pulse_capacity) {
    writer.pulse_capacity = writer.pulse_capacity ? 2 * writer.pulse_capacity : 64;
    writer.pulses = (pulse_t *)realloc(writer.pulses, (size_t)writer.pulse_capacity * sizeof(pulse_t));
  }
  pulse = &writer.pulses[writer.pulse_count++];
  memset(pulse, 0, sizeof(*pulse));
  pulse->source = source;
  pulse->cycle = cycle;
  return pulse;
}

static void writer_offer(int source, long long cycle, int code, uint64_t index, const uint64_t *words) {
  pulse_t *pulse = new_pulse(source, cycle);
  int k;
  pulse->record.ring = RING_EVENT;
  pulse->record.words = 8;
  pulse->record.word[0] = REC_EVENT | ((uint64_t)(code & 0xff) << 16);
  pulse->record.word[1] = index;
  for (k = 0; k < 5; k++) pulse->record.word[2 + k] = words[k];
}

static void purge(int source, long long cycle) {
  int k = 0;
  while (k < writer.count[source]) {
    if (writer.entries[source][k].leave <= cycle) {
      int j;
      for (j = k + 1; j < writer.count[source]; j++) writer.entries[source][j - 1] = writer.entries[source][j];
      writer.count[source]--;
    } else {
      k++;
    }
  }
}

static int occupancy(int source, long long cycle) {
  purge(source, cycle);
  return writer.count[source];
}

/* earliest cycle, from the writer's point of view, at which a record can be chosen */
static long long next_choice(void) {
  long long earliest = FAR_CYCLE;
  int source;
  int k;
  for (source = 0; source < SOURCES; source++) {
    for (k = 0; k < writer.count[source]; k++) {
      if (writer.entries[source][k].leave == FAR_CYCLE && writer.entries[source][k].enter + 1 < earliest) {
        earliest = writer.entries[source][k].enter + 1;
      }
    }
  }
  if (earliest == FAR_CYCLE) return FAR_CYCLE;
  return earliest > writer.free_from ? earliest : writer.free_from;
}

static void choose(long long cycle) {
  int step;
  for (step = 1; step <= SOURCES; step++) {
    int source = (writer.last_served + step) % SOURCES;
    int k;
    for (k = 0; k < writer.count[source]; k++) {
      entry_t *entry = &writer.entries[source][k];
      if (entry->leave == FAR_CYCLE && entry->enter < cycle) {
        entry->leave = cycle + RECORD_BEATS;
        writer.free_from = cycle + RECORD_BEATS;
        writer.last_served = source;
        return;
      }
    }
  }
}

static void take_pulse(const pulse_t *pulse) {
  int source = pulse->source;
  record_t record;
  if (occupancy(source, pulse->cycle) >= QUEUE_DEPTH) {
    if (writer.lost[source] < LOST_MAX) writer.lost[source]++;
    writer.lost_since[source] = 1;
    return;
  }
  writer.entries[source][writer.count[source]].enter = pulse->cycle;
  writer.entries[source][writer.count[source]].leave = FAR_CYCLE;
  writer.count[source]++;
  record = pulse->record;
  record.word[7] = writer.lost[source];
  if (writer.lost_since[source]) record.word[0] |= (uint64_t)1 << LOST_BIT;
  writer.lost_since[source] = 0;
  model_emit_event_record(&record);
}

/* decide every pulse and choice before a cycle */
static void writer_run(long long until) {
  for (;;) {
    long long choice = next_choice();
    int first = -1;
    int k;
    for (k = 0; k < writer.pulse_count; k++) {
      const pulse_t *pulse = &writer.pulses[k];
      if (first < 0 || pulse->cycle < writer.pulses[first].cycle) {
        first = k;
      }
    }
    if (first >= 0 && writer.pulses[first].cycle < until && writer.pulses[first].cycle <= choice) {
      pulse_t pulse = writer.pulses[first];
      writer.pulses[first] = writer.pulses[--writer.pulse_count];
      take_pulse(&pulse);
      continue;
    }
    if (choice < until) {
      choose(choice);
      continue;
    }
    break;
  }
  if (until > writer.horizon) writer.horizon = until;
}

int model_evt_lost(int source) {
  if (source < 0 || source >= SOURCES) return 0;
  return (int)writer.lost[source];
}

/* PPS and time mark */

#define PPS_DECISION_CYCLES 5
#define PPS_BACKLOG_CYCLES 4
#define PPS_NEXT_FIRED 3
#define PPS_DUE_CYCLES 2
#define PPS_CHECK_CYCLES 4
#define PPS_PERIOD_MIN 16
#define PPS_EDGES 8
#define TM_MIN_SPACING 16
#define TM_MISSED_MAX 255
#define TM_VALID_CYCLES 2
#define MODE_HISTORY 16
#define PPS_MODE_OFF 0
#define PPS_MODE_FREE 1
#define PPS_MODE_STEERED 2
#define PPS_MODE_TIME_MARK 3
#define GLOBAL_AT_ONCE_CYCLES 4
#define GLOBAL_AT_EPOCH_CYCLES 3
#define PPS_NEVER ((long long)1 << 62)
#define PPS_SEARCH_CYCLES 256
#define PPS_STEP_CYCLES 8
#define PPS_SEARCH_EVERY 16
#define PPS_SEARCH_COUNTED 191
#define PPS_END_CLOSE 2
#define PPS_POSITION_BITS 67
#define REPORT_NONE 0
#define REPORT_OPEN 1
#define REPORT_CLOSED 2

typedef unsigned __int128 time96_t;

#define TIME_MASK ((((time96_t)1) << 96) - 1)
#define POSITION_MASK ((((time96_t)1) << PPS_POSITION_BITS) - 1)

/*
 * The skip report of a series: opened by a late edge, counting its late
 * edges and the edges of its searches, closed in the decision cycle of the
 * edge that resumes the series or two cycles after a new command or mode
 * change, and given once the PPS queue is empty.
 */
typedef struct {
  int state;
  int series;
  time96_t time;
  uint64_t count;
  int late;
  long long close;
  long long search_start;
  uint64_t search_extra;
} pps_report_t;

typedef struct {
  long long cycle;
  int mode;
} mode_change_t;

/*
 * An edge from its start cycle: a late steered command is skipped in start +
 * 5, a late edge of a series steps or starts its search in start + 4, and
 * any other edge fires in its own cycle.
 */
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

  pps_report_t report;
  int series;
  int reports_ended;
  long long report_check;
  long long last_pulse;
  long long last_report;
  long long last_arm;

  long long pulse_start;
  long long pulse_end;
  int fired;
  int skipped;
  int rises;
  int searches;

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
  pps.last_pulse = -1;
  pps.last_report = -1;
  pps.last_arm = -1;
}

/* the capture edge of sample 0 on the capture timeline, where sample time 0 lies */
static long long pps_origin(void) { return model_fe_input_cycle(0) + 1; }

/* the cycle that begins at the edge nearest T, ties up, and the error T - edge in 2^-32 sample */
static long long pps_edge_cycle(time96_t time, int32_t *qerr) {
  time96_t eighths = (time + ((time96_t)1 << 28)) >> 29;
  if (qerr) *qerr = (int32_t)(int64_t)(time - (eighths << 29));
  if (eighths >= ((time96_t)1 << 61)) return PPS_NEVER;
  return pps_origin() + (long long)eighths;
}

/* the bus position of a cycle, modulo 2^67: the PPS fires in the cycle whose position is its edge minus two */
static time96_t pps_position(long long cycle) {
  return ((time96_t)(cycle - pps_origin() - 2)) & POSITION_MASK;
}

static time96_t pps_edge_position(time96_t time) { return ((time + ((time96_t)1 << 28)) >> 29) & POSITION_MASK; }

/* late when bit 66 of X - (R + 16) is set, modulo 2^67; otherwise the cycle in which it fires */
static int pps_late(time96_t time, long long start, long long *fire) {
  time96_t reference = pps_position(start);
  time96_t edge = pps_edge_position(time);
  time96_t lead = (edge - reference - 16) & POSITION_MASK;
  time96_t ahead = (edge - reference - 2) & POSITION_MASK;
  if ((lead >> (PPS_POSITION_BITS - 1)) & 1) {
    if (fire) *fire = PPS_NEVER;
    return 1;
  }
  if (fire) *fire = ahead >= ((time96_t)1 << 61) ? PPS_NEVER : start + (long long)ahead;
  return 0;
}

/* edges that the search after a late edge started in cycle start skips: the least m >= 1 with m P >= H - T */
static uint64_t pps_search_count(long long start, time96_t time) {
  time96_t resume = (pps_position(start) + PPS_SEARCH_CYCLES + 16) & POSITION_MASK;
  time96_t earliest = ((resume << 29) - ((time96_t)1 << 28)) & TIME_MASK;
  time96_t distance = (earliest - time) & TIME_MASK;
  return (uint64_t)((distance - 1) / pps.period) + 1;
}

static int pps_mode_at(long long cycle) {
  int mode = PPS_MODE_OFF;
  int k;
  for (k = 0; k < pps.applied; k++) {
    if (pps.changes[k].cycle <= cycle) mode = pps.changes[k].mode;
  }
  return mode;
}

static long long edge_event(const pps_edge_t *edge) {
  if (!edge->late) return edge->fire;
  return edge->start + (edge->series ? PPS_BACKLOG_CYCLES : PPS_DECISION_CYCLES);
}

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
  edge->time = time & TIME_MASK;
  edge->late = pps_late(edge->time, start, &edge->fire);
  edge->series = series;
  edge->steered = steered;
  update_armed();
}

static void remove_edge(int index) {
  int k;
  for (k = index + 1; k < pps.edge_count; k++) pps.edges[k - 1] = pps.edges[k];
  pps.edge_count--;
}

/*
 * A new command or mode change in cycle t closes an open report in t + 2 with
 * the edges decided late before t. A search counts its edges only when t is
 * 191 cycles or more after its start, else its late edge alone. A report that
 * already waits keeps waiting, and the next series is counted apart.
 */
static void report_end(long long cycle) {
  if (pps.report.state == REPORT_OPEN) {
    if (pps.report.search_start >= 0 && cycle < pps.report.search_start + PPS_SEARCH_COUNTED) {
      pps.report.count -= pps.report.search_extra;
    }
    pps.report.state = REPORT_CLOSED;
    pps.report.close = cycle + PPS_END_CLOSE;
    pps.reports_ended++;
  }
  pps.report.search_start = -1;
  pps.series++;
}

static void pps_fire(const pps_edge_t *edge) {
  uint64_t words[5];
  int32_t qerr;
  long long position = edge->fire - pps_origin();
  uint32_t width = regs_value(0x10234);

  (void)pps_edge_cycle(edge->time, &qerr);
  memset(words, 0, sizeof(words));
  words[0] = (uint64_t)(edge->time >> 32);
  words[1] = (uint64_t)(uint32_t)edge->time | ((uint64_t)(uint32_t)qerr << 32);
  words[2] = (uint64_t)(position & 7);
  writer_offer(SOURCE_PPS, edge->fire, 0x20, (uint64_t)(position >> 3), words);
  regs_pps_fired((uint32_t)qerr);
  if (!(edge->fire - 1 >= pps.pulse_start && edge->fire - 1 < pps.pulse_end)) pps.rises++;
  pps.pulse_start = edge->fire;
  pps.pulse_end = edge->fire + 8 * (long long)(width ? width : 1);
  pps.fired++;
  pps.last_pulse = edge->fire;
}

static void pps_skip(time96_t time, uint64_t count, long long cycle) {
  uint64_t words[5];
  memset(words, 0, sizeof(words));
  words[0] = (uint64_t)(time >> 32);
  words[1] = (uint64_t)(uint32_t)time;
  words[2] = count;
  writer_offer(SOURCE_PPS, cycle, 0x21, (uint64_t)model_fe_index_at(cycle), words);
  regs_pps_skipped();
  pps.skipped++;
  pps.last_pulse = cycle;
}

/* a change of mode in cycle t drops every edge whose event would come later, and pps falls after t */
static void pps_drop_all(long long cycle) {
  pps.edge_count = 0;
  update_armed();
  report_end(cycle);
  if (pps.pulse_end > cycle + 1) pps.pulse_end = cycle + 1;
}

/*
 * An edge fires in cycle f, two cycles after it is due, so it is due in f -
 * 2. A pulse of an edge in the cycle itself also blocks a report, since the
 * report check runs before the edge events of its cycle.
 */
static int edge_due_near(long long cycle) {
  int k;
  for (k = 0; k < pps.edge_count; k++) {
    const pps_edge_t *edge = &pps.edges[k];
    if (!edge->late && edge->fire >= cycle && edge->fire <= cycle + 2) return 1;
    if (edge->late && !edge->series && edge->start + PPS_DECISION_CYCLES == cycle) return 1;
    if (edge->late && !edge->series && edge->start + PPS_CHECK_CYCLES == cycle) return 1;
  }
  return 0;
}

static int mode_changes_in(long long cycle) {
  int k;
  for (k = 0; k < pps.change_count; k++) {
    if (pps.changes[k].cycle == cycle && pps.changes[k].mode != pps_mode_at(cycle - 1)) return 1;
  }
  return 0;
}

/*
 * A report closes in the decision cycle of the edge that resumes its series
 * and is given in u + 1 for the first u from then on in which the PPS queue
 * is empty and nothing else of the PPS meets it.
 */
static void report_check(long long cycle) {
  pps.report_check = cycle + 1;
  if (pps.report.state == REPORT_NONE || pps.report.close > cycle) return;
  pps.report.state = REPORT_CLOSED;
  if (pps.last_pulse == cycle || edge_due_near(cycle) || pps.last_arm == cycle || mode_changes_in(cycle)) return;
  writer_run(cycle);
  if (occupancy(SOURCE_PPS, cycle) != 0) return;
  pps_skip(pps.report.time, pps.report.count, cycle + 1);
  pps.last_report = cycle + 1;
  pps.report.state = REPORT_NONE;
}

static long long next_report_check(void) {
  if (pps.report.state == REPORT_NONE) return PPS_NEVER;
  return pps.report.close > pps.report_check ? pps.report.close : pps.report_check;
}

/*
 * A late series edge opens the report or adds to it. The late edges of a
 * report are numbered from 1: every 16th searches and resumes the series 256
 * cycles on, every other steps to the next edge eight cycles on. The report
 * closes in the decision cycle of the next edge if that one is not late.
 */
static void series_late(const pps_edge_t *edge) {
  uint64_t count = 1;
  long long next = edge->start + PPS_STEP_CYCLES;
  long long decision = edge->start + PPS_BACKLOG_CYCLES;

  /* the waiting report of a replaced series goes out in the next cycle, whatever the queue holds */
  if (pps.report.state != REPORT_NONE && pps.report.series != pps.series) {
    if (pps.report.state != REPORT_CLOSED || pps.report.close > decision) {
      time_fault("a late decision of a new series met a report that was not closed");
    }
    pps_skip(pps.report.time, pps.report.count, decision + 1);
    pps.last_report = decision + 1;
    pps.report.state = REPORT_NONE;
  }
  if (pps.report.state == REPORT_NONE) {
    pps.report.series = pps.series;
    pps.report.time = edge->time;
    pps.report.count = 0;
    pps.report.late = 0;
  }
  pps.report.state = REPORT_OPEN;
  pps.report.late++;
  if (pps.report.late % PPS_SEARCH_EVERY == 0) {
    count = pps_search_count(edge->start, edge->time);
    next = edge->start + PPS_SEARCH_CYCLES;
    pps.searches++;
    pps.report.search_start = edge->start;
    pps.report.search_extra = count - 1;
  } else {
    pps.report.search_start = -1;
  }
  pps.report.count += count;
  pps.report.close = PPS_NEVER;
  add_edge(next, edge->time + (time96_t)count * pps.period, 1, 0);
  if (pps.edge_count > 0 && pps.edges[pps.edge_count - 1].start == next && !pps.edges[pps.edge_count - 1].late) {
    pps.report.close = next + PPS_BACKLOG_CYCLES;
  }
}

/*
 * Bring the model up to a cycle in cycle order. A mode change goes before the
 * report check of its cycle and before a late series decision in it, which it
 * drops uncounted, but after a pulse in it. The report check goes before the
 * edge events of its cycle, so a late decision in the cycle in which a report
 * is given opens a new one.
 */
static void pps_advance(long long cycle) {
  for (;;) {
    long long next = cycle + 1;
    long long report = next_report_check();
    long long change = pps.applied < pps.change_count ? pps.changes[pps.applied].cycle : PPS_NEVER;
    int chosen = -1;
    int change_first;
    int k;
    for (k = 0; k < pps.edge_count; k++) {
      if (edge_event(&pps.edges[k]) < next) {
        next = edge_event(&pps.edges[k]);
        chosen = k;
      }
    }
    change_first = change < next || (change == next && chosen >= 0 && pps.edges[chosen].late && pps.edges[chosen].series);
    if (change_first && change <= report && change <= cycle) {
      int before = pps_mode_at(change - 1);
      pps.applied++;
      if (pps.changes[pps.applied - 1].mode != before) pps_drop_all(change);
      continue;
    }
    if (report <= next && report <= cycle) {
      report_check(report);
      continue;
    }
    if (chosen < 0) break;

    {
      pps_edge_t edge = pps.edges[chosen];
      remove_edge(chosen);
      if (edge.late && edge.series) {
        series_late(&edge);
      } else if (edge.late) {
        pps_skip(edge.time, 1, next);
      } else {
        pps_fire(&edge);
        if (edge.series) add_edge(next + PPS_NEXT_FIRED, edge.time + pps.period, 1, 0);
      }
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
                                 : model_fe_bus_input_cycle((long long)epoch + 1) + 1;
  } else {
    cycle = model_fe_bus_input_cycle((long long)epoch) + 1 + GLOBAL_AT_EPOCH_CYCLES;
  }
  pps_mode_change(cycle, pps.pending_mode);
}

/*
 * The write of PPS_TIME_HI in its handshake cycle; pps_arm follows two
 * cycles later. The new command drops every edge still in its check, every
 * armed edge not yet due and a search, and closes an open skip report.
 */
void pps_arm(uint64_t time_hi, uint32_t time_lo, uint32_t time_frac, long long handshake) {
  time96_t time = ((time96_t)time_hi << 64) | ((time96_t)time_lo << 32) | time_frac;
  long long arm = handshake + 2;
  int mode;
  int k;

  pps_advance(arm - 1);
  if (pps.last_report > arm) time_fault("a skip report was decided before the arm that drops it");
  mode = pps_mode_at(arm);
  if (mode != PPS_MODE_STEERED && mode != PPS_MODE_FREE) return;
  pps.last_arm = arm;

  for (k = pps.edge_count - 1; k >= 0; k--) {
    pps_edge_t *edge = &pps.edges[k];
    if (edge->late ? edge->start >= arm - PPS_CHECK_CYCLES : edge->fire > arm + PPS_DUE_CYCLES) {
      remove_edge(k);
    } else {
      edge->series = 0;
      edge->steered = 0;
    }
  }
  report_end(arm);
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
  uint64_t words[5];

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
  writer_offer(SOURCE_MARK, rise + TM_VALID_CYCLES, 0x22, (uint64_t)(position >> 3), words);
  regs_tm_mark((uint64_t)(position >> 3), (uint32_t)((position & 7) << 29));
  return 1;
}

static int pulse_meets(long long fire, long long first, long long last) {
  uint32_t width = regs_value(0x10234);
  long long end = fire + 8 * (long long)(width ? width : 1);
  return fire <= last && end > first;
}

/*
 * No pulse is high and no edge fires, is skipped or is reported from cycle
 * first to cycle last, as far as the model knows now. A skip report waits for
 * the event writer, so a series with a report open or waiting, or with a late
 * edge to come, is never quiet.
 */
int model_pps_quiet(long long first, long long last) {
  int k;
  if (pps.pulse_end > first && pps.pulse_start <= last) return 0;
  if (pps.report.state != REPORT_NONE) return 0;
  for (k = 0; k < pps.edge_count; k++) {
    const pps_edge_t *edge = &pps.edges[k];
    time96_t time = edge->time;
    long long start = edge->start;
    long long fire = edge->fire;
    int late = edge->late;
    for (;;) {
      if (late) {
        if (edge->series) return 0;
        if (start + PPS_DECISION_CYCLES >= first && start + PPS_DECISION_CYCLES <= last) return 0;
        break;
      }
      if (pulse_meets(fire, first, last)) return 0;
      if (!edge->series || fire > last) break;
      start = fire + PPS_NEXT_FIRED;
      time = (time + pps.period) & TIME_MASK;
      late = pps_late(time, start, &fire);
    }
  }
  return 1;
}

int model_pps_fired(void) { return pps.fired; }
int model_pps_skipped(void) { return pps.skipped; }
int model_pps_rises(void) { return pps.rises; }
int model_pps_report(void) { return pps.report.state; }
int model_pps_searches(void) { return pps.searches; }
int model_pps_reports_ended(void) { return pps.reports_ended; }
int model_pps_mode(long long cycle) {
  pps_advance(cycle);
  return pps_mode_at(cycle);
}
long long model_pps_origin(void) { return pps_origin(); }
