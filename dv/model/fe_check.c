#include <math.h>
#include <stdio.h>

#include "dm_dpi.h"

#define SAMPLE_RATE 56.25e6
#define E1_CHIPS 4092
#define TWO_PI 6.283185307179586476925286766559

static int failures;

static void expect(int condition, const char *what, double seen, double wanted) {
  if (condition) {
    printf("fe_check: ok   %-44s seen %.6g wanted %.6g\n", what, seen, wanted);
  } else {
    printf("fe_check: FAIL %-44s seen %.6g wanted %.6g\n", what, seen, wanted);
    failures++;
  }
}

static int code_chip(int slot, int chip) {
  int word = fe_code_word(slot * 128 + (chip >> 5));
  return ((word >> (chip & 31)) & 1) ? -1 : 1;
}

/*
 * Rebuilds the composite E1 value from the truth phase and the code tables,
 * with the components written out as the Galileo OS SIS ICD, section 2.3,
 * gives them: E1-B on CBOC(+), E1-C on CBOC(-) and subtracted.
 */
static double reference_e1(int sat, long long sample, int data_slot, int pilot_slot, int secondary_code) {
  double phase = fe_code_phase(sat, sample);
  int chip_count = (int)floor(phase);
  double fraction = phase - chip_count;
  int period = chip_count / E1_CHIPS;
  int chip = chip_count % E1_CHIPS;
  double sc_a = sin(TWO_PI * fraction) >= 0.0 ? 1.0 : -1.0;
  double sc_b = sin(TWO_PI * 6.0 * fraction) >= 0.0 ? 1.0 : -1.0;
  double e_b = fe_data_symbol(sat, fe_code_epoch(sat, sample)) * code_chip(data_slot, chip);
  double e_c = (((secondary_code >> period) & 1) ? -1.0 : 1.0) * code_chip(pilot_slot, chip);
  double a = sqrt(10.0 / 11.0);
  double b = sqrt(1.0 / 11.0);

  /* sin() at an exact zero of the subcarrier is unreliable, so skip those samples */
  if (fabs(fraction * 12.0 - floor(fraction * 12.0 + 0.5)) < 1e-6) return NAN;
  return (e_b * (a * sc_a + b * sc_b) - e_c * (a * sc_a - b * sc_b)) / sqrt(2.0);
}

static void check_waveform(long long seed) {
  const int data_slot = 3;
  const int pilot_slot = 53;
  const long long samples = 400000;
  double worst = 0.0;
  long long compared = 0;
  long long sample;
  int sat;

  fe_init(seed);
  fe_set_front(1e-9, 32, 0.5, 0.0, 0.0, 0);
  sat = fe_add_e1(data_slot, pilot_slot, 1, 200.0, 4091.3 + E1_CHIPS * 23.0, 1234.5, -50.0, 0.125);
  for (sample = 0; sample < samples; sample++) {
    double real;
    double imag;
    double value;
    double angle = TWO_PI * fe_carrier_phase(sat, sample);
    double expected = reference_e1(sat, sample, data_slot, pilot_slot, fe_secondary_code(1));
    fe_next_analog(32, &real, &imag);
    if (isnan(expected)) continue;
    value = (real * cos(angle) + imag * sin(angle)) / fe_amplitude(sat);
    if (fabs(value - expected) > worst) worst = fabs(value - expected);
    compared++;
  }
  expect(worst < 1e-4, "E1 composite across code and secondary wrap", worst, 0.0);
  expect(compared > samples * 9 / 10, "samples compared", (double)compared, (double)samples);
  compared = 0;
  worst = 0.0;
  for (sample = 0; sample < samples; sample += 7) {
    long long chip_count;
    int parts = fe_e1_parts(sat, sample, &chip_count);
    double boc_a = (parts & 1) ? -1.0 : 1.0;
    double boc_b = (parts & 2) ? -1.0 : 1.0;
    double data = (parts & 4) ? -1.0 : 1.0;
    double pilot = (parts & 8) ? -1.0 : 1.0;
    double value = (data * (sqrt(10.0 / 11.0) * boc_a + sqrt(1.0 / 11.0) * boc_b) -
                    pilot * (sqrt(10.0 / 11.0) * boc_a - sqrt(1.0 / 11.0) * boc_b)) /
                   sqrt(2.0);
    double expected = reference_e1(sat, sample, data_slot, pilot_slot, fe_secondary_code(1));
    if (isnan(expected)) continue;
    if (chip_count % (E1_CHIPS * 25) != (long long)floor(fe_code_phase(sat, sample))) {
      worst = 1.0;
      break;
    }
    if (fabs(value - expected) > worst) worst = fabs(value - expected);
    compared++;
  }
  expect(worst < 1e-4, "E1 parts rebuild the composite", worst, 0.0);
  expect(compared > samples / 8, "parts compared", (double)compared, (double)(samples / 7));
}

