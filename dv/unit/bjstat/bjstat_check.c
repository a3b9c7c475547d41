#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bjstat_bj.h"
#include "bjstat_check.h"
#include "bjstat_signal.h"

#define ACF_TABLE "dv/tests/cases/bjstat_acf.csv"
#define ACF_TOLERANCE 1e-9
#define NOISE_DUMPS 20000
#define LEVEL_DUMPS 20000
#define NCO_DUMPS 4000
#define WIN_DUMPS 20000
#define TWO_POW_32 4294967296.0

static int errors;

static void check(int condition, const char *format, ...) {
  if (!condition) {
    va_list args;
    va_start(args, format);
    printf("error: model: ");
    vprintf(format, args);
    printf("\n");
    va_end(args);
    errors++;
  }
}

/* correlation against the numpy table */

static int check_acf(void) {
  FILE *file = fopen(ACF_TABLE, "r");
  char line[512];
  double previous[4] = {0};
  int rows = 0;
  double worst = 0.0;

  check(file != NULL, "cannot open %s", ACF_TABLE);
  if (!file) return 0;
  while (fgets(line, sizeof(line), file)) {
    double value[4];
    double c[3];
    if (line[0] == '#' || !strncmp(line, "tau", 3)) continue;
    if (sscanf(line, "%lf,%lf,%lf,%lf", &value[0], &value[1], &value[2], &value[3]) != 4) {
      check(0, "%s: cannot parse '%s'", ACF_TABLE, line);
      break;
    }
    c[0] = bjs_pilot_correlation(value[0]);
    c[1] = bjs_pilot_replica_correlation(value[0]);
    c[2] = bjs_data_correlation(value[0]);
    for (int k = 0; k < 3; k++) {
      double difference = fabs(c[k] - value[k + 1]);
      if (difference > worst) worst = difference;
      check(difference <= ACF_TOLERANCE, "correlation %d at %.6f chip: model %.12f, numpy %.12f", k, value[0], c[k],
            value[k + 1]);
    }

    /* knots lie on the grid, so the model is linear between rows */
    if (rows > 0) {
      double tau = 0.5 * (previous[0] + value[0]);
      double middle[3] = {bjs_pilot_correlation(tau), bjs_pilot_replica_correlation(tau), bjs_data_correlation(tau)};
      for (int k = 0; k < 3; k++) {
        double difference = fabs(middle[k] - 0.5 * (previous[k + 1] + value[k + 1]));
        if (difference > worst) worst = difference;
        check(difference <= ACF_TOLERANCE, "correlation %d at %.6f chip between rows: model %.12f", k, tau,
              middle[k]);
      }
    }
    memcpy(previous, value, sizeof(previous));
    rows++;
  }
  fclose(file);
  check(rows > 600, "%s: only %d rows", ACF_TABLE, rows);
  printf("model: correlation against numpy: %d rows and their midpoints, worst difference %.2e\n", rows, worst);
  return rows;
}

/* channel helpers */

static void quiet_channel(bjs_channel_t *channel, double cn0, uint64_t seed, int signal_on) {
  memset(channel, 0, sizeof(*channel));
  channel->cn0_dbhz = cn0;
  channel->noise_sigma = 6.0;
  channel->signal_on = signal_on;
  channel->early_spacing = 3277;
  channel->very_early_spacing = 0x8000;
  bjs_setup(channel, seed);
}

static void hold_truth(bjs_channel_t *channel, double code_error) {
  channel->code_error = code_error;
  channel->carr_error = 0.0;
  channel->carr_freq = (int32_t)channel->carr_rate / TWO_POW_32;
  channel->carr_freq_rate = 0.0;
}

/* tap noise */

