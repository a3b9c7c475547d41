#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "dm_dpi.h"
#include "dm_model.h"

#define SAMPLE_RATE 56.25e6
#define CHIP_RATE 1.023e6
#define E1_CHIPS 4092
#define TWO_POW_32 4294967296.0

static int failures;

static void expect(int condition, const char *what, double seen, double wanted) {
  printf("model_check: %s %-46s seen %.6g wanted %.6g\n", condition ? "ok  " : "FAIL", what, seen, wanted);
  if (!condition) failures++;
}

/* firmware's coefficient encoding: the smallest exponent that keeps the mantissa in 16 bits */
static uint32_t coefficient(double value) {
  int exponent;
  for (exponent = 0; exponent < 32; exponent++) {
    double mantissa = floor(value * pow(2.0, 16 - exponent) + 0.5);
    if (mantissa < 65536.0) return (uint32_t)mantissa | ((uint32_t)exponent << 16);
  }
  return 0xffff | (31u << 16);
}

static int dump_records_of(int channel, int full_only) {
  int k;
  int count = 0;
  for (k = 0; k < model_expected_count(RING_DUMP); k++) {
    uint64_t header = (uint64_t)model_expected_word(RING_DUMP, k, 0);
    if ((int)((header >> 16) & 0xff) != channel) continue;
    if (full_only && (header & (1u << 9))) continue;
    count++;
  }
  return count;
}

/* mean C/N0 status of the last full dumps, in dB-Hz */
static double mean_cn0(int channel, int last) {
  int k;
  int used = 0;
  double sum = 0.0;
  for (k = model_expected_count(RING_DUMP) - 1; k >= 0 && used < last; k--) {
    uint64_t header = (uint64_t)model_expected_word(RING_DUMP, k, 0);
    if ((int)((header >> 16) & 0xff) != channel || (header & (1u << 9))) continue;
    sum += (double)((uint64_t)model_expected_word(RING_DUMP, k, 14) & 0x3ff) / 16.0;
    used++;
  }
  return used ? sum / used : 0.0;
}

static int events_of(int code) {
  int k;
  int count = 0;
  for (k = 0; k < model_expected_count(RING_EVENT); k++) {
    uint64_t header = (uint64_t)model_expected_word(RING_EVENT, k, 0);
    if ((int)((header >> 16) & 0xff) == code) count++;
  }
  return count;
}

/*
 * Closed-loop run of the engine and loop-processor models on the front-end
 * model: a channel started on the true phase must hold code and carrier
 * lock, which ties the sign conventions of the two models together.
 */
