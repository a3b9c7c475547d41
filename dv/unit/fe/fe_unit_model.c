#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define MEASURE_EDGES 2048
#define ARM_EDGE 2058
#define FRAC_BITS 24
#define HISTORY 16

typedef struct {
  int enable, freeze, shift;
  int window, threshold, target, hysteresis, gain_min, gain_max, agc_freeze;
} sample_config_t;

typedef struct {
  long long edge;
  int previous_pins;
  int transitions[8];
  int change_position;
  int capture_position;
  int aligned;
  int aligned_pulse;

  /* bus */
  int bus_active;
  long long bus_edge; /* edge that starts the cycle of the last sample_valid */
  long long next_index;
  long long index;
  int sample_i, sample_q;

  /* dc */
  int64_t estimate[2];
  int rounded[2];
  int pending_round[2];
  long long round_edge;

  /* agc */
  long long window_samples;
  long long accumulated;
  long long count;
  int window_pulse;
  int gain;
  int step_pending;
  long long step_edge;
  int step;
  sample_config_t step_config;
} model_t;

static model_t m;
static long long excluded_total; /* over every reset of the run */

static int sign4(int v) { return (v & 8) ? (v & 15) - 16 : (v & 15); }

static int64_t floor_shift(int64_t value, int shift) {
  int64_t divisor = (int64_t)1 << shift;
  int64_t q = value / divisor;
  if ((value % divisor) != 0 && value < 0) q--;
  return q;
}

void fem_reset(void) {
  memset(&m, 0, sizeof(m));
  m.edge = -1;
  m.gain = 32;
}

static void restart_alignment(void) {
  m.edge = -1;
  memset(m.transitions, 0, sizeof(m.transitions));
  m.aligned = 0;
  m.bus_active = 0;
  m.next_index = 0;
  m.index = 0;
  m.window_samples = 0;
  m.accumulated = 0;
}

static int magnitude(int x) { return x < 0 ? -x : x; }

/*
 * one captured sample, presented at this edge with the configuration of its
 * capture cycle; an excluded sample keeps the DC estimate and fills its AGC
 * window without adding to the count
 */
static void process_sample(int pins, const sample_config_t *c, int exclude) {
  int k;
  int big;
  int shift = c->shift > 24 ? 24 : c->shift;
  int window = c->window < 4 ? 4 : (c->window > 20 ? 20 : c->window);
  int x[2];
  int y[2];

  x[0] = sign4(pins >> 4);
  x[1] = sign4(pins);
  for (k = 0; k < 2; k++) {
    int64_t a = m.estimate[k];
    int64_t target = (int64_t)(2 * x[k]) << FRAC_BITS;
    y[k] = c->enable ? 2 * x[k] - m.rounded[k] : 2 * x[k];
    if (!c->enable)
      a = 0;
    else if (!c->freeze && !exclude)
      a = a + floor_shift(target - a, shift);
    m.estimate[k] = a;
    m.pending_round[k] = (int)floor_shift(a + ((int64_t)1 << (FRAC_BITS - 1)), FRAC_BITS);
  }
  m.round_edge = m.edge + 3;

  m.bus_active = 1;
  m.bus_edge = m.edge;
  m.index = m.next_index++;
  m.sample_i = y[0];
  m.sample_q = y[1];

  if (exclude) excluded_total++;
  big = exclude ? 0 : (magnitude(x[0]) >= c->threshold) + (magnitude(x[1]) >= c->threshold);
  if (m.window_samples + 1 >= (1LL << window)) {
    long long lower = (long long)c->target - c->hysteresis;
    long long upper = (long long)c->target + c->hysteresis;
    m.count = m.accumulated + big;
    m.accumulated = 0;
    m.window_samples = 0;
    m.window_pulse = 1;
    m.step = (m.count < lower) - (m.count > upper);
    m.step_pending = 1;
    m.step_edge = m.edge + 2;
    m.step_config = *c;
  } else {
    m.accumulated += big;
    m.window_samples++;
  }
}

