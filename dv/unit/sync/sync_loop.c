#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "sync_model.h"

#define CHANNELS 8
#define DUMP_GAP 400
#define START_LENGTH 100000
#define DUMP_LENGTH 225000
#define SAMPLE_RATE 56.25e6
#define NOISE_SIGMA 200000.0
#define CN0_DBHZ 45.0
#define HANDOFF_HZ 70.0
#define MAX_DUMPS 1500
#define SETTLED_HZ 10.0
#define PILOT_CONVENTION 1
#define NOMINAL_CODE_RATE 78110892u
#define TWO_PI 6.283185307179586
#define TWO_POW_32 4294967296.0

typedef struct {
  uint64_t state;
  int spare_valid;
  double spare;
} rng_t;

typedef struct {
  double signal_hz;
  uint32_t carr_rate;
  uint32_t code_rate;
  double phase;
  int offset;
  int started;
  uint32_t epoch;
  uint32_t second;
  uint32_t slews;
  uint64_t index;
  int update_pending;
  uint32_t update_code;
  uint32_t update_carr;
  uint64_t not_before;
  int slew_pending;
  int slew_periods;
  long dumps;
  long sync_at;
  long half_at;
  int steps;
  int step_dirs[8];
  double residual_hz;
} loop_channel_t;

static struct {
  rng_t rng;
  double handoff;
  sync_model_t model;
  sync_inputs_t inputs;
  uint32_t loop_cfg[32][10];
  loop_channel_t channels[CHANNELS];
  uint64_t cycle;
  uint64_t next_dump;
  int next_channel;
  int reset_hold;
  int finishing;
  uint64_t finish_at;
  int failed;
  char reason[512];
  int dump_valid;
  int dump_channel;
  int32_t dump_sums[12];
  uint64_t dump_index;
  uint32_t dump_length;
  uint32_t dump_epoch;
  uint32_t dump_second;
  uint32_t dump_slews;
  uint32_t dump_code_rate;
  uint32_t dump_carr_rate;
  uint32_t dump_flags;
  int rec_ready;
  int slew_ready;
  int slew_compared;
  uint64_t record[8];
  int record_beats;
  long records;
  long irq_seen;
  uint32_t done_seen;
  uint32_t polarity_seen;
  uint16_t status_seen[32];
  uint16_t trk_seen[32];
  int trace;
} bench;