static void check_tracking(long long seed, double cn0, double code_offset, double doppler_offset, double seconds) {
  const int channel = 9;
  const int data_slot = 12;
  const int pilot_slot = 62;
  const double doppler = -2345.0;
  const double doppler_rate = 0.0;
  const long long start = 1000;
  const long long samples = (long long)(seconds * SAMPLE_RATE);
  const double bn_dll = 2.0;
  const double bn_pll = 10.0;
  const double bf_fll = 4.0;
  const double update = 0.004;
  const double gain_cboc_minus = 15.15253;
  const double c = TWO_POW_32 / SAMPLE_RATE;
  double truth;
  double whole;
  double carrier;
  double code_rate;
  double w0;
  code_phase_t phase;
  uint64_t nco_carrier;
  uint32_t nco_code_rate;
  int32_t nco_carr_rate;
  uint64_t mode;
  long long n;
  int sat;
  int word;
  char label[80];

  fe_init(seed);
  fe_set_front(2.5, 32, 0.5, 0.0, 0.0, 0);
  sat = fe_add_e1(data_slot, pilot_slot, 3, cn0, 777.25 + 7 * E1_CHIPS, doppler, doppler_rate, 0.3);
  model_reset();
  for (word = 0; word < MODEL_CODE_WORDS; word++) model_code_write(word, fe_code_word(word));

  w0 = bn_pll / 0.53;
  model_trk_config(channel, 0, (3u << 8) | (255u << 16) | (3u << 24));
  model_trk_config(channel, 1, coefficient(4.0 * bn_dll * 8589934592.0 / (gain_cboc_minus * SAMPLE_RATE)));
  model_trk_config(channel, 2, 0);
  model_trk_config(channel, 3, coefficient(1.414 * w0 * c));
  model_trk_config(channel, 4, coefficient(w0 * w0 * update * c));
  model_trk_config(channel, 5, 0);
  model_trk_config(channel, 6, coefficient(4.0 * bf_fll * c));
  model_trk_config(channel, 7, 120u | (4u << 8) | (8u << 12) | (154u << 16) | (4u << 24) | (8u << 28));

  truth = fe_code_phase(sat, start) + code_offset;
  whole = floor(truth);
  carrier = fe_carrier_phase(sat, start);
  code_rate = (CHIP_RATE + (doppler + doppler_offset) / 1540.0) / SAMPLE_RATE * TWO_POW_32;
  mode = 3u | (2u << 2) | ((uint64_t)pilot_slot << 4) | ((uint64_t)data_slot << 12) | ((uint64_t)0x0ccd << 20) |
         ((uint64_t)0x8000 << 36);
  model_engine_command(OP_START, channel, 0, start, (int)(uint32_t)((truth - whole) * TWO_POW_32),
                       (int)((long long)whole % E1_CHIPS), (int)((long long)whole / E1_CHIPS), 0,
                       (int)(uint32_t)((carrier - floor(carrier)) * TWO_POW_32), (int)(uint32_t)llround(code_rate),
                       (int)lround((doppler + doppler_offset) / SAMPLE_RATE * TWO_POW_32), (long long)mode, 0);

  for (n = 0; n < samples; n++) {
    int sample_i;
    int sample_q;
    fe_next_sample(32, &sample_i, &sample_q);
    model_sample(n, 2 * sample_i, 2 * sample_q, 0);
  }

  engine_channel_state(channel, &phase, &nco_carrier, &nco_code_rate, &nco_carr_rate);
  {
    double nco = ((double)phase.code_count * E1_CHIPS + phase.chip) + phase.fraction / TWO_POW_32;
    double reference = fe_code_phase(sat, samples);
    double error = fmod(nco - reference + 1.5 * 25 * E1_CHIPS, 25.0 * E1_CHIPS) - 0.5 * 25 * E1_CHIPS;
    double frequency = (double)nco_carr_rate * SAMPLE_RATE / TWO_POW_32;
    double estimate = mean_cn0(channel, 50);
    int full = dump_records_of(channel, 1);

    snprintf(label, sizeof(label), "%.0f dB-Hz, %.2f chip, %.0f Hz: full dumps", cn0, code_offset, doppler_offset);
    expect(abs(full - (int)(seconds / update) + 1) <= 1, label, full, (int)(seconds / update) - 1);
    expect(dump_records_of(channel, 0) - full == 1, "  one partial dump, the first", dump_records_of(channel, 0) - full,
           1);
    expect(fabs(error) < 0.02, "  code phase error at the end, chips", error, 0.0);
    expect(fabs(frequency - doppler) < 2.0, "  carrier rate at the end, Hz", frequency, doppler);
    expect(fabs(estimate - cn0) < 2.0, "  C/N0 estimate over the last 200 ms, dB-Hz", estimate, cn0);
    expect(events_of(EVT_CODE_LOCK) == 1, "  code lock gained once", events_of(EVT_CODE_LOCK), 1);
    expect(events_of(EVT_CODE_UNLOCK) == 0, "  code lock never lost", events_of(EVT_CODE_UNLOCK), 0);
    expect(events_of(EVT_PHASE_LOCK) >= 1, "  phase lock gained", events_of(EVT_PHASE_LOCK), 1);
    expect(((model_trk_status(channel) >> 12) & 3) != 0, "  PLL closed at the end", (model_trk_status(channel) >> 12) & 3,
           1);
  }
}

static void page_write(int channel, int offset, uint32_t value, long long index) {
  if (model_reg_write_at(0x11000 + 0x80 * channel + offset, (int)value, 0xf, index) != 0) failures++;
}

/*
 * The same closed loop through the front-end model of the block: input
 * changes at a cycle phase, alignment, capture, DC removal, and a channel
 * started through its register page as the top-level tests start it.
 */