/*
 * One rising edge with the inputs of the cycle before it. Edge numbers count
 * from the start of an alignment, and the outputs read after a call are those
 * of the cycle that follows the edge.
 */
void fem_edge(int pins, int realign, int phase, int dc_enable, int dc_freeze, int dc_shift,
              int agc_window, int agc_threshold, int agc_target, int agc_hysteresis, int gain_min,
              int gain_max, int agc_freeze, int manual, int manual_gain, int exclude) {
  static int captured_pins;
  static long long captured_edge = -100;
  static sample_config_t captured_config;
  sample_config_t c;
  long long absolute;
  int k;

  m.edge++;
  m.aligned_pulse = 0;
  m.window_pulse = 0;

  c.enable = dc_enable;
  c.freeze = dc_freeze;
  c.shift = dc_shift;
  c.window = agc_window;
  c.threshold = agc_threshold;
  c.target = agc_target;
  c.hysteresis = agc_hysteresis;
  c.gain_min = gain_min;
  c.gain_max = gain_max;
  c.agc_freeze = agc_freeze;

  /* gain: manual wins, otherwise the step of a closed window */
  absolute = m.edge;
  if (manual) {
    m.gain = manual_gain;
  } else if (m.step_pending && absolute == m.step_edge && !m.step_config.agc_freeze) {
    int g = m.gain + m.step;
    if (g < m.step_config.gain_min) g = m.step_config.gain_min;
    if (g > m.step_config.gain_max) g = m.step_config.gain_max;
    m.gain = g;
  }
  if (m.step_pending && absolute >= m.step_edge) m.step_pending = 0;
  if (absolute == m.round_edge) {
    m.rounded[0] = m.pending_round[0];
    m.rounded[1] = m.pending_round[1];
  }

  if (realign) {
    long long keep_step = m.step_edge - m.edge;
    long long keep_round = m.round_edge - m.edge;
    restart_alignment();
    captured_edge = -100;
    m.step_edge = keep_step - 1;
    m.round_edge = keep_round - 1;
    m.previous_pins = pins;
    return;
  }

  /* configuration sampled at the edge after the capture, bus two edges after it */
  if (m.aligned && captured_edge == m.edge - 1) {
    captured_config = c;
  }
  if (m.aligned && captured_edge == m.edge - 2) {
    process_sample(captured_pins, &captured_config, exclude);
  }

  if (m.edge >= 1 && m.edge <= MEASURE_EDGES && pins != m.previous_pins) {
    m.transitions[m.edge % 8]++;
  }
  if (m.edge == ARM_EDGE) {
    int best = 0;
    for (k = 1; k < 8; k++)
      if (m.transitions[k] > m.transitions[best]) best = k;
    m.change_position = best;
    m.capture_position = (best + phase) & 7;
    m.aligned = 1;
    m.aligned_pulse = 1;
  }
  if (m.aligned && m.edge >= ARM_EDGE && (m.edge & 7) == m.capture_position) {
    captured_pins = pins;
    captured_edge = m.edge;
  }
  m.previous_pins = pins;
}

void fem_set_next_index(long long index) { m.next_index = index; }

/* outputs of the cycle after the last edge */
long long fem_get(int what) {
  long long since = m.edge - m.bus_edge;
  int active = m.bus_active && since >= 0;
  switch (what) {
    case 0: return active && since == 0;
    case 1: return active ? (since & 7) : 0;
    case 2: return m.bus_active ? m.index : 0;
    case 3: return m.sample_i;
    case 4: return m.sample_q;
    case 5: return m.gain;
    case 6: return m.aligned;
    case 7: return m.change_position;
    case 8: return m.count;
    case 9: return m.rounded[0];
    case 10: return m.rounded[1];
    case 11: return m.aligned_pulse;
    case 12: return m.window_pulse;
    case 13: return active;
    case 14: return excluded_total;
    default: return -1;
  }
}

#ifdef __cplusplus
}
#endif