static void check_noise(void) {
  bjs_channel_t channel;
  bjs_dump_t dump;
  static double sum[12];
  static double product[12][12];
  double worst = 0.0;
  double scale;

  quiet_channel(&channel, 40.0, 11, 0);
  bjs_start(&channel, 1000, 0, 0, 17ull << 32, 78111138u, 1234567u, &dump);
  memset(sum, 0, sizeof(sum));
  memset(product, 0, sizeof(product));
  for (int n = 0; n < NOISE_DUMPS; n++) {
    bjs_next(&channel, &dump);
    for (int i = 0; i < 12; i++) {
      sum[i] += dump.sums[i];
      for (int j = 0; j < 12; j++) product[i][j] += (double)dump.sums[i] * dump.sums[j];
    }
  }
  scale = bjs_noise_deviation(&channel, dump.length);
  scale *= scale;
  for (int i = 0; i < 12; i++)
    for (int j = 0; j < 12; j++) {
      double covariance = (product[i][j] / NOISE_DUMPS - sum[i] * sum[j] / NOISE_DUMPS / NOISE_DUMPS) / scale;
      double expected = 0.0;
      double difference;
      if (i < 10 && j < 10 && (i & 1) == (j & 1))
        expected = bjs_pilot_replica_correlation(channel.offsets[i / 2] - channel.offsets[j / 2]);
      if (i >= 10 && i == j) expected = 1.0;
      difference = fabs(covariance - expected);
      if (difference > worst) worst = difference;
      check(difference < 0.045, "noise covariance of sums %d and %d is %.4f, expected %.4f", i, j, covariance,
            expected);
    }
  printf("model: tap noise over %d dumps without signal: worst covariance difference %.4f (limit 0.045)\n",
         NOISE_DUMPS, worst);
}

/* signal level and implied c/n0 */

static void check_level(double cn0, double code_error) {
  bjs_channel_t channel;
  bjs_dump_t dump;
  double mean[5][2] = {{0}};
  double square[5][2] = {{0}};
  double data_power = 0.0;
  double snr, measured, noise, seconds = 0.0;

  quiet_channel(&channel, cn0, 23, 1);
  bjs_start(&channel, 5000, 0, 0, 100ull << 32, 78111138u, 0u, &dump);
  for (int n = 0; n < LEVEL_DUMPS; n++) {
    hold_truth(&channel, code_error);
    bjs_next(&channel, &dump);
    seconds += dump.length / BJS_FS / LEVEL_DUMPS;
    for (int k = 0; k < 5; k++)
      for (int c = 0; c < 2; c++) {
        mean[k][c] += (double)dump.sums[2 * k + c] / LEVEL_DUMPS;
        square[k][c] += (double)dump.sums[2 * k + c] * dump.sums[2 * k + c] / LEVEL_DUMPS;
      }
    data_power += ((double)dump.sums[10] * dump.sums[10] + (double)dump.sums[11] * dump.sums[11]) / LEVEL_DUMPS;
  }

  /* whole-signal c/n0 is twice the prompt snr over the dump length */
  noise = square[2][0] - mean[2][0] * mean[2][0] + square[2][1] - mean[2][1] * mean[2][1];
  snr = (mean[2][0] * mean[2][0] + mean[2][1] * mean[2][1]) / noise /
        pow(bjs_pilot_correlation(code_error), 2);
  measured = 10 * log10(2 * snr / seconds);
  check(fabs(measured - cn0) < 0.1, "C/N0 from the prompt at %.2f chip is %.2f dB-Hz, set %.2f", code_error,
        measured, cn0);

  for (int k = 0; k < 5; k++) {
    double expected = bjs_pilot_correlation(code_error - channel.offsets[k]);
    double seen = mean[k][0] / (mean[2][0] / bjs_pilot_correlation(code_error));
    double spread = sqrt(noise / 2 / LEVEL_DUMPS) / fabs(mean[2][0] / bjs_pilot_correlation(code_error));
    check(fabs(seen - expected) < 5 * spread + 1e-4, "tap %d at %.2f chip: level %.4f, expected %.4f", k, code_error,
          seen, expected);
    check(fabs(mean[k][1]) < 5 * sqrt(noise / 2 / LEVEL_DUMPS), "tap %d: Q mean %.1f with zero phase", k, mean[k][1]);
  }

  /* the data prompt sees the same power through its own replica */
  {
    double data_snr = (data_power - noise) / noise / pow(bjs_data_correlation(code_error), 2);
    double data_cn0 = 10 * log10(2 * data_snr / seconds);
    check(fabs(data_cn0 - cn0) < 0.2, "C/N0 from the data prompt %.2f dB-Hz, set %.2f", data_cn0, cn0);
    printf("model: %.0f dB-Hz at %+.2f chip: C/N0 from the pilot prompt %.3f dB-Hz, from the data prompt %.3f dB-Hz\n",
           cn0, code_error, measured, data_cn0);
  }
}

/* nco, boundaries, updates and jumps */

static unsigned __int128 total_phase(const bjs_dump_t *dump) {
  return (((unsigned __int128)(dump->second & 0xffff) * BJS_SEC_PERIOD + dump->epoch) * BJS_CODE_LENGTH +
          (dump->code_phase >> 32)) *
             4294967296ull +
         (dump->code_phase & 0xffffffffull);
}