static uint64_t rng_next(rng_t *rng) {
  uint64_t z = (rng->state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

static double rng_uniform(rng_t *rng) { return ((rng_next(rng) >> 11) + 0.5) / 9007199254740992.0; }

static double rng_gauss(rng_t *rng) {
  double radius, angle;
  if (rng->spare_valid) {
    rng->spare_valid = 0;
    return rng->spare;
  }
  radius = sqrt(-2.0 * log(rng_uniform(rng)));
  angle = TWO_PI * rng_uniform(rng);
  rng->spare = radius * sin(angle);
  rng->spare_valid = 1;
  return radius * cos(angle);
}

static uint32_t random32(void) { return (uint32_t)rng_next(&bench.rng); }
static int below(int limit) { return (int)(random32() % (uint32_t)limit); }

static void fail(const char *format, ...) {
  va_list args;
  if (bench.failed) return;
  bench.failed = 1;
  va_start(args, format);
  vsnprintf(bench.reason, sizeof(bench.reason), format, args);
  va_end(args);
  printf("ERROR: cycle %llu: %s\n", (unsigned long long)bench.cycle, bench.reason);
}

/* loop coefficients */

static uint32_t coefficient(double value) {
  for (int exponent = 0; exponent < 32; exponent++) {
    double mantissa = floor(value * pow(2.0, 16 - exponent) + 0.5);
    if (mantissa < 65536.0) return (uint32_t)mantissa | (uint32_t)exponent << 16;
  }
  return 0xffffu | 31u << 16;
}

static void loop_config(uint32_t *cfg) {
  double c = TWO_POW_32 / SAMPLE_RATE;
  double tu = 0.004;
  double gain = 6.0 / (1.0 - 1.5 * 0.2);
  double scale = 8589934592.0 / (gain * SAMPLE_RATE);
  double w0 = 10.0 / 0.7845;
  memset(cfg, 0, 10 * sizeof(uint32_t));
  cfg[1] = coefficient(4 * 2.0 * scale);
  cfg[3] = coefficient(2.4 * w0 * c);
  cfg[4] = coefficient(1.1 * w0 * w0 * tu * c);
  cfg[5] = coefficient(w0 * w0 * w0 * tu * tu * c);
  cfg[6] = coefficient(4 * 5.0 * c);
  /* third-order PLL, PLL_ONLY, AVG 4, handover below 10 Hz for 8 runs */
  cfg[0] = 1u << 1 | 1u << 6 | 4u << 8 | 160u << 16 | 8u << 24;
  /* code lock above 33 dB-Hz, phase lock above LM 0.7, 8 runs each */
  cfg[7] = 132u | 8u << 8 | 8u << 12 | 179u << 16 | 8u << 24 | 8u << 28;
}

/* dumps */

static int32_t to_sum(double value) {
  double rounded = floor(value + 0.5);
  if (rounded > 2147483647.0) return 2147483647;
  if (rounded < -2147483648.0) return (int32_t)0x80000000u;
  return (int32_t)rounded;
}

static double sinc(double x) { return fabs(x) < 1e-12 ? 1.0 : sin(M_PI * x) / (M_PI * x); }

static double rate_hz(uint32_t rate) { return (int32_t)rate * SAMPLE_RATE / TWO_POW_32; }

static void make_dump(int c) {
  loop_channel_t *ch = &bench.channels[c];
  uint32_t length = DUMP_LENGTH;
  double seconds, residual, middle, loss, amplitude, cosine, sine;
  int chip, pilot, data;
  uint32_t code = bench.inputs.sec_code[(bench.inputs.sec_sel >> (2 * c)) & 3];
  double taps[5] = {0.4, 0.8, 1.0, 0.8, 0.4};

  bench.dump_flags = 0;
  if (!ch->started) {
    ch->started = 1;
    ch->index = rng_next(&bench.rng) >> 24;
    ch->epoch = (uint32_t)below(25);
    length = START_LENGTH;
    bench.dump_flags = 3;
  } else {
    if (ch->slew_pending) {
      ch->slew_pending = 0;
      ch->epoch = (uint32_t)(((int)ch->epoch + ch->slew_periods % 25 + 25) % 25);
      ch->offset = ((ch->offset - ch->slew_periods) % 25 + 25) % 25;
      ch->slews = (ch->slews + 1) & 0xff;
      bench.dump_flags = 1u << 5;
    }
  }

  seconds = length / SAMPLE_RATE;
  residual = ch->signal_hz - rate_hz(ch->carr_rate);
  middle = ch->phase + residual * seconds / 2;
  loss = sinc(residual * seconds);
  ch->phase += residual * seconds;
  ch->phase -= floor(ch->phase);
  amplitude = NOISE_SIGMA * sqrt(2.0 * pow(10.0, (CN0_DBHZ - 3.0) / 10.0) * seconds) * loss;
  cosine = amplitude * cos(TWO_PI * middle);
  sine = amplitude * sin(TWO_PI * middle);
  chip = (int)((ch->epoch + (uint32_t)ch->offset) % 25);
  pilot = (((code >> chip) & 1) ^ PILOT_CONVENTION) ? -1 : 1;
  data = (random32() & 1) ? -1 : 1;
  for (int k = 0; k < 5; k++) {
    bench.dump_sums[2 * k] = to_sum(taps[k] * pilot * cosine + NOISE_SIGMA * rng_gauss(&bench.rng));
    bench.dump_sums[2 * k + 1] = to_sum(taps[k] * pilot * sine + NOISE_SIGMA * rng_gauss(&bench.rng));
  }
  bench.dump_sums[10] = to_sum(data * cosine + NOISE_SIGMA * rng_gauss(&bench.rng));
  bench.dump_sums[11] = to_sum(data * sine + NOISE_SIGMA * rng_gauss(&bench.rng));

  bench.dump_channel = c;
  bench.dump_index = ch->index;
  bench.dump_length = length;
  bench.dump_epoch = ch->epoch;
  bench.dump_second = ch->second;
  bench.dump_slews = ch->slews;
  bench.dump_code_rate = ch->code_rate;
  bench.dump_carr_rate = ch->carr_rate;
  bench.dump_valid = 1;

  ch->residual_hz = residual;
  ch->index += length;

  /* an update computed from an earlier dump applies at the boundary that ends this one */
  if (ch->update_pending && ch->index >= ch->not_before) {
    ch->update_pending = 0;
    ch->code_rate = ch->update_code;
    ch->carr_rate = ch->update_carr;
  }
  ch->epoch = (ch->epoch + 1) % 25;
  if (ch->epoch == 0) ch->second = (ch->second + 1) & 0xffff;
  if (bench.dump_flags != 3) ch->dumps++;
  if (bench.trace == c + 1 && ch->dumps % 25 == 0)
    printf("trace: channel %d dump %ld residual %.1f Hz trk %04x sync %04x\n", c, ch->dumps, residual,
           bench.trk_seen[c], bench.status_seen[c]);
}

/* scoreboard */

static void check_record(void) {
  const uint64_t *expected;
  int code = (int)((bench.record[0] >> 16) & 0xff);
  int c = (int)((bench.record[0] >> 24) & 0xff);
  bench.records++;
  if (bench.model.record_count == 0) {
    fail("record %016llx not expected by the model", (unsigned long long)bench.record[0]);
    return;
  }
  expected = bench.model.records[bench.model.record_head].words;
  for (int w = 0; w < 8; w++)
    if (expected[w] != bench.record[w])
      fail("record word %d: %016llx, model %016llx", w, (unsigned long long)bench.record[w],
           (unsigned long long)expected[w]);
  bench.model.record_head = (bench.model.record_head + 1) % SYNC_QUEUE_LIMIT;
  bench.model.record_count--;
  if ((bench.record[0] & 15) == 4 && code == 0x40 && c < CHANNELS && bench.channels[c].sync_at < 0)
    bench.channels[c].sync_at = bench.channels[c].dumps;
}

static void compare_outputs(void) {
  for (int c = 0; c < CHANNELS; c++) {
    const sync_channel_model_t *ch = &bench.model.channels[c];
    if (((bench.done_seen >> c) & 1) != (uint32_t)ch->done)
      fail("channel %d: sync_done %u, model %d", c, (bench.done_seen >> c) & 1, ch->done);
    if (((bench.polarity_seen >> c) & 1) != (uint32_t)ch->polarity)
      fail("channel %d: sync_polarity %u, model %d", c, (bench.polarity_seen >> c) & 1, ch->polarity);
    if (bench.status_seen[c] != sync_model_status(&bench.model, c))
      fail("channel %d: sync_status %04x, model %04x", c, bench.status_seen[c], sync_model_status(&bench.model, c));
  }
  if (bench.irq_seen != bench.model.irq_count) fail("sync_irq pulses %ld, model %ld", bench.irq_seen,
                                                    bench.model.irq_count);
}

static void summary(void) {
  long worst = -1;
  long half_first = -1, half_last = -1;
  for (int c = 0; c < CHANNELS; c++) {
    long at = bench.channels[c].half_at;
    if (at >= 0 && (half_first < 0 || at < half_first)) half_first = at;
    if (at > half_last) half_last = at;
  }
  for (int c = 0; c < CHANNELS; c++) {
    loop_channel_t *ch = &bench.channels[c];
    int want = bench.handoff > 0 ? 1 : 3;
    if (!((bench.done_seen >> c) & 1)) fail("channel %d not synced after %ld dumps", c, ch->dumps);
    if (ch->steps != want) fail("channel %d: %d carrier steps, expected %d", c, ch->steps, want);
    for (int k = 0; k < ch->steps && k < 8; k++)
      if (ch->step_dirs[k] != (k == 0 ? 0 : 1)) fail("channel %d: step %d direction %d", c, k, ch->step_dirs[k]);
    if (fabs(ch->residual_hz) > SETTLED_HZ) fail("channel %d: %.1f Hz off at the end", c, ch->residual_hz);
    if (ch->offset != 0) fail("channel %d: code count off by %d after sync", c, ch->offset);
    if (ch->sync_at > worst) worst = ch->sync_at;
  }
  printf("sync_loop: handoff %+.0f Hz, %d channels at %.0f dB-Hz: half-rate found at dump %ld to %ld, synced by "
         "dump %ld, %ld records\n",
         bench.handoff, CHANNELS, CN0_DBHZ, half_first, half_last, worst,
         bench.records);
  for (int c = 0; c < CHANNELS; c++)
    printf("sync_loop: channel %d steps %d, synced at dump %ld, residual %.2f Hz\n", c, bench.channels[c].steps,
           bench.channels[c].sync_at, bench.channels[c].residual_hz);
}

/* DPI */

#ifdef __cplusplus
extern "C" {
#endif

int tb_init(const char *test, int seed) {
  memset(&bench, 0, sizeof(bench));
  if (!strcmp(test, "sync_loop_plus")) bench.handoff = HANDOFF_HZ;
  else if (!strcmp(test, "sync_loop_minus")) bench.handoff = -HANDOFF_HZ;
  else return 1;
  bench.trace = getenv("SYNC_TRACE") ? atoi(getenv("SYNC_TRACE")) + 1 : 0;
  bench.rng.state = (uint64_t)seed * 0x9e3779b97f4a7c15ull + 0x632be59bd9b4e019ull;
  sync_model_reset(&bench.model);
  for (int k = 0; k < 4; k++) bench.inputs.sec_code[k] = random32() & 0x1ffffff;
  bench.inputs.cfg = 12u << 16 | 1u << 8;
  for (int c = 0; c < CHANNELS; c++) {
    loop_channel_t *ch = &bench.channels[c];
    double replica;
    bench.inputs.sec_sel |= (uint64_t)below(4) << (2 * c);
    loop_config(bench.loop_cfg[c]);
    ch->signal_hz = (rng_uniform(&bench.rng) - 0.5) * 8000.0;
    replica = ch->signal_hz - bench.handoff;
    ch->carr_rate = (uint32_t)(int32_t)floor(replica / SAMPLE_RATE * TWO_POW_32 + 0.5);
    ch->code_rate = NOMINAL_CODE_RATE;
    ch->phase = rng_uniform(&bench.rng);
    ch->offset = below(25);
    ch->sync_at = -1;
    ch->half_at = -1;
  }
  bench.reset_hold = 4;
  bench.next_dump = 20;
  return 0;
}

void tb_config(svBitVecVal *loop_cfg, svBitVecVal *sec_code, svBitVecVal *sec_sel, int *cfg) {
  for (int w = 0; w < 320; w++) loop_cfg[w] = 0;
  for (int c = 0; c < 32; c++)
    for (int w = 0; w < 10; w++) loop_cfg[10 * c + w] = bench.loop_cfg[c][w];
  for (int w = 0; w < 4; w++) sec_code[w] = 0;
  for (int k = 0; k < 4; k++)
    for (int b = 0; b < 25; b++)
      if ((bench.inputs.sec_code[k] >> b) & 1) sec_code[(25 * k + b) / 32] |= 1u << ((25 * k + b) % 32);
  sec_sel[0] = (svBitVecVal)bench.inputs.sec_sel;
  sec_sel[1] = (svBitVecVal)(bench.inputs.sec_sel >> 32);
  *cfg = (int)bench.inputs.cfg;
}

void tb_observe(int rst_n, int feed_valid, int feed_channel, int feed_flags, const svBitVecVal *feed_sums,
                long long feed_first_index, int feed_epoch, int feed_slews, const svBitVecVal *trk_status,
                const svBitVecVal *done, const svBitVecVal *polarity, int step_valid, int step_channel,
                int step_dir, int slew_valid, int slew_channel, int slew_chips, const svBitVecVal *status, int irq,
                int upd_valid, int upd_channel, int upd_code_rate, int upd_carr_rate, long long upd_not_before,
                int rec_valid, long long rec_data, int rec_last, int evt_valid, long long evt_data,
                int evt_last, int trk_valid, long long trk_data) {
  static uint64_t trk_words[16];
  static int trk_beat;
  (void)evt_valid;
  (void)evt_data;
  (void)evt_last;
  if (trk_valid & 1) {
    if (trk_beat < 16) trk_words[trk_beat] = (uint64_t)trk_data;
    trk_beat++;
    if (trk_valid & 2) {
      int c = (int)((trk_words[0] >> 16) & 0xff);
      trk_beat = 0;
      if (bench.trace == c + 1 && !(trk_words[0] & 0x200) && bench.channels[c].dumps % 5 == 0)
        printf("trace: trk channel %d dump %ld phi %d f %d m %d LM %d status %04x fll %d coh %d wiped %d complete %d\n",
               c, bench.channels[c].dumps, (int16_t)(trk_words[11] >> 16), (int16_t)(trk_words[11] >> 32), (int16_t)(trk_words[11] >> 48),
               (int)((trk_words[13] >> 32) & 0x1ffffff), (int)(trk_words[14] & 0xffff),
               (int)((trk_words[14] >> 32) & 0xff), (int)((trk_words[14] >> 40) & 31),
               (int)((trk_words[14] >> 47) & 1), (int)((trk_words[14] >> 45) & 1));
    }
  }
  if (!rst_n) return;

  /* the beat is taken with the inputs of its own cycle, before a handshake in that cycle */
  if (feed_valid) {
    sync_beat_t beat;
    compare_outputs();
    memset(&beat, 0, sizeof(beat));
    beat.channel = feed_channel;
    beat.flags = (uint32_t)feed_flags;
    beat.pilot_i = (int32_t)feed_sums[4];
    beat.pilot_q = (int32_t)feed_sums[5];
    beat.data_i = (int32_t)feed_sums[10];
    beat.first_index = (uint64_t)feed_first_index;
    beat.epoch = (uint32_t)feed_epoch;
    beat.slews = (uint32_t)feed_slews;
    bench.inputs.phase_lock = 0;
    for (int c = 0; c < 32; c++)
      if ((trk_status[c / 2] >> (16 * (c % 2) + 11)) & 1) bench.inputs.phase_lock |= 1u << c;
    sync_model_beat(&bench.model, &beat, &bench.inputs);
    if (bench.trace == feed_channel + 1 && bench.channels[feed_channel].dumps % 5 == 0)
      printf("trace: channel %d beat flags %02x angle %.3f cycle sync %04x\n", feed_channel, feed_flags,
             atan2((double)beat.pilot_q, (double)beat.pilot_i) / TWO_PI, sync_model_status(&bench.model, feed_channel));
    if (feed_channel < CHANNELS && bench.model.channels[feed_channel].state == SYNC_STEP_MEASURE &&
        bench.channels[feed_channel].half_at < 0)
      bench.channels[feed_channel].half_at = bench.channels[feed_channel].dumps;
  }

  bench.done_seen = done[0];
  bench.polarity_seen = polarity[0];
  for (int c = 0; c < 32; c++) bench.status_seen[c] = (uint16_t)(status[c / 2] >> (16 * (c % 2)));
  for (int c = 0; c < 32; c++) bench.trk_seen[c] = (uint16_t)(trk_status[c / 2] >> (16 * (c % 2)));
  if (irq) bench.irq_seen++;

  if (upd_valid && upd_channel < CHANNELS) {
    loop_channel_t *ch = &bench.channels[upd_channel];
    ch->update_pending = 1;
    ch->update_code = (uint32_t)upd_code_rate;
    ch->update_carr = (uint32_t)upd_carr_rate;
    ch->not_before = (uint64_t)upd_not_before;
  }

  if (step_valid) {
    loop_channel_t *ch = &bench.channels[step_channel % CHANNELS];
    if (ch->steps < 8) ch->step_dirs[ch->steps] = step_dir;
    ch->steps++;
    if (bench.model.step_count == 0) {
      fail("carrier step on channel %d not expected by the model", step_channel);
    } else {
      sync_step_t *expected = &bench.model.steps[bench.model.step_head];
      if (expected->channel != step_channel || expected->dir != step_dir)
        fail("carrier step channel %d dir %d, model channel %d dir %d", step_channel, step_dir, expected->channel,
             expected->dir);
      bench.model.step_head = (bench.model.step_head + 1) % 64;
      bench.model.step_count--;
    }
  }

  if (slew_valid && !bench.slew_compared) {
    bench.slew_compared = 1;
    if (bench.model.slew_count == 0) {
      fail("slew on channel %d not expected by the model", slew_channel);
    } else {
      sync_slew_t *expected = &bench.model.slews[bench.model.slew_head];
      if (expected->channel != slew_channel || expected->chips != slew_chips)
        fail("slew channel %d chips %d, model %d %d", slew_channel, slew_chips, expected->channel, expected->chips);
      bench.model.slew_head = (bench.model.slew_head + 1) % 64;
      bench.model.slew_count--;
    }
  }
  if (slew_valid && bench.slew_ready) {
    loop_channel_t *ch = &bench.channels[slew_channel % CHANNELS];
    bench.slew_compared = 0;
    sync_model_slew_fire(&bench.model);
    ch->slew_pending = 1;
    ch->slew_periods = slew_chips / 4092;
  }

  if (rec_valid && bench.rec_ready) {
    bench.record[bench.record_beats++] = (uint64_t)rec_data;
    if (rec_last != (bench.record_beats == 8)) fail("m_rec_last %d on beat %d", rec_last, bench.record_beats);
    if (bench.record_beats == 8) {
      check_record();
      bench.record_beats = 0;
    }
  }

}

int tb_cycle(long long cycle) {
  int all = 1;
  bench.cycle = (uint64_t)cycle;
  bench.dump_valid = 0;
  if (bench.reset_hold > 0) {
    bench.reset_hold--;
    return 0;
  }
  if (bench.failed) return 1;

  for (int c = 0; c < CHANNELS; c++)
    if (!((bench.done_seen >> c) & 1) && bench.channels[c].dumps < MAX_DUMPS) all = 0;
  if (all && !bench.finishing) {
    bench.finishing = 1;
    bench.finish_at = bench.cycle + 40 * DUMP_GAP * CHANNELS;
  }
  if (bench.finishing && bench.cycle >= bench.finish_at) {
    summary();
    return 1;
  }

  if (bench.cycle >= bench.next_dump) {
    make_dump(bench.next_channel);
    bench.next_channel = (bench.next_channel + 1) % CHANNELS;
    bench.next_dump = bench.cycle + DUMP_GAP;
  }
  bench.rec_ready = below(100) < 70;
  bench.slew_ready = below(100) < 50;
  return 0;
}

int tb_reset_request(void) { return bench.reset_hold > 0; }

int tb_dump(int *channel, svBitVecVal *sums, long long *first_index, int *length, int *epoch, int *second, int *slews,
            int *code_rate, int *carr_rate, int *flags) {
  if (!bench.dump_valid) return 0;
  *channel = bench.dump_channel;
  for (int i = 0; i < 12; i++) sums[i] = (svBitVecVal)bench.dump_sums[i];
  *first_index = (long long)bench.dump_index;
  *length = (int)bench.dump_length;
  *epoch = (int)bench.dump_epoch;
  *second = (int)bench.dump_second;
  *slews = (int)bench.dump_slews;
  *code_rate = (int)bench.dump_code_rate;
  *carr_rate = (int)bench.dump_carr_rate;
  *flags = (int)bench.dump_flags;
  return 1;
}

void tb_ready(int *rec_ready, int *slew_ready) {
  *rec_ready = bench.rec_ready;
  *slew_ready = bench.slew_ready;
}

int tb_finish(void) { return !bench.failed; }

const char *tb_reason(void) { return bench.reason; }

#ifdef __cplusplus
}
#endif