static void check_levels(long long seed) {
  const long long samples = 200000;
  long long sample;
  long long counts[4] = {0, 0, 0, 0};
  int sat;

  fe_init(seed);
  fe_set_front(1e-9, 32, 0.5, 0.0, 0.0, 0);
  sat = fe_add_e1(10, 60, 0, 200.0, 17.0, 0.0, 0.0, 0.0);
  for (sample = 0; sample < samples; sample++) {
    double real;
    double imag;
    double level;
    fe_next_analog(32, &real, &imag);
    level = fabs(real / fe_amplitude(sat));
    if (fabs(level - sqrt(2.0 / 11.0)) < 1e-4) counts[0]++;
    else if (fabs(level - sqrt(20.0 / 11.0)) < 1e-4) counts[1]++;
    else counts[2]++;
    if (fabs(imag) > 1e-6) counts[3]++;
  }
  expect(counts[2] == 0, "only the two CBOC magnitudes", (double)counts[2], 0.0);
  expect(counts[0] > samples / 3 && counts[1] > samples / 3, "both magnitudes near half the time",
         (double)counts[0] / samples, 0.5);
  expect(counts[3] == 0, "zero Doppler puts all power in I", (double)counts[3], 0.0);
}

/* coherent correlation against the reference over 4 ms blocks */
static void check_cn0(long long seed, double cn0, int gps) {
  const long long block = 225000;
  const int blocks = 20;
  double mean_real = 0.0;
  double mean_imag = 0.0;
  double power = 0.0;
  long long sample = 0;
  int sat;
  int k;
  char label[64];

  fe_init(seed);
  fe_set_front(2.5, 32, 0.5, 0.0, 0.0, 0);
  if (gps)
    sat = fe_add_gps(105, cn0, 300.25, -2100.0, 0.0, 0.3);
  else
    sat = fe_add_e1(7, 57, 2, cn0, 1000.5, 2100.0, 0.0, 0.3);

  for (k = 0; k < blocks; k++) {
    double sum_real = 0.0;
    double sum_imag = 0.0;
    long long n;
    for (n = 0; n < block; n++, sample++) {
      double real;
      double imag;
      double reference;
      double angle = TWO_PI * fe_carrier_phase(sat, sample);
      fe_next_analog(32, &real, &imag);
      if (gps) {
        double phase = fe_code_phase(sat, sample);
        int chip = (int)floor(phase) % 1023;
        long long epoch = fe_code_epoch(sat, sample);
        long long bit = epoch >= 0 ? epoch / 20 : -((19 - epoch) / 20);
        reference = ((fe_code_word(12800 + 5 * 32 + (chip >> 5)) >> (chip & 31)) & 1) ? -1.0 : 1.0;
        reference *= fe_data_symbol(sat, bit);
      } else {
        reference = reference_e1(sat, sample, 7, 57, fe_secondary_code(2));
        if (isnan(reference)) reference = 0.0;
      }
      sum_real += reference * (real * cos(angle) + imag * sin(angle));
      sum_imag += reference * (imag * cos(angle) - real * sin(angle));
    }
    sum_real /= block;
    sum_imag /= block;
    mean_real += sum_real;
    mean_imag += sum_imag;
    power += sum_real * sum_real + sum_imag * sum_imag;
  }
  mean_real /= blocks;
  mean_imag /= blocks;
  {
    double noise = 2.0 * 2.5 * 2.5 / block;
    double signal = power / blocks - noise;
    double measured = 10.0 * log10(signal / (2.0 * 2.5 * 2.5 / SAMPLE_RATE));
    snprintf(label, sizeof(label), "%s C/N0 at %.0f dB-Hz", gps ? "GPS" : "E1", cn0);
    expect(fabs(measured - cn0) < 0.35, label, measured, cn0);
    snprintf(label, sizeof(label), "%s carrier phase matches the truth", gps ? "GPS" : "E1");
    expect(fabs(mean_imag / fe_amplitude(sat)) < 0.1 && fabs(mean_real / fe_amplitude(sat) - 1.0) < 0.1, label,
           atan2(mean_imag, mean_real), 0.0);
  }
}

