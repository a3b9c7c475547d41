#include <stdint.h>
#include <string.h>

#include "dm_dpi.h"
#include "dm_model.h"

#define ALIGN_EDGES 2048
#define DECISION_EDGE 2058
#define DC_HALF (1 << 23)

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
} fe_model_t;

static fe_model_t state;

static int sign_extend4(int value) { return (value & 8) ? (value & 15) - 16 : (value & 15); }

static int64_t floor_shift(int64_t value, int amount) { return value >> amount; }

void model_fe_reset(void) {
  memset(&state, 0, sizeof(state));
  state.phase = 4;
  state.dc_shift = 16;
  state.dc_enable = 1;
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
  if (state.dc_enable) *estimate += floor_shift(((int64_t)x << 25) - *estimate, k);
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
    engine_sample((uint64_t)state.samples, sample_i, sample_q, latch_now);
    state.samples++;
  }
}

/* sample_index on the bus in a cycle, from edge m(n) + 2 to m(n) + 9 */
long long model_fe_index_at(long long cycle) {
  int64_t k;
  if (!state.released || !state.aligned) return 0;
  k = cycle - state.edge0 - 2;
  if (k < state.first_capture) return 0;
  return (k - state.first_capture) / 8;
}

/* the cycle whose input value sample n takes: the one before its capture edge */
long long model_fe_input_cycle(long long n) { return state.edge0 + state.first_capture + 8 * n - 1; }

int model_fe_aligned(void) { return state.aligned; }