typedef struct {
  uint64_t first_index;
  unsigned __int128 phase;
  uint32_t code_rate;
  uint32_t flags;
  uint32_t jumps;
  int moved;
} boundary_t;

static struct {
  bjs_update_t update;
  int pending;
  int jump_pending;
  int jumps[3];
  int late;
  int applied;
} nco;

static const unsigned __int128 nco_modulus = (unsigned __int128)65536 * BJS_SEC_PERIOD * BJS_CODE_LENGTH *
                                             4294967296ull;

/* the boundary at the end of a dump: a due update, then the pending jump after a full dump */
static void expect_boundary(const bjs_dump_t *dump, boundary_t *next) {
  uint64_t end = dump->first_index + dump->length;
  next->first_index = end;
  next->phase = (total_phase(dump) + (unsigned __int128)dump->length * dump->code_rate) % nco_modulus;
  next->code_rate = dump->code_rate;
  next->flags = 0;
  if (nco.pending && end >= nco.update.not_before) {
    next->code_rate = nco.update.code_rate;
    if (dump->first_index >= nco.update.not_before) {
      next->flags |= BJS_FLAG_LATE_UPDATE;
      nco.late++;
    }
    if (nco.update.jump != BJS_JUMP_NONE) nco.jump_pending = nco.update.jump;
    nco.pending = 0;
    nco.applied++;
  }
  next->moved = !(dump->flags & BJS_FLAG_PARTIAL) ? nco.jump_pending : BJS_JUMP_NONE;
  if (next->moved == BJS_JUMP_LATE) next->phase = (next->phase + (1ull << 31)) % nco_modulus;
  if (next->moved == BJS_JUMP_EARLY) next->phase = (next->phase + nco_modulus - (1ull << 31)) % nco_modulus;
  if (next->moved) {
    next->flags |= BJS_FLAG_JUMPED | BJS_FLAG_PARTIAL;
    nco.jumps[next->moved]++;
    nco.jump_pending = BJS_JUMP_NONE;
  }
  next->jumps = (dump->jumps + (next->moved ? 1 : 0)) & 0xff;
}

static void check_nco(void) {
  const uint64_t span = (uint64_t)BJS_CODE_LENGTH << 32;
  bjs_channel_t channel;
  bjs_dump_t dump, next;
  bjs_rng_t rng;
  boundary_t expected;

  memset(&nco, 0, sizeof(nco));
  bjs_rng_seed(&rng, 99);
  quiet_channel(&channel, 45.0, 31, 1);
  bjs_start(&channel, 1ull << 40, 24, 0xffff, ((uint64_t)4090 << 32) | 0x12345678u,
            78111138u + (uint32_t)(bjs_rng_next(&rng) % 20000) - 10000, 0u, &dump);
  check(dump.flags == (BJS_FLAG_START | BJS_FLAG_PARTIAL), "start dump flags %02x", dump.flags);
  check(dump.epoch == 24 && dump.second == 0xffff && dump.jumps == 0, "start dump counts");
  expect_boundary(&dump, &expected);

  for (int n = 0; n < NCO_DUMPS; n++) {
    bjs_next(&channel, &next);
    check(next.first_index == expected.first_index, "dump %d: first index %llu, expected %llu", n,
          (unsigned long long)next.first_index, (unsigned long long)expected.first_index);
    check(total_phase(&next) == expected.phase, "dump %d: phase is not the previous phase plus rate and moves", n);
    check(next.code_rate == expected.code_rate, "dump %d: code rate %u, expected %u", n, next.code_rate,
          expected.code_rate);
    check(next.flags == expected.flags, "dump %d: flags %02x, expected %02x", n, next.flags, expected.flags);
    check(next.jumps == expected.jumps, "dump %d: jump count %u, expected %u", n, next.jumps, expected.jumps);

    /* every integration ends at the first code-epoch crossing */
    check((uint64_t)(next.length - 1) * next.code_rate < span - next.code_phase &&
              (uint64_t)next.length * next.code_rate >= span - next.code_phase,
          "dump %d: length %u does not end at the code epoch", n, next.length);
    if (expected.moved == BJS_JUMP_LATE)
      check(fabs(next.length * (next.code_rate / TWO_POW_32) - (BJS_CODE_LENGTH - 0.5)) < 0.02,
            "+0.5 chip jump: partial dump of %u samples", next.length);
    if (expected.moved == BJS_JUMP_EARLY)
      check(fabs(next.length * (next.code_rate / TWO_POW_32) - 0.5) < 0.02 && next.epoch == dump.epoch,
            "-0.5 chip jump: partial dump of %u samples at code count %u after %u", next.length, next.epoch,
            dump.epoch);
    expect_boundary(&next, &expected);

    /* an update after some full dumps, a few of them already late */
    if (!(next.flags & BJS_FLAG_PARTIAL) && bjs_rng_next(&rng) % 3 == 0) {
      nco.update.code_rate = 78111138u + (uint32_t)(bjs_rng_next(&rng) % 40000) - 20000;
      nco.update.carr_rate = (uint32_t)(bjs_rng_next(&rng) % 100000);
      nco.update.jump = (int)(bjs_rng_next(&rng) % 3);
      nco.update.not_before = next.first_index + next.length + BJS_UPDATE_LEAD;
      if (bjs_rng_next(&rng) % 8 == 0) nco.update.not_before = next.first_index + next.length - 1000;
      bjs_update(&channel, &nco.update);
      nco.pending = 1;
    }
    dump = next;
  }
  check(nco.jumps[1] > 20 && nco.jumps[2] > 20 && nco.late > 5 && nco.applied > 200,
        "open loop: too few cases (%d %d %d %d)", nco.jumps[1], nco.jumps[2], nco.late, nco.applied);
  printf("model: open-loop NCO over %d dumps: %d updates (%d late), %d jumps of +0.5 and %d of -0.5 chip\n",
         NCO_DUMPS, nco.applied, nco.late, nco.jumps[1], nco.jumps[2]);
}