static void check_agc(long long seed) {
  const long long samples = 200000;
  double power[2] = {0.0, 0.0};
  int step;
  for (step = 0; step < 2; step++) {
    long long n;
    fe_init(seed);
    fe_set_front(2.0, 32, 0.5, 0.0, 0.0, 0);
    for (n = 0; n < samples; n++) {
      double real;
      double imag;
      fe_next_analog(32 + 4 * step, &real, &imag);
      power[step] += real * real + imag * imag;
    }
  }
  expect(fabs(10.0 * log10(power[1] / power[0]) - 2.0) < 0.05, "four AGC steps are 2 dB",
         10.0 * log10(power[1] / power[0]), 2.0);
}

static void check_quantizer(long long seed) {
  const long long samples = 200000;
  long long clipped = 0;
  long long out_of_range = 0;
  double mean = 0.0;
  long long n;
  fe_init(seed);
  fe_set_front(2.5, 32, 0.5, 1.5, 0.0, 0);
  for (n = 0; n < samples; n++) {
    int real;
    int imag;
    fe_next_sample(32, &real, &imag);
    if (real < -8 || real > 7 || imag < -8 || imag > 7) out_of_range++;
    if (real == 7 || real == -8) clipped++;
    mean += real;
  }
  mean /= samples;
  expect(out_of_range == 0, "4-bit range", (double)out_of_range, 0.0);
  expect(fabs(mean - 1.5) < 0.1, "DC offset reaches the samples", mean, 1.5);
  expect(clipped > 0, "the quantizer clips", (double)clipped, 1.0);
}

/*
 * FNV-1a over the 4-bit samples of a fixed scene with the stand-in codes
 * loaded, recorded from release 1.0's generator
 */
static void check_release_sequence(void) {
  const unsigned long long recorded = 0xcb1849661df838a5ULL;
  unsigned long long hash = 1469598103934665603ULL;
  int gain = 32;
  long long n;
  fe_init(77);
  fe_add_gps(105, 48.0, 300.25, -2100.0, 0.0, 0.3);
  fe_add_e1(7, 57, 2, 50.0, 1000.5, 2100.0, 0.0, 0.3);
  fe_tone_config(1, 3e6, -300.0, 0.0, 0);
  fe_pulse_config(10.0, 0.0, 30.0, 0.0, 0);
  for (n = 0; n < 300000; n++) {
    int real;
    int imag;
    fe_next_sample(gain, &real, &imag);
    hash = (hash ^ (unsigned long long)(real & 15)) * 1099511628211ULL;
    hash = (hash ^ (unsigned long long)(imag & 15)) * 1099511628211ULL;
    if (n % 5000 == 0) gain = 28 + (int)(n / 5000) % 9;
  }
  expect(hash == recorded, "no interferer gives release 1.0's samples", (double)(hash == recorded), 1.0);
}

