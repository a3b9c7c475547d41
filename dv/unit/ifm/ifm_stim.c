#include <math.h>
#include <stdint.h>
#include <string.h>

#include "../../../sw/dm_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

#define STIM_TONES 4
#define STIM_LIMIT 30
#define TWO_PI 6.283185307179586

typedef struct {
  int enabled;
  double amplitude;
  double frequency;
  double rate;
  double phase;
} tone_t;

typedef struct {
  int enabled;
  double amplitude;
  int width;
  int period;
  int position;
  double phase;
} pulses_t;

typedef struct {
  uint64_t state;
  uint64_t choice;
  double sigma;
  int dc_i, dc_q;
  int low, high;
  tone_t tone[STIM_TONES];
  pulses_t pulses;
  long long count;
  int spare_valid;
  double spare;
} stim_t;

static stim_t s;

static uint64_t xorshift(uint64_t *state) {
  uint64_t x = *state;
  x ^= x >> 12;
  x ^= x << 25;
  x ^= x >> 27;
  *state = x;
  return x * 0x2545f4914f6cdd1dULL;
}

static uint64_t next_random(void) { return xorshift(&s.state); }

static double uniform(void) { return (double)(next_random() >> 11) * (1.0 / 9007199254740992.0); }

static double gaussian(void) {
  double u, v, r;
  if (s.spare_valid) {
    s.spare_valid = 0;
    return s.spare;
  }
  do {
    u = 2.0 * uniform() - 1.0;
    v = 2.0 * uniform() - 1.0;
    r = u * u + v * v;
  } while (r >= 1.0 || r == 0.0);
  r = sqrt(-2.0 * log(r) / r);
  s.spare = v * r;
  s.spare_valid = 1;
  return u * r;
}

static int quantize(double value) {
  long rounded = lround(value);
  if (rounded > s.high) rounded = s.high;
  if (rounded < s.low) rounded = s.low;
  return (int)rounded;
}

/* the samples restart from the seed; the stream of ifms_random is seeded once */
void ifms_reset(long long seed) {
  uint64_t choice = s.choice;
  memset(&s, 0, sizeof(s));
  s.state = 0x9e3779b97f4a7c15ULL ^ (uint64_t)seed;
  if (s.state == 0) s.state = 1;
  s.choice = choice != 0 ? choice : (0x6a09e667f3bcc909ULL ^ ((uint64_t)seed << 17));
  s.low = -STIM_LIMIT;
  s.high = STIM_LIMIT;
}

int ifms_random(int low, int high) {
  if (high <= low) return low;
  return low + (int)(xorshift(&s.choice) % (uint64_t)(high - low + 1));
}

void ifms_noise(double sigma, int dc_i, int dc_q) {
  s.sigma = sigma;
  s.dc_i = dc_i;
  s.dc_q = dc_q;
}

void ifms_range(int low, int high) {
  s.low = low;
  s.high = high;
}

/* frequency and rate in cycles per sample and cycles per sample squared */
void ifms_tone(int tone, double amplitude, double frequency, double rate, double phase) {
  if (tone < 0 || tone >= STIM_TONES) return;
  s.tone[tone].enabled = 1;
  s.tone[tone].amplitude = amplitude;
  s.tone[tone].frequency = frequency;
  s.tone[tone].rate = rate;
  s.tone[tone].phase = phase;
}

void ifms_tone_enable(int tone, int enabled) {
  if (tone < 0 || tone >= STIM_TONES) return;
  s.tone[tone].enabled = enabled;
}

/* a pulse of width samples starts every period samples, at a random carrier phase */
void ifms_pulses(double amplitude, int width, int period) {
  s.pulses.enabled = amplitude > 0.0 && width > 0 && period > 0;
  s.pulses.amplitude = amplitude;
  s.pulses.width = width;
  s.pulses.period = period;
  s.pulses.position = 0;
}

void ifms_next(int *sample_i, int *sample_q) {
  double value_i = s.sigma * gaussian() + s.dc_i;
  double value_q = s.sigma * gaussian() + s.dc_q;
  for (int t = 0; t < STIM_TONES; t++) {
    tone_t *tone = &s.tone[t];
    double angle = TWO_PI * tone->phase;
    if (tone->enabled) {
      value_i += tone->amplitude * cos(angle);
      value_q += tone->amplitude * sin(angle);
    }
    tone->phase += tone->frequency;
    tone->phase -= floor(tone->phase);
    tone->frequency += tone->rate;
  }
  if (s.pulses.enabled) {
    if (s.pulses.position == 0) s.pulses.phase = uniform();
    if (s.pulses.position < s.pulses.width) {
      double angle = TWO_PI * s.pulses.phase;
      value_i += s.pulses.amplitude * cos(angle);
      value_q += s.pulses.amplitude * sin(angle);
      s.pulses.phase += 0.13;
    }
    s.pulses.position++;
    if (s.pulses.position >= s.pulses.period) s.pulses.position = 0;
  }
  *sample_i = quantize(value_i);
  *sample_q = quantize(value_q);
  s.count++;
}

long long ifms_count(void) { return s.count; }

/* the mitigation part of the firmware's register header, item by item in the
   order of the bench's table */
