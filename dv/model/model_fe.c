#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "dm_dpi.h"
#include "dm_model.h"
#include "model_ifm.h"

#define ALIGN_EDGES 2048
#define DECISION_EDGE 2058
#define DC_HALF (1 << 23)
#define HISTORY 8
#define GAIN_RESET 32
#define DELAY_SAMPLES MODEL_IFM_LATENCY
#define WINDOW_EVENT_CYCLES 2
#define LATCH_CYCLES 2
#define IFM_STATUS_RECORD 7

typedef struct {
  int released;
  int64_t edge0;
  int counts[8];
  int previous;
  int phase;
  int aligned;
  int64_t first_capture;
  int64_t samples;
  int64_t estimate[2];
  int dc_shift;
  int dc_enable;
  int dc_freeze;
  int agc_window;
  int agc_threshold;
  int agc_target;
  int agc_hysteresis;
  int gain_min;
  int gain_max;
  int agc_count;
  int64_t agc_samples;
  int64_t gain_cycle[HISTORY];
  int gain_value[HISTORY];
  int gain_changes;
  int64_t dc_cycle[HISTORY];
  int dc_value[2][HISTORY];
  int dc_changes;
  int64_t count_cycle[HISTORY];
  int count_value[HISTORY];
  int count_changes;
  int exclude_next;
  int step_due;
  int64_t step_edge;
  int step_i;
  int step_q;
  int step_closed;
  int step_latch;
  int step_epoch;
  int step_record;
  int64_t step_bus;
  int plain;
  int plain_i[DELAY_SAMPLES];
  int plain_q[DELAY_SAMPLES];
  int faults;
  char fault_reason[256];
} fe_model_t;

static fe_model_t state;

static void fe_fault(const char *reason) {
  if (state.faults++ == 0) snprintf(state.fault_reason, sizeof(state.fault_reason), "%s", reason);
}

static int sign_extend4(int value) { return (value & 8) ? (value & 15) - 16 : (value & 15); }

static int64_t floor_shift(int64_t value, int amount) { return value >> amount; }

void model_fe_reset(void) {
  memset(&state, 0, sizeof(state));
  state.phase = 4;
  state.dc_shift = 16;
  state.dc_enable = 1;
  state.agc_window = 12;
  state.agc_threshold = 6;
  state.agc_target = 256;
  state.agc_hysteresis = 32;
  state.gain_min = 0;
  state.gain_max = 63;
  state.gain_value[0] = GAIN_RESET;
  state.gain_changes = 1;
  ifmm_reset();
  ifmm_use_registers(1);
}

void model_fe_config(int dc_enable, int dc_freeze, int dc_shift, int agc_window, int agc_threshold, int agc_target,
                     int agc_hysteresis, int gain_min, int gain_max) {
  state.dc_enable = dc_enable;
  state.dc_freeze = dc_freeze;
  state.dc_shift = dc_shift;
  state.agc_window = agc_window;
  state.agc_threshold = agc_threshold;
  state.agc_target = agc_target;
  state.agc_hysteresis = agc_hysteresis;
  state.gain_min = gain_min;
  state.gain_max = gain_max;
}

static void remember(int64_t *cycles, int *values, int *count, int64_t cycle, int value) {
  int k;
  if (*count == HISTORY) {
    for (k = 1; k < HISTORY; k++) {
      cycles[k - 1] = cycles[k];
      values[k - 1] = values[k];
    }
    (*count)--;
  }
  cycles[*count] = cycle;
  values[*count] = value;
  (*count)++;
}

static int value_at(const int64_t *cycles, const int *values, int count, int64_t cycle, int initial) {
  int value = initial;
  int k;
  for (k = 0; k < count; k++) {
    if (cycles[k] <= cycle) value = values[k];
  }
  return value;
}

/* gain word in an absolute cycle */
int model_fe_gain(long long cycle) {
  return value_at(state.gain_cycle, state.gain_value, state.gain_changes, cycle, GAIN_RESET);
}

/* rounded DC estimate shown in an absolute cycle, component 0 for I and 1 for Q */
int model_fe_dc(int component, long long cycle) {
  int value = 0;
  int k;
  for (k = 0; k < state.dc_changes; k++) {
    if (state.dc_cycle[k] <= cycle) value = state.dc_value[component & 1][k];
  }
  return value;
}

static int magnitude4(int x) { return x < 0 ? -x : x; }

/* count of the last complete window in an absolute cycle */
static int agc_count_at(long long cycle) {
  return value_at(state.count_cycle, state.count_value, state.count_changes, cycle, 0);
}