/* side wins as dm_bj counts them, with the false-jump chance of a threshold */

static double side_wins(double cn0, double code_error, int side) {
  bjs_channel_t channel;
  bjs_dump_t dump;
  int wins = 0;
  quiet_channel(&channel, cn0, 41 + (uint64_t)side, 1);
  bjs_start(&channel, 5000, 0, 0, 100ull << 32, 78111138u, 0u, &dump);
  for (int n = 0; n < WIN_DUMPS; n++) {
    bj_powers_t p;
    hold_truth(&channel, code_error);
    channel.carr_error = bjs_rng_uniform(&channel.rng);
    bjs_next(&channel, &dump);
    bj_powers(dump.sums, &p);
    if (side > 0 ? (p.ve2 > p.p2 && p.ve2 > p.vl2) : (p.vl2 > p.p2 && p.vl2 > p.ve2)) wins++;
  }
  return (double)wins / WIN_DUMPS;
}

/* chance that the up/down counter of one side reaches the threshold in a given number of dumps */
double bjs_reach_chance(double win, int threshold, int dumps) {
  double state[64] = {0};
  double reached = 0.0;
  state[0] = 1.0;
  for (int n = 0; n < dumps; n++) {
    double next[64] = {0};
    for (int k = 0; k < threshold; k++) {
      if (k + 1 >= threshold)
        reached += state[k] * win;
      else
        next[k + 1] += state[k] * win;
      next[k > 0 ? k - 1 : 0] += state[k] * (1 - win);
    }
    memcpy(state, next, sizeof(state));
  }
  return reached;
}

static void check_wins(void) {
  double side = side_wins(40.0, 0.5, 1);
  double side_late = side_wins(40.0, -0.5, -1);
  double main_early = side_wins(35.0, 0.0, 1);
  double main_late = side_wins(35.0, 0.0, -1);
  printf("model: side-tap wins at 40 dB-Hz from the side peak: %.4f at +0.5 chip (VE), %.4f at -0.5 chip (VL)\n", side,
         side_late);
  printf("model: side-tap wins at 35 dB-Hz on the main peak: %.5f VE, %.5f VL\n", main_early, main_late);
  for (int threshold = 4; threshold <= 16; threshold += 2)
    printf("model: threshold %d: chance of a false request in 200 dumps at 35 dB-Hz %.3g, of a request within 200 "
           "dumps from the side peak %.6f\n",
           threshold, 2 * bjs_reach_chance(0.5 * (main_early + main_late), threshold, 200),
           bjs_reach_chance(fmin(side, side_late), threshold, 200));
  check(side > 0.95 && side_late > 0.95, "the side tap does not win on the side peak");
  check(main_early < 0.1 && main_late < 0.1, "a side tap wins too often on the main peak");
}

int bjs_model_check(void) {
  errors = 0;
  check_acf();
  check_noise();
  check_level(40.0, 0.0);
  check_level(40.0, 0.3);
  check_level(35.0, -0.5);
  check_nco();
  check_wins();
  printf("model: %d errors\n", errors);
  return errors;
}