/* tone level and frequency, and the noise left unchanged by the tone */
static void check_tone(long long seed) {
  const long long onset = 20000;
  const long long samples = 420000;
  const double sigma = 2.5;
  const double jn_db = 10.0;
  const double freq = -7.3e6;
  const double drift = 2e5;
  double tone_power = 0.0;
  double before = 0.0;
  double noise_error = 0.0;
  double phase_error = 0.0;
  double previous = 0.0;
  long long n;
  static double noise_i[420000];
  static double noise_q[420000];

  fe_init(seed);
  fe_set_front(sigma, 32, 0.5, 0.0, 0.0, 0);
  for (n = 0; n < samples; n++) fe_next_analog(32, &noise_i[n], &noise_q[n]);

  fe_init(seed);
  fe_set_front(sigma, 32, 0.5, 0.0, 0.0, 0);
  fe_tone_config(0, freq, jn_db, drift, onset);
  for (n = 0; n < samples; n++) {
    double real;
    double imag;
    double value_i;
    double value_q;
    double residual_i;
    double residual_q;
    double amplitude;
    fe_next_analog(32, &real, &imag);
    residual_i = real - noise_i[n];
    residual_q = imag - noise_q[n];
    if (!fe_tone_value(0, n, &value_i, &value_q)) {
      before += residual_i * residual_i + residual_q * residual_q;
      continue;
    }
    tone_power += residual_i * residual_i + residual_q * residual_q;
    amplitude = sqrt(residual_i * residual_i + residual_q * residual_q);
    noise_error += fabs(residual_i * value_q - residual_q * value_i) / amplitude;
    {
      double angle = atan2(value_q, value_i);
      double t = (double)(n - onset) / SAMPLE_RATE;
      double step = (freq + drift * t) / SAMPLE_RATE;
      if (n > onset) {
        double turn = (angle - previous) / TWO_PI - step;
        turn -= floor(turn + 0.5);
        if (fabs(turn) > phase_error) phase_error = fabs(turn);
      }
      previous = angle;
    }
  }
  tone_power /= (double)(samples - onset);
  expect(before == 0.0, "no tone before its onset", before, 0.0);
  expect(fabs(10.0 * log10(tone_power / (2.0 * sigma * sigma)) - jn_db) < 0.01, "tone J/N in dB",
         10.0 * log10(tone_power / (2.0 * sigma * sigma)), jn_db);
  expect(noise_error / (double)(samples - onset) < 1e-9, "tone is the configured phasor", noise_error, 0.0);
  expect(phase_error < 1e-3, "tone frequency follows the drift (cycles)", phase_error, 0.0);
}

/* pulse duty, width and level, and the noise left unchanged outside the pulses */
static void check_pulses(long long seed) {
  const long long onset = 1000;
  const long long samples = 600000;
  const double sigma = 2.5;
  const double width_us = 10.0;
  const double duty = 0.05;
  const double power_db = 30.0;
  long long active = 0;
  long long starts = 0;
  long long outside_changed = 0;
  long long longest = 0;
  long long run = 0;
  double pulse_power = 0.0;
  long long n;
  static double noise_i[600000];
  static double noise_q[600000];

  fe_init(seed);
  fe_set_front(sigma, 32, 0.5, 0.0, 0.0, 0);
  for (n = 0; n < samples; n++) fe_next_analog(32, &noise_i[n], &noise_q[n]);

  fe_init(seed);
  fe_set_front(sigma, 32, 0.5, 0.0, 0.0, 0);
  fe_pulse_config(width_us, duty, power_db, 0.5, onset);
  for (n = 0; n < samples; n++) {
    double real;
    double imag;
    double residual_i;
    double residual_q;
    fe_next_analog(32, &real, &imag);
    residual_i = real - noise_i[n];
    residual_q = imag - noise_q[n];
    if (fe_pulse_active(n)) {
      active++;
      run++;
      if (run == 1) starts++;
      if (run > longest) longest = run;
      pulse_power += residual_i * residual_i + residual_q * residual_q;
    } else {
      run = 0;
      if (residual_i != 0.0 || residual_q != 0.0) outside_changed++;
    }
  }
  expect(outside_changed == 0, "samples outside the pulses unchanged", (double)outside_changed, 0.0);
  expect(fabs((double)active / (double)(samples - onset) - duty) < 0.002, "pulse duty",
         (double)active / (double)(samples - onset), duty);
  expect(longest <= (long long)ceil(width_us * 56.25) && longest >= (long long)floor(width_us * 56.25),
         "longest pulse in samples", (double)longest, width_us * 56.25);
  expect(starts >= 50, "pulses seen", (double)starts, 53.0);
  pulse_power /= (double)(active > 0 ? active : 1);
  expect(fabs(10.0 * log10(pulse_power / (2.0 * sigma * sigma)) - power_db) < 0.01, "pulse power over the noise",
         10.0 * log10(pulse_power / (2.0 * sigma * sigma)), power_db);
}

int fe_check(long long seed) {
  failures = 0;
  check_waveform(seed);
  check_levels(seed + 1);
  check_cn0(seed + 2, 45.0, 0);
  check_cn0(seed + 3, 45.0, 1);
  check_agc(seed + 4);
  check_quantizer(seed + 5);
  check_release_sequence();
  check_tone(seed + 6);
  check_pulses(seed + 7);
  return failures;
}