/* one sample of the AGC, 1 when it closes a window; an excluded sample fills the window but adds nothing */
static int agc_sample(int64_t edge, int x_i, int x_q, int exclude) {
  int window = state.agc_window < 4 ? 4 : (state.agc_window > 20 ? 20 : state.agc_window);
  int large = exclude ? 0 : (magnitude4(x_i) >= state.agc_threshold) + (magnitude4(x_q) >= state.agc_threshold);
  int gain = model_fe_gain(edge + 3);
  int step = 0;
  int total;

  if (state.agc_samples < ((int64_t)1 << window) - 1) {
    state.agc_count += large;
    state.agc_samples++;
    return 0;
  }
  total = state.agc_count + large;
  remember(state.count_cycle, state.count_value, &state.count_changes, edge + WINDOW_EVENT_CYCLES, total);
  state.agc_count = 0;
  state.agc_samples = 0;
  if (total < state.agc_target - state.agc_hysteresis) step = 1;
  if (total > state.agc_target + state.agc_hysteresis) step = -1;
  gain += step;
  if (gain < state.gain_min) gain = state.gain_min;
  if (gain > state.gain_max) gain = state.gain_max;
  remember(state.gain_cycle, state.gain_value, &state.gain_changes, edge + 4, gain);
  return 1;
}

/* edge 0 of the alignment: the first edge at which the core sees rst_n high */
void model_fe_release(long long edge0) {
  state.released = 1;
  state.edge0 = edge0;
}

/* an excluded sample leaves the estimate as it is */
static int component(int64_t *estimate, int x, int exclude) {
  int k = state.dc_shift < 24 ? state.dc_shift : 24;
  int rounded = (int)floor_shift(*estimate + DC_HALF, 24);
  int y = state.dc_enable ? 2 * x - rounded : 2 * x;
  if (state.dc_enable && !state.dc_freeze && !exclude) *estimate += floor_shift(((int64_t)x << 25) - *estimate, k);
  if (!state.dc_enable) *estimate = 0;
  return y;
}

/*
 * dm_ifm in the period of capture sample n. The bus shows sample n - L, which
 * the unit's last step left in its bus register, so the epoch and latch of
 * that bus sample are decided and the sample goes to the engines at the
 * period's start. The unit's step for sample n models the whole period, its
 * slot 7 apply check included, so it runs at the end of the period, after
 * every register write of the period, and its exclusion is the one that
 * dm_fe takes with sample n + 1.
 */
static void mitigation_bus(int64_t edge, int sample_i, int sample_q, int closed, int latch_now) {
  int64_t bus = state.samples - DELAY_SAMPLES;
  int line = (int)(state.samples % DELAY_SAMPLES);
  int plain_i = state.plain_i[line];
  int plain_q = state.plain_q[line];
  int valid = (int)ifmm_probe(IFMM_PROBE_BUS_VALID);
  int bus_i = (int)ifmm_probe(IFMM_PROBE_BUS_I);
  int bus_q = (int)ifmm_probe(IFMM_PROBE_BUS_Q);
  int latch = 0;
  int epoch = 0;
  char reason[160];

  state.plain_i[line] = sample_i;
  state.plain_q[line] = sample_q;
  if (bus >= 0) epoch = time_sample((uint64_t)bus);
  latch = epoch == TIME_EPOCH_ACCEPTED || latch_now;

  if (valid != (bus >= 0) || (valid && ifmm_probe(IFMM_PROBE_BUS_INDEX) != bus)) {
    snprintf(reason, sizeof(reason), "mitigation model shows valid %d index %lld with capture sample %lld", valid,
             ifmm_probe(IFMM_PROBE_BUS_INDEX), (long long)state.samples);
    fe_fault(reason);
  }
  if (valid && state.plain && (bus_i != plain_i || bus_q != plain_q)) {
    snprintf(reason, sizeof(reason), "mitigation model shows (%d, %d) for bus sample %lld, the plain delay (%d, %d)",
             bus_i, bus_q, (long long)bus, plain_i, plain_q);
    fe_fault(reason);
  }
  if (valid) engine_sample((uint64_t)bus, state.plain ? plain_i : bus_i, state.plain ? plain_q : bus_q, latch);

  state.step_due = 1;
  state.step_edge = edge;
  state.step_i = sample_i;
  state.step_q = sample_q;
  state.step_closed = closed;
  state.step_latch = latch;

  /* dm_ifm also latches at a dropped epoch and restarts its counts there, but that record is never written */
  state.step_epoch = latch || epoch == TIME_EPOCH_DROPPED;
  state.step_bus = bus;

  /* dm_time writes the front-end record only when RECORD is in force for the epoch sample on the bus */
  state.step_record = (ifmm_status_word(0) >> IFM_STATUS_RECORD) & 1;
}