static const unsigned header_items[] = {
    DM_IFM_BASE, DM_IFM_MODE, DM_IFM_BLANK, DM_IFM_BLANK_WINDOW, DM_IFM_OVERLOAD,
    DM_IFM_NOTCH_A, DM_IFM_NOTCH_B, DM_IFM_GAIN, DM_IFM_GAIN_TARGET, DM_IFM_GAIN_HYST,
    DM_IFM_CTRL, DM_IFM_STATUS, DM_IFM_GAIN_NOW, DM_IFM_FREQ, DM_IFM_RATIO,
    DM_IFM_BLANKED, DM_IFM_SATURATED, DM_IFM_EVENTS_LOST, DM_IRQ_IFM,

    DM_IFM_MODE_BLANK_MASK | DM_IFM_MODE_NOTCH_MASK | DM_IFM_MODE_GAIN_MASK |
        DM_IFM_MODE_RECORD | DM_IFM_MODE_EVENTS,
    DM_IFM_BLANK_THRESHOLD_MASK | DM_IFM_BLANK_MULT_MASK | DM_IFM_BLANK_MEAN_SHIFT_MASK,
    DM_IFM_BLANK_WINDOW_PRE_MASK | DM_IFM_BLANK_WINDOW_POST_MASK,
    DM_IFM_OVERLOAD_SET_MASK | DM_IFM_OVERLOAD_CLEAR_MASK | DM_IFM_OVERLOAD_HOLD_MASK,
    DM_IFM_NOTCH_A_POLE_MASK | DM_IFM_NOTCH_A_AVG_MASK | DM_IFM_NOTCH_A_STEP_ACQ_MASK |
        DM_IFM_NOTCH_A_POLE_ACQ_MASK | DM_IFM_NOTCH_A_STEP_TRK_MASK | DM_IFM_NOTCH_A_HOLD_MASK,
    DM_IFM_NOTCH_B_SET_MASK | DM_IFM_NOTCH_B_CLEAR_MASK,
    DM_IFM_GAIN_MANUAL_MASK | DM_IFM_GAIN_THRESHOLD_MASK | DM_IFM_GAIN_WINDOW_MASK,
    DM_IFM_GAIN_TARGET_MASK, DM_IFM_GAIN_HYST_MASK,

    DM_IFM_MODE_BLANK_SHIFT, DM_IFM_MODE_NOTCH_SHIFT, DM_IFM_MODE_GAIN_SHIFT,
    DM_IFM_BLANK_THRESHOLD_SHIFT, DM_IFM_BLANK_MULT_SHIFT, DM_IFM_BLANK_MEAN_SHIFT_SHIFT,
    DM_IFM_BLANK_WINDOW_PRE_SHIFT, DM_IFM_BLANK_WINDOW_POST_SHIFT,
    DM_IFM_OVERLOAD_SET_SHIFT, DM_IFM_OVERLOAD_CLEAR_SHIFT, DM_IFM_OVERLOAD_HOLD_SHIFT,
    DM_IFM_NOTCH_A_POLE_SHIFT, DM_IFM_NOTCH_A_AVG_SHIFT, DM_IFM_NOTCH_A_STEP_ACQ_SHIFT,
    DM_IFM_NOTCH_A_POLE_ACQ_SHIFT, DM_IFM_NOTCH_A_STEP_TRK_SHIFT, DM_IFM_NOTCH_A_HOLD_SHIFT,
    DM_IFM_NOTCH_B_SET_SHIFT, DM_IFM_NOTCH_B_CLEAR_SHIFT,
    DM_IFM_GAIN_MANUAL_SHIFT, DM_IFM_GAIN_THRESHOLD_SHIFT, DM_IFM_GAIN_WINDOW_SHIFT,

    DM_IFM_BLANK_OFF, DM_IFM_BLANK_DIRECT, DM_IFM_BLANK_RELATIVE,
    DM_IFM_NOTCH_BLANKER, DM_IFM_NOTCH_SECTION1, DM_IFM_NOTCH_SECTION2, DM_IFM_NOTCH_AUTO,
    DM_IFM_GAIN_UNITY, DM_IFM_GAIN_MANUAL_MODE, DM_IFM_GAIN_AUTO, DM_IFM_GAIN_ONE,
    DM_IFM_CTRL_APPLY, DM_IFM_CTRL_RESTART1, DM_IFM_CTRL_RESTART2, DM_IFM_CTRL_PENDING,

    DM_IFM_STATUS_OVERLOAD, DM_IFM_STATUS_DETECT1, DM_IFM_STATUS_INSERT1,
    DM_IFM_STATUS_DETECT2, DM_IFM_STATUS_INSERT2, DM_IFM_STATUS_SOURCE_MASK,
    DM_IFM_STATUS_SOURCE_SHIFT, DM_IFM_STATUS_RECORD, DM_IFM_STATUS_EVENTS,
    DM_IFM_STATUS_IN_FLIGHT, DM_IFM_GAIN_NOW_MASK,
    DM_IFM_FREQ1_MASK, DM_IFM_FREQ1_SHIFT, DM_IFM_FREQ2_MASK, DM_IFM_FREQ2_SHIFT,
    DM_IFM_RATIO1_MASK, DM_IFM_RATIO1_SHIFT, DM_IFM_RATIO2_MASK, DM_IFM_RATIO2_SHIFT,
    DM_IFM_EVENTS_LOST_MASK};

int ifms_header_items(void) { return (int)(sizeof header_items / sizeof header_items[0]); }

int ifms_header(int item) { return (int)header_items[item]; }

#ifdef __cplusplus
}
#endif