static void check_front_end_path(long long seed) {
  const int channel = 5;
  const int data_slot = 20;
  const int pilot_slot = 70;
  const double doppler = 3210.0;
  const long long first_cycle = 45;
  const long long edges = (long long)(0.15 * SAMPLE_RATE) * 8;
  const double c = TWO_POW_32 / SAMPLE_RATE;
  const double w0 = 10.0 / 0.53;
  long long edge;
  long long fe_samples = 0;
  int value = 0;
  int started = 0;
  int sat;
  int word;

  fe_init(seed);
  fe_set_front(2.5, 32, 0.5, 0.3, -0.2, 0);
  sat = fe_add_e1(data_slot, pilot_slot, 1, 45.0, 1234.5, doppler, 0.0, 0.7);
  model_reset();
  model_regs_reset(4);
  for (word = 0; word < MODEL_CODE_WORDS; word++) model_reg_write(4 * word, fe_code_word(word), 0xf);
  model_fe_release(13);

  for (edge = 0; edge < edges; edge++) {
    /* the driver changes the pins after edge first_cycle + 8 j, so edge e takes the pins of cycle e - 1 */
    if (edge - 1 >= first_cycle && (edge - 1 - first_cycle) % 8 == 0) {
      int sample_i;
      int sample_q;
      fe_next_sample(32, &sample_i, &sample_q);
      value = ((sample_i & 15) << 4) | (sample_q & 15);
      fe_samples++;
    }
    model_fe_edge(edge, value, 0);

    if (!started && model_fe_aligned() && edge > 3000) {
      long long now = model_fe_index_at(edge);
      long long start = now + 3000;
      long long fe_sample = (model_fe_input_cycle(start) - first_cycle) / 8;
      double truth = fe_code_phase(sat, fe_sample);
      double carrier = fe_carrier_phase(sat, fe_sample);
      long long whole = (long long)floor(truth);
      uint64_t mode = 3u | (2u << 2) | ((uint64_t)pilot_slot << 4) | ((uint64_t)data_slot << 12);
      page_write(channel, 0x08, (uint32_t)mode, now);
      page_write(channel, 0x0C, 0x80000ccdu, now);
      page_write(channel, 0x14, (3u << 8) | (255u << 16) | (3u << 24), now);
      page_write(channel, 0x18, coefficient(4.0 * 2.0 * 8589934592.0 / (15.15253 * SAMPLE_RATE)), now);
      page_write(channel, 0x20, coefficient(1.414 * w0 * c), now);
      page_write(channel, 0x24, coefficient(w0 * w0 * 0.004 * c), now);
      page_write(channel, 0x2C, coefficient(4.0 * 4.0 * c), now);
      page_write(channel, 0x30, 120u | (4u << 8) | (8u << 12) | (154u << 16) | (4u << 24) | (8u << 28), now);
      page_write(channel, 0x3C, (uint32_t)start, now);
      page_write(channel, 0x40, (uint32_t)(start >> 32), now);
      page_write(channel, 0x44, (uint32_t)((truth - (double)whole) * TWO_POW_32), now);
      page_write(channel, 0x48, (uint32_t)(whole % E1_CHIPS) | ((uint32_t)((whole / E1_CHIPS) % 25) << 12), now);
      page_write(channel, 0x50, (uint32_t)((carrier - floor(carrier)) * TWO_POW_32), now);
      page_write(channel, 0x54, (uint32_t)llround((CHIP_RATE + doppler / 1540.0) / SAMPLE_RATE * TWO_POW_32), now);
      page_write(channel, 0x58, (uint32_t)(int32_t)lround(doppler / SAMPLE_RATE * TWO_POW_32), now);
      page_write(channel, 0x00, 1, now);
      started = 1;
    }
  }

  {
    code_phase_t phase;
    uint64_t nco_carrier;
    uint32_t nco_code_rate;
    int32_t nco_carr_rate;
    long long last = model_fe_index_at(edges + 1);
    long long fe_sample = (model_fe_input_cycle(last + 1) - first_cycle) / 8;
    double nco;
    double error;
    engine_channel_state(channel, &phase, &nco_carrier, &nco_code_rate, &nco_carr_rate);
    nco = ((double)phase.code_count * E1_CHIPS + phase.chip) + phase.fraction / TWO_POW_32;
    error = fmod(nco - fe_code_phase(sat, fe_sample) + 1.5 * 25 * E1_CHIPS, 25.0 * E1_CHIPS) - 0.5 * 25 * E1_CHIPS;
    expect(started, "front-end path: channel started through its page", started, 1);
    expect(dump_records_of(channel, 1) >= 34, "  full dumps", dump_records_of(channel, 1), 36);
    expect(fabs(error) < 0.005, "  code phase error at the end, chips", error, 0.0);
    expect(events_of(EVT_CODE_LOCK) == 1, "  code lock gained once", events_of(EVT_CODE_LOCK), 1);
  }
}

int model_check(long long seed) {
  failures = 0;
  check_tracking(seed, 45.0, 0.0, 0.0, 0.3);
  check_tracking(seed + 1, 40.0, 0.05, 20.0, 0.3);
  check_front_end_path(seed + 2);
  return failures;
}