static void mitigation_step(void) {
  long long latch_cycle = state.step_edge + LATCH_CYCLES;
  long long first = model_fe_input_cycle(state.samples - 1) + 3;
  int armed_slots = 0;
  int slot;

  if (!state.step_due) return;
  state.step_due = 0;
  for (slot = 0; slot < 8; slot++) armed_slots |= time_armed_at(first + slot) << slot;
  ifmm_fe_window(state.step_closed, state.agc_window);
  ifmm_fe_state(model_fe_gain(latch_cycle), agc_count_at(latch_cycle), model_fe_dc(0, latch_cycle),
                model_fe_dc(1, latch_cycle));
  ifmm_epoch_slots((long long)time_epoch_index_at(first + 6), armed_slots);
  (void)ifmm_step((long long)(state.samples - 1), state.step_i, state.step_q, 0, state.step_epoch);
  state.exclude_next = state.plain ? 0 : ifmm_exclude();

  while (ifmm_record_count() > 0) {
    uint64_t words[IFMM_RECORD_WORDS];
    int word;
    for (word = 0; word < IFMM_RECORD_WORDS; word++) words[word] = (uint64_t)ifmm_record_word(0, word);
    if (state.step_record && state.step_latch) {
      time_front_end_record(ifmm_record_flags(0), words, (uint64_t)state.step_bus);
    }
    ifmm_record_pop();
  }
  while (ifmm_event_count() > 0) {
    record_t record;
    int word;
    memset(&record, 0, sizeof(record));
    record.ring = RING_EVENT;
    record.words = IFMM_EVENT_WORDS;
    for (word = 0; word < IFMM_EVENT_WORDS; word++) record.word[word] = (uint64_t)ifmm_event_word(0, word);
    model_emit_event_record(&record);
    ifmm_event_pop();

    /* the channel-event mux takes a record within a few cycles, far inside a sample, so it leaves at once */
    ifmm_event_leave();
  }
  if (ifmm_irq_pulses() > 0) regs_ifm_irq();
}

/*
 * The plain bus: the DC-removed samples delayed by L with no exclusion,
 * written here without the mitigation model, for the bypass test. The
 * mitigation model still runs beside it and must give the same bus.
 */
void model_fe_plain_bus(int on) { state.plain = on; }

int model_fe_faults(void) { return state.faults; }
const char *model_fe_fault_reason(void) { return state.fault_reason; }

/* value is {fe_i, fe_q} as the input register takes it at this edge */
void model_fe_edge(long long edge, int value, int latch_now) {
  int64_t k;
  if (!state.released) return;
  k = edge - state.edge0;
  if (k < 0) return;

  if (k >= 2 && k <= ALIGN_EDGES && ((value ^ state.previous) & 0xff) != 0) state.counts[k % 8]++;
  state.previous = value;

  if (k == DECISION_EDGE) {
    int change = 0;
    int best = 0;
    int position;
    int capture;
    for (position = 0; position < 8; position++) {
      if (state.counts[position] > best) {
        best = state.counts[position];
        change = position;
      }
    }
    capture = (change + state.phase) % 8;
    state.first_capture = capture >= 2 ? 2056 + capture : 2064 + capture;
    state.aligned = 1;
  }

  if (state.aligned && k >= state.first_capture && (k - state.first_capture) % 8 == 0) {
    int exclude;
    mitigation_step();
    exclude = state.exclude_next;
    int sample_i = component(&state.estimate[0], sign_extend4(value >> 4), exclude);
    int sample_q = component(&state.estimate[1], sign_extend4(value), exclude);
    int64_t absolute = edge;
    int slot;
    int closed = agc_sample(absolute, sign_extend4(value >> 4), sign_extend4(value), exclude);
    if (state.dc_changes == HISTORY) {
      for (slot = 1; slot < HISTORY; slot++) {
        state.dc_cycle[slot - 1] = state.dc_cycle[slot];
        state.dc_value[0][slot - 1] = state.dc_value[0][slot];
        state.dc_value[1][slot - 1] = state.dc_value[1][slot];
      }
      state.dc_changes--;
    }
    state.dc_cycle[state.dc_changes] = absolute + 5;
    state.dc_value[0][state.dc_changes] = (int)floor_shift(state.estimate[0] + DC_HALF, 24);
    state.dc_value[1][state.dc_changes] = (int)floor_shift(state.estimate[1] + DC_HALF, 24);
    state.dc_changes++;

    mitigation_bus(absolute, sample_i, sample_q, closed, latch_now);
    state.samples++;
  }
}

/* dm_fe's sample_index in a cycle, from edge m(n) + 2 to m(n) + 9 */
long long model_fe_capture_index_at(long long cycle) {
  int64_t k;
  if (!state.released || !state.aligned) return 0;
  k = cycle - state.edge0 - 2;
  if (k < state.first_capture) return 0;
  return (k - state.first_capture) / 8;
}

/* sample_index on the bus in a cycle, from edge m(n + L) + 2 to m(n + L) + 9, and 0 before bus sample 0 */
long long model_fe_index_at(long long cycle) {
  long long capture = model_fe_capture_index_at(cycle);
  return capture < DELAY_SAMPLES ? 0 : capture - DELAY_SAMPLES;
}

/* the cycle whose input value sample n takes: the one before its capture edge */
long long model_fe_input_cycle(long long n) { return state.edge0 + state.first_capture + 8 * n - 1; }

/* the same cycle for the bus timeline, which shows sample n where the capture timeline shows n + L */
long long model_fe_bus_input_cycle(long long n) { return model_fe_input_cycle(n + DELAY_SAMPLES); }

int model_fe_aligned(void) { return state.aligned; }
