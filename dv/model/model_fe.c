#include <stdint.h>
#include <string.h>

#include "dm_dpi.h"
#include "dm_model.h"

#define ALIGN_EDGES 2048
#define DECISION_EDGE 2058
#define DC_HALF (1 << 23)
#define HISTORY 8
#define GAIN_RESET 32
#define DELAY_SAMPLES MODEL_IFM_LATENCY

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
  int delay_i[DELAY_SAMPLES];
  int delay_q[DELAY_SAMPLES];
} fe_model_t;

static fe_model_t state;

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

static void agc_sample(int64_t edge, int x_i, int x_q) {
  int window = state.agc_window < 4 ? 4 : (state.agc_window > 20 ? 20 : state.agc_window);
  int large = (magnitude4(x_i) >= state.agc_threshold) + (magnitude4(x_q) >= state.agc_threshold);
  int gain = model_fe_gain(edge + 3);
  int step = 0;
  int total;

  if (state.agc_samples < ((int64_t)1 << window) - 1) {
    state.agc_count += large;
    state.agc_samples++;
    return;
  }
  total = state.agc_count + large;
  state.agc_count = 0;
  state.agc_samples = 0;
  if (total < state.agc_target - state.agc_hysteresis) step = 1;
  if (total > state.agc_target + state.agc_hysteresis) step = -1;
  gain += step;
  if (gain < state.gain_min) gain = state.gain_min;
  if (gain > state.gain_max) gain = state.gain_max;
  remember(state.gain_cycle, state.gain_value, &state.gain_changes, edge + 4, gain);
}

/* edge 0 of the alignment: the first edge at which the core sees rst_n high */
void model_fe_release(long long edge0) {
  state.released = 1;
  state.edge0 = edge0;
}

static int component(int64_t *estimate, int x) {
  int k = state.dc_shift < 24 ? state.dc_shift : 24;
  int rounded = (int)floor_shift(*estimate + DC_HALF, 24);
  int y = state.dc_enable ? 2 * x - rounded : 2 * x;
  if (state.dc_enable && !state.dc_freeze) *estimate += floor_shift(((int64_t)x << 25) - *estimate, k);
  if (!state.dc_enable) *estimate = 0;
  return y;
}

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
    int sample_i = component(&state.estimate[0], sign_extend4(value >> 4));
    int sample_q = component(&state.estimate[1], sign_extend4(value));
    int64_t absolute = edge;
    int slot;
    agc_sample(absolute, sign_extend4(value >> 4), sign_extend4(value));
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

    /* bus timeline: sample n - L leaves the delay line as sample n is captured */
    slot = (int)(state.samples % DELAY_SAMPLES);
    if (state.samples >= DELAY_SAMPLES) {
      uint64_t bus = (uint64_t)(state.samples - DELAY_SAMPLES);
      int latch = time_sample(bus) || latch_now;
      engine_sample(bus, state.delay_i[slot], state.delay_q[slot], latch);
    }
    state.delay_i[slot] = sample_i;
    state.delay_q[slot] = sample_q;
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
