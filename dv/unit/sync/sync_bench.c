#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "sync_model.h"

#define CHANNELS 32
#define BEAT_GAP 18
#define DUMP_LENGTH 225000
#define DUMP_SECONDS 0.004
#define NOISE_SIGMA 20000.0
#define BIT_HISTORY 8192
#define DRAIN_CYCLES 3000
#define PILOT_CONVENTION 1
#define STEP_DELAY_DUMPS 2
#define TWO_PI 6.283185307179586
#define CN0_TRIALS 10
#define CN0_LIMIT 60
#define HALF_CHIP_SAMPLES 27
#define CLOSE_LEAD 64
#define RECORD_PATH 16
#define STOP_MIN_DUMPS 80
#define STOP_DELAY_MAX 13
#define RESUME_MIN_CYCLES 2000
#define BURST_CHANNELS 16
#define BURST_DUMPS 120

enum { TEST_PHASES = 1, TEST_CN0, TEST_NOISE, TEST_SYMBOLS, TEST_HALF, TEST_RESET, TEST_STALL, TEST_JUMP_SLEW,
       TEST_RESTART_LOSS, TEST_STOP, TEST_STOP_FULL, TEST_STOP_RESET, TEST_STOP_BURST };

typedef struct {
  uint64_t state;
  int spare_valid;
  double spare;
} rng_t;

typedef struct {
  int active;
  int gps;
  int signal_on;
  double cn0;
  int offset;
  int ambiguity;
  double freq;
  double phase;
  int sel;
  int lock_delay;
  int lock_off_from;
  int lock_off_to;
  int slip_at;
  int jump_at;
  int jump_with_slew;
  int restart_at;
  int restarts;
  long sync_events;
  int32_t sync_chips;
  long ignore_from;
  long ignore_to;

  int started;
  uint32_t epoch;
  uint32_t second;
  uint32_t slews;
  uint64_t index;
  int slew_pending;
  int slew_periods;
  int slew_delay;
  int step_count;
  int step_at[8];
  double step_delta[8];
  int next_flags;

  long dumps;
  long sync_at;
  long steps_seen;
  uint64_t base_index;
  int bits[BIT_HISTORY];
  int have_number;
  uint32_t next_number;
  long symbols;
  long symbol_errors;
  int trials;
  int worst_trial;
  long skipped;
  int loss_expected;
  int skipped_starts;
  long loss_across_restart;

  int stop_count;
  int stop_again;
  int start_then_stop;
  int stops;
  uint64_t resume_at;
  uint64_t pulse_cycle;
  int close_ahead;
} channel_t;

static struct {
  int test;
  rng_t rng;
  sync_model_t model;
  sync_inputs_t inputs;
  channel_t channels[CHANNELS];
  uint64_t cycle;
  uint64_t next_beat;
  int next_channel;
  int dumps_per_channel;
  int rec_ready_percent;
  int slew_ready_percent;
  int reset_cycles;
  uint64_t reset_at[4];
  int resets;
  int reset_hold;
  int beat_after_reset;
  int draining;
  uint64_t drain_until;
  int failed;
  char reason[512];

  uint64_t record[8];
  int record_beats;
  long records;
  long symbol_records;
  int prev_slew_valid;
  int slew_compared;
  long irq_seen;
  long slews_seen;
  int rec_ready;
  int slew_ready;

  uint32_t done_seen;
  uint32_t polarity_seen;
  uint16_t status_seen[CHANNELS];

  int stall;
  uint64_t stall_from;
  uint64_t stall_to;
  long skipped;
  int beat_valid;
  sync_beat_t beat;
  int32_t beat_sums[12];

  int stops;
  unsigned hold_seen;
  int pulse_pending;
  int pulse_channel;
  uint64_t pulse_at;
  uint64_t pulse_beat;
  uint64_t last_pulse;
  int run_valid;
  int run_channel;
  uint64_t record_first_cycle;
  long closes_seen;
  long closes_dropped;
  long close_counts[SYNC_SYMBOLS + 1];
  long stops_empty;
  long stops_in_flight;
  long stops_after_start;
  int burst_active;
  int burst_channel;
  int burst_done;
  long close_latency_max;
} bench;

/* random numbers */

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
static int chance(int percent) { return below(100) < percent; }

static void fail(const char *format, ...) {
  va_list args;
  if (bench.failed) return;
  bench.failed = 1;
  va_start(args, format);
  vsnprintf(bench.reason, sizeof(bench.reason), format, args);
  va_end(args);
  printf("ERROR: cycle %llu: %s\n", (unsigned long long)bench.cycle, bench.reason);
}

/* dump model */

static int32_t to_sum(double value) {
  double rounded = floor(value + 0.5);
  if (rounded > 2147483647.0) return 2147483647;
  if (rounded < -2147483648.0) return (int32_t)0x80000000u;
  return (int32_t)rounded;
}

static double sinc(double x) { return fabs(x) < 1e-12 ? 1.0 : sin(M_PI * x) / (M_PI * x); }

static void make_dump(int c) {
  channel_t *ch = &bench.channels[c];
  sync_beat_t *beat = &bench.beat;
  double amplitude = 0.0;
  double loss, middle, cosine, sine;
  int chip, pilot_sign, data_bit;
  uint32_t code = bench.inputs.sec_code[ch->sel];

  memset(beat, 0, sizeof(*beat));
  beat->channel = c;

  if (!ch->started) {
    /* first dump of a run: partial, flagged START */
    ch->started = 1;
    ch->epoch = (uint32_t)below(25);
    ch->second = (uint32_t)below(65536);
    ch->slews = 0;
    ch->index = rng_next(&bench.rng) >> 20;
    beat->flags = SYNC_FLAG_START | SYNC_FLAG_PARTIAL | (ch->gps ? SYNC_FLAG_GPS : 0);
    beat->length = 1000 + (uint32_t)below(200000);
    beat->first_index = ch->index;
    beat->epoch = ch->epoch;
    beat->slews = ch->slews;
    for (int i = 0; i < 12; i++) bench.beat_sums[i] = to_sum(NOISE_SIGMA * rng_gauss(&bench.rng));
    ch->index += beat->length;
    ch->epoch = (ch->epoch + 1) % 25;
    ch->base_index = ch->index;
    return;
  }

  /* a jump at the boundary where the slew applies: the dump that shows the
     slew is partial, half a chip short after +0.5 chip, and half a chip long
     in the code period before after -0.5 chip */
  if (ch->slew_pending && ch->slew_delay == 0 && ch->jump_with_slew) {
    int periods = ch->slew_periods;
    int late = ch->jump_with_slew == 1;
    ch->slew_pending = 0;
    ch->epoch = (uint32_t)(((int)ch->epoch + periods % 25 + 25) % 25);
    ch->offset = ((ch->offset - periods) % 25 + 25) % 25;
    ch->slews = (ch->slews + 1) & 0xff;
    beat->flags = SYNC_FLAG_PARTIAL | SYNC_FLAG_JUMPED | SYNC_FLAG_SLEWED;
    beat->first_index = ch->index;
    beat->slews = ch->slews;
    beat->length = late ? DUMP_LENGTH - HALF_CHIP_SAMPLES : HALF_CHIP_SAMPLES;
    beat->epoch = late ? ch->epoch : (ch->epoch + 24) % 25;
    for (int i = 0; i < 12; i++) bench.beat_sums[i] = to_sum(NOISE_SIGMA * rng_gauss(&bench.rng));
    ch->index += beat->length;
    if (late) {
      ch->epoch = (ch->epoch + 1) % 25;
      if (ch->epoch == 0) ch->second = (ch->second + 1) & 0xffff;
      ch->dumps++;
    }
    return;
  }

  /* a +0.5 chip jump: a short partial dump of one epoch, then the next full one */
  if (ch->jump_at >= 0 && ch->dumps == ch->jump_at) {
    ch->jump_at = -1;
    beat->flags = SYNC_FLAG_PARTIAL | SYNC_FLAG_JUMPED | (ch->gps ? SYNC_FLAG_GPS : 0);
    beat->length = DUMP_LENGTH - HALF_CHIP_SAMPLES;
    beat->first_index = ch->index;
    beat->epoch = ch->epoch;
    beat->slews = ch->slews;
    for (int i = 0; i < 12; i++) bench.beat_sums[i] = to_sum(NOISE_SIGMA * rng_gauss(&bench.rng));
    ch->index += DUMP_LENGTH;
    ch->epoch = (ch->epoch + 1) % 25;
    ch->dumps++;
    return;
  }

  /* moves at the first sample */
  beat->flags = ch->next_flags | (ch->gps ? SYNC_FLAG_GPS : 0);
  ch->next_flags = 0;
  if (ch->slew_pending) {
    if (ch->slew_delay > 0) {
      ch->slew_delay--;
    } else {
      int periods = ch->slew_periods;
      ch->slew_pending = 0;
      ch->epoch = (uint32_t)(((int)ch->epoch + periods % 25 + 25) % 25);
      ch->offset = ((ch->offset - periods) % 25 + 25) % 25;
      ch->slews = (ch->slews + 1) & 0xff;
      beat->flags |= SYNC_FLAG_SLEWED;
    }
  }
  for (int i = 0; i < ch->step_count; i++) {
    if (ch->step_at[i] == ch->dumps) {
      /* the PLL settles again at either half cycle */
      ch->freq -= ch->step_delta[i];
      ch->phase = 0.5 * below(2);
      ch->step_at[i] = -1;
    }
  }
  if (ch->slip_at == ch->dumps) ch->ambiguity ^= 1;

  /* signal */
  if (ch->signal_on)
    amplitude = NOISE_SIGMA * sqrt(2.0 * pow(10.0, (ch->cn0 - 3.0) / 10.0) * DUMP_SECONDS);
  loss = sinc(ch->freq * DUMP_SECONDS);
  middle = ch->phase + 0.01 * rng_gauss(&bench.rng);
  cosine = cos(TWO_PI * middle) * amplitude * loss;
  sine = sin(TWO_PI * middle) * amplitude * loss;
  ch->phase += ch->freq * DUMP_SECONDS;
  ch->phase -= floor(ch->phase);

  chip = (int)((ch->epoch + (uint32_t)ch->offset) % 25);
  pilot_sign = (((code >> chip) & 1) ^ PILOT_CONVENTION ^ ch->ambiguity) ? -1 : 1;
  data_bit = (int)(random32() & 1);
  ch->bits[ch->dumps % BIT_HISTORY] = data_bit;

  for (int i = 0; i < 12; i++) bench.beat_sums[i] = to_sum(NOISE_SIGMA * rng_gauss(&bench.rng));
  bench.beat_sums[4] = to_sum(pilot_sign * cosine + NOISE_SIGMA * rng_gauss(&bench.rng));
  bench.beat_sums[5] = to_sum(pilot_sign * sine + NOISE_SIGMA * rng_gauss(&bench.rng));
  bench.beat_sums[10] = to_sum(((data_bit ^ ch->ambiguity) ? -1 : 1) * cosine + NOISE_SIGMA * rng_gauss(&bench.rng));
  bench.beat_sums[11] = to_sum(((data_bit ^ ch->ambiguity) ? -1 : 1) * sine + NOISE_SIGMA * rng_gauss(&bench.rng));

  beat->first_index = ch->index;
  beat->epoch = ch->epoch;
  beat->slews = ch->slews;
  beat->length = DUMP_LENGTH - (uint32_t)below(3);
  ch->index += DUMP_LENGTH;
  ch->epoch = (ch->epoch + 1) % 25;
  if (ch->epoch == 0) ch->second = (ch->second + 1) & 0xffff;
  ch->dumps++;
}

static int phase_lock_now(const channel_t *ch) {
  if (!ch->started || ch->dumps < ch->lock_delay) return 0;
  if (ch->dumps >= ch->lock_off_from && ch->dumps < ch->lock_off_to) return 0;
  return 1;
}

/* comparisons */

static void compare_outputs(void) {
  for (int c = 0; c < CHANNELS; c++) {
    const sync_channel_model_t *ch = &bench.model.channels[c];
    uint16_t status = sync_model_status(&bench.model, c);
    if (((bench.done_seen >> c) & 1) != (uint32_t)ch->done)
      fail("channel %d: sync_done %u, model %d", c, (bench.done_seen >> c) & 1, ch->done);
    if (((bench.polarity_seen >> c) & 1) != (uint32_t)ch->polarity)
      fail("channel %d: sync_polarity %u, model %d", c, (bench.polarity_seen >> c) & 1, ch->polarity);
    if (bench.stall) status = (uint16_t)((status & ~0x80u) | (bench.status_seen[c] & 0x80u));
    if (bench.status_seen[c] != status)
      fail("channel %d: sync_status %04x, model %04x", c, bench.status_seen[c], status);
  }
  if (bench.irq_seen != bench.model.irq_count)
    fail("sync_irq pulses %ld, model %ld", bench.irq_seen, bench.model.irq_count);
}

static void check_symbols(const uint64_t *words) {
  int c = (int)((words[0] >> 24) & 0xff);
  int count = (int)((words[0] >> 16) & 0x1f);
  channel_t *ch = &bench.channels[c];
  uint32_t number = (uint32_t)words[2];
  long dump = (long)((words[1] - ch->base_index) / DUMP_LENGTH);
  bench.symbol_records++;
  int loss = (int)((words[0] >> 10) & 1);
  if (ch->have_number && (loss ? number < ch->next_number : number != ch->next_number))
    fail("channel %d: symbol record starts at number %u, expected %u", c, number, ch->next_number);
  ch->have_number = 1;
  ch->next_number = number + (uint32_t)count;
  for (int i = 0; i < count; i++) {
    int8_t value = (int8_t)(words[3 + i / 8] >> (8 * (i % 8)));
    int bit = ch->bits[(dump + i) % BIT_HISTORY];
    ch->symbols++;
    if (dump + i >= ch->ignore_from && dump + i < ch->ignore_to) continue;
    if ((value < 0) != bit) ch->symbol_errors++;
  }
}

/* records dropped at a full queue: the received ones are a subsequence of the model's */
static void skip_dropped(void) {
  while (bench.model.record_count > 0) {
    const uint64_t *expected = bench.model.records[bench.model.record_head].words;
    int same = 1;
    int c = (int)((expected[0] >> 24) & 0xff);
    for (int w = 0; w < 8; w++)
      if ((expected[w] & (w == 0 ? ~0x400ull : ~0ull)) != (bench.record[w] & (w == 0 ? ~0x400ull : ~0ull))) same = 0;
    if (same) {
      int loss = (int)((bench.record[0] >> 10) & 1);
      if ((bench.record[0] & 15) == 5) {
        if (loss != bench.channels[c].loss_expected)
          fail("channel %d: symbol record LOSS %d after %ld dropped records", c, loss, bench.channels[c].skipped);
        if (loss && bench.model.records[bench.model.record_head].starts > bench.channels[c].skipped_starts)
          bench.channels[c].loss_across_restart++;
        bench.channels[c].loss_expected = 0;
      }
      bench.model.records[bench.model.record_head].words[0] = bench.record[0];
      return;
    }
    if (bench.model.records[bench.model.record_head].closed_by_run) bench.closes_dropped++;
    bench.channels[c].skipped++;
    bench.channels[c].skipped_starts = bench.model.records[bench.model.record_head].starts;
    bench.channels[c].loss_expected = 1;
    bench.skipped++;
    bench.model.record_head = (bench.model.record_head + 1) % SYNC_QUEUE_LIMIT;
    bench.model.record_count--;
  }
}

static void check_record(void) {
  const uint64_t *expected;
  bench.records++;
  if (bench.stall) skip_dropped();
  if (bench.model.record_count == 0) {
    fail("record %016llx %016llx not expected by the model", (unsigned long long)bench.record[0],
         (unsigned long long)bench.record[1]);
    return;
  }
  expected = bench.model.records[bench.model.record_head].words;
  for (int w = 0; w < 8; w++)
    if (expected[w] != bench.record[w])
      fail("record word %d: %016llx, model %016llx (word 0 %016llx)", w, (unsigned long long)bench.record[w],
           (unsigned long long)expected[w], (unsigned long long)expected[0]);
  if (bench.model.records[bench.model.record_head].closed_by_run) {
    int c = (int)((bench.record[0] >> 24) & 0xff);
    channel_t *ch = &bench.channels[c];
    long latency = (long)(bench.record_first_cycle - ch->pulse_cycle);
    /* the close is queued within CLOSE_LEAD; each record sent before it and its own writes add at most
       RECORD_PATH cycles with m_rec_ready held high */
    long limit = CLOSE_LEAD + RECORD_PATH * (1 + ch->close_ahead);
    bench.closes_seen++;
    bench.close_counts[(bench.record[0] >> 16) & 0x1f]++;
    if (!bench.stall && bench.rec_ready_percent == 100) {
      if (latency > bench.close_latency_max) bench.close_latency_max = latency;
      if (latency > limit)
        fail("channel %d: record closed by the run pulse %ld cycles after it, limit %ld", c, latency, limit);
    }
  }
  bench.model.record_head = (bench.model.record_head + 1) % SYNC_QUEUE_LIMIT;
  bench.model.record_count--;
  if ((bench.record[0] & 15) == 5) check_symbols(bench.record);
}

/* scenarios */

static void setup_channel(int c, double cn0) {
  channel_t *ch = &bench.channels[c];
  memset(ch, 0, sizeof(*ch));
  ch->active = 1;
  ch->signal_on = 1;
  ch->cn0 = cn0;
  ch->offset = below(25);
  ch->ambiguity = below(2);
  ch->sel = below(4);
  ch->lock_delay = below(8);
  ch->lock_off_from = ch->lock_off_to = -1;
  ch->slip_at = -1;
  ch->jump_at = -1;
  ch->sync_at = -1;
  ch->phase = 0.02 * rng_gauss(&bench.rng);
}

static void setup(void) {
  for (int k = 0; k < 4; k++) bench.inputs.sec_code[k] = random32() & 0x1ffffff;
  bench.inputs.sec_sel = 0;
  bench.rec_ready_percent = 100;
  bench.slew_ready_percent = 100;
  for (int c = 0; c < CHANNELS; c++) setup_channel(c, 45.0);
  bench.inputs.cfg = 12u << 16;

  switch (bench.test) {
    case TEST_PHASES:
      bench.dumps_per_channel = 150;
      bench.slew_ready_percent = 30;
      for (int c = 0; c < 25; c++) {
        bench.channels[c].offset = c;
        bench.channels[c].ambiguity = c & 1;
      }
      for (int c = 25; c < 28; c++) bench.channels[c].gps = 1;
      break;
    case TEST_CN0:
      bench.dumps_per_channel = 100000;
      bench.inputs.cfg |= 2u << 1;
      for (int c = 0; c < CHANNELS; c++) {
        bench.channels[c].cn0 = 35.0;
        bench.channels[c].lock_delay = 0;
      }
      break;
    case TEST_NOISE:
      bench.dumps_per_channel = 10000;
      bench.inputs.cfg |= 2u << 1;
      for (int c = 0; c < CHANNELS; c++) {
        bench.channels[c].signal_on = 0;
        bench.channels[c].lock_delay = 0;
      }
      break;
    case TEST_SYMBOLS:
      bench.dumps_per_channel = 300;
      bench.rec_ready_percent = 50;
      bench.slew_ready_percent = 50;
      bench.inputs.cfg = 12u << 16 | 1u << 8 | 6u << 4 | 1u << 1;
      for (int c = 0; c < CHANNELS; c++) bench.channels[c].cn0 = 40.0;
      /* symbols between a half-cycle slip and the loss it causes carry the old polarity */
      bench.channels[5].slip_at = 150;
      bench.channels[5].ignore_from = 150;
      bench.channels[5].ignore_to = 180;
      bench.channels[6].lock_off_from = 160;
      bench.channels[6].lock_off_to = 163;
      bench.channels[7].jump_at = 140;
      break;
    case TEST_HALF:
      bench.dumps_per_channel = 220;
      for (int c = 0; c < 16; c++) bench.channels[c].freq = (c & 1) ? -125.0 : 125.0;
      break;
    case TEST_STALL:
      bench.dumps_per_channel = 400;
      bench.stall = 1;
      bench.stall_from = 90000 + (uint64_t)below(5000);
      bench.stall_to = bench.stall_from + 150000;
      break;
    case TEST_JUMP_SLEW:
      bench.dumps_per_channel = 150;
      for (int c = 0; c < CHANNELS; c++) {
        bench.channels[c].offset = 1 + c % 24;
        bench.channels[c].jump_with_slew = 1 + (c & 1);
      }
      break;
    case TEST_RESTART_LOSS:
      /* restarts just after the stall, while the pending LOSS of the dropped records waits */
      bench.dumps_per_channel = 470;
      bench.stall = 1;
      bench.stall_from = 90000 + (uint64_t)below(5000);
      bench.stall_to = bench.stall_from + 150000;
      for (int c = 0; c < CHANNELS; c += 2) bench.channels[c].restart_at = 366 + below(6);
      break;
    case TEST_STOP_BURST:
      /* the even channels are stopped one a cycle, in channel order, once every channel is synced */
      bench.dumps_per_channel = 200;
      for (int c = 0; c < CHANNELS; c++) bench.channels[c].stop_count = -1;
      break;
    case TEST_STOP:
    case TEST_STOP_FULL:
    case TEST_STOP_RESET:
      /* open records of 1 and 15 symbols, none, and any other count, some channels stopped for good */
      bench.dumps_per_channel = 260;
      for (int c = 0; c < CHANNELS; c++) {
        static const int counts[4] = {1, 15, 0, -1};
        bench.channels[c].stop_count = counts[c % 4] < 0 ? 2 + below(12) : counts[c % 4];
        bench.channels[c].stop_again = (c & 4) != 0;
      }
      if (bench.test == TEST_STOP_FULL) {
        /* odd channels run on after the stall, so every dropped record is followed by a received one */
        bench.dumps_per_channel = 700;
        for (int c = 1; c < CHANNELS; c += 2) bench.channels[c].stop_count = -1;
        bench.stall = 1;
        bench.stall_from = 90000 + (uint64_t)below(5000);
        bench.stall_to = bench.stall_from + 150000;
      }
      break;
    case TEST_RESET:
      bench.dumps_per_channel = 260;
      bench.rec_ready_percent = 60;
      bench.slew_ready_percent = 60;
      bench.resets = 3;
      for (int k = 0; k < 3; k++) bench.reset_at[k] = 30000 + (uint64_t)k * 35000 + (uint64_t)below(10000);
      break;
  }
  for (int c = 0; c < CHANNELS; c++) bench.inputs.sec_sel |= (uint64_t)bench.channels[c].sel << (2 * c);
}

static int all_done(void) {
  int stop_test = bench.test == TEST_STOP || bench.test == TEST_STOP_FULL || bench.test == TEST_STOP_RESET ||
                  bench.test == TEST_STOP_BURST;
  for (int c = 0; c < CHANNELS; c++) {
    if (bench.channels[c].active && bench.channels[c].dumps < bench.dumps_per_channel) return 0;
    /* a channel started again, or reset, runs on until it has synced again */
    if (stop_test && bench.channels[c].active && !((bench.done_seen >> c) & 1)) return 0;
  }
  if (bench.stall && bench.cycle < bench.stall_to) return 0;
  if (bench.test == TEST_STOP_BURST && !bench.burst_done) return 0;
  return !bench.pulse_pending && !bench.burst_active;
}

/* next channel in turn that is running, or -1 */
static int next_feed_channel(void) {
  for (int k = 0; k < CHANNELS; k++) {
    int c = (bench.next_channel + k) % CHANNELS;
    if (bench.channels[c].active && bench.cycle >= bench.channels[c].resume_at) return c;
  }
  return -1;
}

/* a channel at its planned open-record count is stopped shortly after the beat, which may still be in the
   pipeline; the feed beats before the pulse are the only ones of its run */
static void plan_stop(int c) {
  channel_t *ch = &bench.channels[c];
  const sync_channel_model_t *state = &bench.model.channels[c];
  int window;
  if (bench.test == TEST_STOP_BURST && !bench.burst_done && ch->dumps >= BURST_DUMPS) {
    int synced = 1;
    for (int k = 0; k < CHANNELS; k++) synced &= bench.model.channels[k].state == SYNC_SYNCED;
    if (synced) {
      bench.burst_done = 1;
      bench.burst_active = 1;
      bench.burst_channel = 0;
    }
  }
  if (bench.test != TEST_STOP && bench.test != TEST_STOP_FULL && bench.test != TEST_STOP_RESET) return;
  if (ch->stop_count < 0 || ch->start_then_stop || ch->stops > ch->stop_again || bench.pulse_pending || !ch->started)
    return;
  if (bench.last_pulse && bench.cycle < bench.last_pulse + CLOSE_LEAD) return;
  if (ch->dumps < STOP_MIN_DUMPS * (ch->stops + 1)) return;
  window = bench.test != TEST_STOP_FULL ||
           (bench.cycle > bench.stall_from + 30000 && bench.cycle + 1000 < bench.stall_to);
  if (!window && bench.test == TEST_STOP_FULL && bench.cycle < bench.stall_to) return;
  if (ch->stop_count == 0 ? state->sym_count != 0 || state->state != SYNC_SYNCED
                          : state->state != SYNC_SYNCED || state->sym_count != ch->stop_count)
    return;
  /* some channels get a START dump first, which closes the record while the pulse finds none */
  if (bench.test == TEST_STOP && c % 8 == 3 && ch->stop_count > 0 && !ch->start_then_stop) {
    ch->start_then_stop = 1;
    ch->started = 0;
    return;
  }
  bench.pulse_pending = 1;
  bench.pulse_channel = c;
  bench.pulse_beat = bench.cycle;
  bench.pulse_at = bench.cycle + (uint64_t)below(STOP_DELAY_MAX);
}

/* the pulse of a START or STOP accepted just after the START dump of the channel was taken */
static void stop_after_start(int c) {
  channel_t *ch = &bench.channels[c];
  if (ch->start_then_stop != 1 || !(bench.beat.flags & SYNC_FLAG_START) || bench.pulse_pending) return;
  ch->start_then_stop = 2;
  bench.stops_after_start++;
  bench.pulse_pending = 1;
  bench.pulse_channel = c;
  bench.pulse_beat = bench.cycle;
  bench.pulse_at = bench.cycle + (uint64_t)below(STOP_DELAY_MAX);
}

static void fire_pulse(int c) {
  channel_t *ch = &bench.channels[c];
  int ahead = bench.model.record_count;
  long closes = bench.model.closes;
  bench.pulse_pending = 0;
  bench.run_valid = 1;
  bench.run_channel = c;
  bench.last_pulse = bench.cycle;
  bench.stops++;
  if (bench.cycle < bench.pulse_beat + 10) bench.stops_in_flight++;
  ch->stops++;
  ch->pulse_cycle = bench.cycle + 1;
  ch->close_ahead = ahead;
  sync_model_run(&bench.model, c);
  if (bench.model.closes == closes) bench.stops_empty++;
  /* stopped for good, or started again well after the pulse */
  if (ch->stops > ch->stop_again) {
    ch->active = 0;
  } else {
    ch->started = 0;
    ch->sync_at = -1;
    ch->resume_at = bench.cycle + RESUME_MIN_CYCLES + (uint64_t)below(3000);
  }
  if (bench.test == TEST_STOP_RESET && bench.resets < 3 && chance(50))
    bench.reset_at[bench.resets++] = bench.cycle + 2 + (uint64_t)below(24);
}

static void summary(void) {
  int worst = -1, unsynced = 0;
  long symbols = 0, errors = 0;
  for (int c = 0; c < CHANNELS; c++) {
    channel_t *ch = &bench.channels[c];
    symbols += ch->symbols;
    errors += ch->symbol_errors;
    if (ch->gps) continue;
    if (ch->sync_at < 0) unsynced++;
    if (ch->sync_at > worst) worst = (int)ch->sync_at;
  }
  switch (bench.test) {
    case TEST_PHASES:
      for (int c = 0; c < CHANNELS; c++) {
        channel_t *ch = &bench.channels[c];
        if (ch->gps) {
          if ((bench.done_seen >> c) & 1) fail("GPS channel %d synced", c);
          if (!((bench.status_seen[c] >> 6) & 1)) fail("GPS channel %d: status GPS bit clear", c);
          continue;
        }
        if (!((bench.done_seen >> c) & 1)) fail("channel %d (offset %d) not synced", c, c);
        if (ch->offset != 0) fail("channel %d: code count off by %d periods after sync", c, ch->offset);
        if ((int)((bench.polarity_seen >> c) & 1) != (PILOT_CONVENTION ^ ch->ambiguity))
          fail("channel %d: polarity %u, signal %d", c, (bench.polarity_seen >> c) & 1,
               PILOT_CONVENTION ^ ch->ambiguity);
      }
      printf("sync_phases: 25 offsets and both polarities synced, slowest at full dump %d\n", worst);
      break;
    case TEST_CN0: {
      int trials = 0;
      worst = 0;
      for (int c = 0; c < CHANNELS; c++) {
        trials += bench.channels[c].trials;
        if (bench.channels[c].worst_trial > worst) worst = bench.channels[c].worst_trial;
        if (bench.channels[c].trials < CN0_TRIALS)
          fail("channel %d: %d of %d trials synced", c, bench.channels[c].trials, CN0_TRIALS);
      }
      printf("sync_cn0: 35 dB-Hz, %d trials, sync at full dump %d at the latest (limit %d)\n", trials, worst,
             CN0_LIMIT);
      if (worst > CN0_LIMIT) fail("sync later than %d full dumps at 35 dB-Hz (worst %d)", CN0_LIMIT, worst);
      break;
    }
    case TEST_NOISE:
      printf("sync_noise: %d channels x %d dumps of noise, %ld candidates, %ld slew requests, %ld syncs\n", CHANNELS,
             bench.dumps_per_channel, bench.model.candidates, bench.slews_seen, bench.model.gained);
      if (bench.slews_seen || bench.model.gained || bench.done_seen) fail("false sync on noise");
      break;
    case TEST_SYMBOLS:
      printf("sync_symbols: %ld symbol records, %ld symbols, %ld sign errors, %ld losses\n", bench.symbol_records,
             symbols, errors, bench.model.lost);
      if (errors) fail("%ld symbol signs differ from the data bits", errors);
      if (symbols < 32 * 150) fail("only %ld symbols", symbols);
      if (bench.model.lost < 2) fail("the slip and the phase-lock loss gave %ld losses", bench.model.lost);
      for (int c = 0; c < CHANNELS; c++)
        if (!((bench.done_seen >> c) & 1)) fail("channel %d not synced at the end", c);
      break;
    case TEST_HALF:
      for (int c = 0; c < CHANNELS; c++) {
        channel_t *ch = &bench.channels[c];
        if (!((bench.done_seen >> c) & 1)) fail("channel %d not synced at the end", c);
        if (fabs(ch->freq) > 1e-9) fail("channel %d: %.1f Hz left after the steps", c, ch->freq);
        if (c < 16 && ch->steps_seen != ((c & 1) ? 3 : 1))
          fail("channel %d: %ld carrier steps", c, ch->steps_seen);
      }
      printf("sync_half: 8 channels at +125 Hz and 8 at -125 Hz stepped and synced, last sync at full dump %d\n",
             worst);
      break;
    case TEST_STALL:
    case TEST_RESTART_LOSS: {
      long across = 0, restarted = 0;
      printf("%s: %ld records received, %ld dropped at the full queue\n",
             bench.test == TEST_STALL ? "sync_stall" : "sync_restart_loss", bench.records, bench.skipped);
      if (bench.skipped == 0) fail("the stall dropped no record");
      for (int c = 0; c < CHANNELS; c++) {
        channel_t *ch = &bench.channels[c];
        int lost = (bench.status_seen[c] >> 7) & 1;
        int lost_expected = ch->skipped > 0 && ch->skipped_starts == bench.model.channels[c].starts;
        if (lost != lost_expected)
          fail("channel %d: LOST %d with %ld dropped records, the last in run %d of %d", c, lost, ch->skipped,
               ch->skipped_starts, bench.model.channels[c].starts);
        if (!((bench.done_seen >> c) & 1)) fail("channel %d not synced at the end", c);
        across += ch->loss_across_restart;
        restarted += ch->restarts;
      }
      if (bench.test == TEST_RESTART_LOSS) {
        printf("sync_restart_loss: %ld channels restarted, %ld losses flagged in the run after the drop\n", restarted,
               across);
        if (restarted == 0 || across == 0) fail("no loss was carried across a restart");
      }
      break;
    }
    case TEST_JUMP_SLEW: {
      int gained = 0;
      for (int c = 0; c < CHANNELS; c++) {
        channel_t *ch = &bench.channels[c];
        if (!((bench.done_seen >> c) & 1)) fail("channel %d not synced at the end", c);
        if (ch->offset != 0) fail("channel %d: code count off by %d periods", c, ch->offset);
        gained += (bench.done_seen >> c) & 1;
      }
      printf("sync_jump_slew: %d channels synced with a jump at the slew's boundary, %ld slews, last sync at full "
             "dump %d\n", gained, bench.slews_seen, worst);
      if (bench.slews_seen != CHANNELS) fail("%ld slew requests for %d channels", bench.slews_seen, CHANNELS);
      if (bench.model.gained != CHANNELS) fail("the model gained sync %ld times", bench.model.gained);
      break;
    }
    case TEST_STOP_BURST:
      printf("sync_stop_burst: %d pulses in %d cycles, %ld records closed by them received, the latest %ld cycles "
             "after its pulse\n", bench.stops, BURST_CHANNELS, bench.closes_seen, bench.close_latency_max);
      if (bench.stops != BURST_CHANNELS) fail("%d pulses in the burst", bench.stops);
      if (bench.closes_seen != bench.model.closes || bench.closes_seen < BURST_CHANNELS / 2)
        fail("%ld records closed by the burst, model %ld", bench.closes_seen, bench.model.closes);
      for (int c = 0; c < CHANNELS; c++)
        if (bench.channels[c].active && !((bench.done_seen >> c) & 1)) fail("channel %d not synced at the end", c);
      break;
    case TEST_STOP:
    case TEST_STOP_FULL:
    case TEST_STOP_RESET:
      printf("%s: %d pulses (%ld just after a START dump), %ld without an open record, %ld within %d cycles of a beat of the channel, %ld records "
             "closed by a pulse received (%ld of 1 symbol, %ld of 15), %ld dropped, %d resets, latest close %ld "
             "cycles\n",
             bench.test == TEST_STOP ? "sync_stop" : bench.test == TEST_STOP_FULL ? "sync_stop_full" : "sync_stop_reset",
             bench.stops, bench.stops_after_start, bench.stops_empty, bench.stops_in_flight, 10, bench.closes_seen, bench.close_counts[1],
             bench.close_counts[15], bench.closes_dropped, bench.reset_cycles, bench.close_latency_max);
      if (bench.stops < CHANNELS / 2) fail("only %d run pulses", bench.stops);
      if (bench.stops_empty == 0) fail("no pulse found the open record empty");
      if (bench.test == TEST_STOP && (bench.close_counts[1] == 0 || bench.close_counts[15] == 0))
        fail("no record of 1 or of 15 symbols was closed by a pulse");
      if (bench.test == TEST_STOP && bench.stops_after_start == 0) fail("no pulse came just after a START dump");
      if (bench.test == TEST_STOP && bench.closes_seen != bench.model.closes)
        fail("%ld records closed by a pulse, model %ld", bench.closes_seen, bench.model.closes);
      if (bench.test == TEST_STOP_FULL) {
        if (bench.closes_dropped == 0) fail("no record closed by a pulse met the full queue");
        for (int c = 0; c < CHANNELS; c++) {
          channel_t *ch = &bench.channels[c];
          int lost = (bench.status_seen[c] >> 7) & 1;
          int lost_expected = ch->skipped > 0 && ch->skipped_starts == bench.model.channels[c].starts;
          if (lost != lost_expected) fail("channel %d: LOST %d with %ld dropped records", c, lost, ch->skipped);
        }
      }
      if (bench.test == TEST_STOP_RESET && bench.reset_cycles == 0) fail("no reset while a pulse was pending");
      for (int c = 0; c < CHANNELS; c++)
        if (bench.channels[c].active && !((bench.done_seen >> c) & 1)) fail("channel %d not synced at the end", c);
      break;
    case TEST_RESET:
      printf("sync_reset: %d resets, %ld records, last sync at full dump %d\n", 3, bench.records, worst);
      for (int c = 0; c < CHANNELS; c++)
        if (!((bench.done_seen >> c) & 1)) fail("channel %d not synced at the end", c);
      break;
  }
}

/* a synced channel restarts with a new offset and polarity for the next trial */
static void restart_trial(int c) {
  channel_t *ch = &bench.channels[c];
  if (ch->trials < CN0_TRIALS && ch->sync_at < 0 && ch->dumps > 4 * CN0_LIMIT)
    fail("channel %d: trial %d not synced after %ld dumps", c, ch->trials, ch->dumps);
  if (ch->trials >= CN0_TRIALS || ch->sync_at < 0 || ch->dumps < ch->sync_at + 3) return;
  if (ch->offset != 0) fail("channel %d: code count off by %d periods after sync", c, ch->offset);
  if (ch->sync_at > ch->worst_trial) ch->worst_trial = (int)ch->sync_at;
  ch->trials++;
  if (ch->trials == CN0_TRIALS) {
    ch->active = 0;
    return;
  }
  ch->started = 0;
  ch->dumps = 0;
  ch->sync_at = -1;
  ch->offset = below(25);
  ch->ambiguity = below(2);
}

/* DPI */

#ifdef __cplusplus
extern "C" {
#endif

int tb_init(const char *test, int seed) {
  memset(&bench, 0, sizeof(bench));
  if (!strcmp(test, "sync_phases")) bench.test = TEST_PHASES;
  else if (!strcmp(test, "sync_cn0")) bench.test = TEST_CN0;
  else if (!strcmp(test, "sync_noise")) bench.test = TEST_NOISE;
  else if (!strcmp(test, "sync_symbols")) bench.test = TEST_SYMBOLS;
  else if (!strcmp(test, "sync_half")) bench.test = TEST_HALF;
  else if (!strcmp(test, "sync_reset")) bench.test = TEST_RESET;
  else if (!strcmp(test, "sync_stall")) bench.test = TEST_STALL;
  else if (!strcmp(test, "sync_jump_slew")) bench.test = TEST_JUMP_SLEW;
  else if (!strcmp(test, "sync_restart_loss")) bench.test = TEST_RESTART_LOSS;
  else if (!strcmp(test, "sync_stop")) bench.test = TEST_STOP;
  else if (!strcmp(test, "sync_stop_full")) bench.test = TEST_STOP_FULL;
  else if (!strcmp(test, "sync_stop_reset")) bench.test = TEST_STOP_RESET;
  else if (!strcmp(test, "sync_stop_burst")) bench.test = TEST_STOP_BURST;
  else return 1;
  bench.rng.state = (uint64_t)seed * 0x9e3779b97f4a7c15ull + 0x632be59bd9b4e019ull;
  sync_model_reset(&bench.model);
  setup();
  bench.reset_hold = 4;
  bench.next_beat = 10;
  return 0;
}

void tb_observe(int rst_n, const svBitVecVal *done, const svBitVecVal *polarity, int step_valid, int step_channel,
                int step_dir, int slew_valid, int slew_channel, int slew_chips, const svBitVecVal *status, int irq,
                int rec_valid, long long rec_data, int rec_last, int hold) {
  bench.hold_seen = bench.hold_seen << 1 | (unsigned)(hold & 1);
  if (!rst_n) return;
  bench.done_seen = done[0];
  bench.polarity_seen = polarity[0];
  for (int c = 0; c < CHANNELS; c++) bench.status_seen[c] = (uint16_t)(status[c / 2] >> (16 * (c % 2)));
  if (irq) bench.irq_seen++;

  for (int c = 0; c < CHANNELS; c++) {
    channel_t *ch = &bench.channels[c];
    if (((bench.done_seen >> c) & 1) && ch->sync_at < 0 && ch->dumps >= 25) ch->sync_at = ch->dumps;
  }

  if (step_valid) {
    channel_t *ch = &bench.channels[step_channel];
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
    if (ch->step_count < 8) {
      ch->step_at[ch->step_count] = (int)ch->dumps + STEP_DELAY_DUMPS;
      ch->step_delta[ch->step_count] = step_dir ? -125.0 : 125.0;
      ch->step_count++;
    }
    ch->steps_seen++;
  }

  if (slew_valid && !bench.slew_compared) {
    bench.slew_compared = 1;
    if (bench.model.slew_count == 0) {
      fail("slew request on channel %d not expected by the model", slew_channel);
    } else {
      sync_slew_t *expected = &bench.model.slews[bench.model.slew_head];
      if (expected->channel != slew_channel || expected->chips != slew_chips)
        fail("slew channel %d chips %d, model channel %d chips %d", slew_channel, slew_chips, expected->channel,
             expected->chips);
      bench.model.slew_head = (bench.model.slew_head + 1) % 64;
      bench.model.slew_count--;
    }
  }
  if (slew_valid && bench.slew_ready) {
    channel_t *ch = &bench.channels[slew_channel];
    bench.slew_compared = 0;
    bench.slews_seen++;
    sync_model_slew_fire(&bench.model);
    if (slew_chips % 4092) fail("slew of %d chips is not whole code periods", slew_chips);
    ch->slew_pending = 1;
    ch->slew_periods = slew_chips / 4092;
    ch->slew_delay = below(2);
  }

  if (rec_valid && bench.rec_ready) {
    if (bench.record_beats == 0) bench.record_first_cycle = bench.cycle;
    bench.record[bench.record_beats++] = (uint64_t)rec_data;
    if (rec_last != (bench.record_beats == 8)) fail("m_rec_last %d on beat %d", rec_last, bench.record_beats);
    if (bench.record_beats == 8) {
      check_record();
      bench.record_beats = 0;
    }
  }
}

int tb_cycle(long long cycle) {
  int c;
  bench.cycle = (uint64_t)cycle;
  bench.beat_valid = 0;
  bench.run_valid = 0;

  /* reset in mid-traffic */
  if (bench.reset_cycles < bench.resets && bench.cycle == bench.reset_at[bench.reset_cycles]) {
    bench.reset_cycles++;
    bench.reset_hold = 3 + below(5);
  }
  if (bench.reset_hold > 0) {
    bench.reset_hold--;
    if (bench.reset_hold > 0) return 0;
    sync_model_reset(&bench.model);
    bench.record_beats = 0;
    bench.slew_compared = 0;
    bench.irq_seen = 0;
    bench.done_seen = 0;
    bench.polarity_seen = 0;
    memset(bench.status_seen, 0, sizeof(bench.status_seen));
    bench.beat_after_reset = 1;
    bench.hold_seen = 0;
    bench.pulse_pending = 0;
    for (int c = 0; c < CHANNELS; c++) bench.channels[c].have_number = 0;
  }

  if (bench.failed) return 1;

  if (bench.draining) {
    if (bench.cycle >= bench.drain_until) {
      compare_outputs();
      if (bench.model.record_count) fail("%d records expected by the model were not sent", bench.model.record_count);
      if (bench.model.step_count) fail("%d carrier steps expected by the model were not seen", bench.model.step_count);
      summary();
      return 1;
    }
  } else if (((bench.cycle >= bench.next_beat && !(bench.hold_seen & 4)) || bench.beat_after_reset) &&
             (c = next_feed_channel()) >= 0) {
    /* a feed beat follows its read in dm_trk by three cycles, and no read starts while feed_hold is high */
    bench.next_channel = (c + 1) % CHANNELS;
    if (bench.test == TEST_CN0) restart_trial(c);
    if (bench.channels[c].restart_at > 0 && bench.channels[c].dumps == bench.channels[c].restart_at) {
      bench.channels[c].restart_at = 0;
      bench.channels[c].restarts++;
      bench.channels[c].started = 0;
      bench.channels[c].sync_at = -1;
    }
    compare_outputs();
    bench.inputs.phase_lock = 0;
    make_dump(c);
    for (int k = 0; k < CHANNELS; k++)
      if (phase_lock_now(&bench.channels[k])) bench.inputs.phase_lock |= 1u << k;
    bench.beat.pilot_i = bench.beat_sums[4];
    bench.beat.pilot_q = bench.beat_sums[5];
    bench.beat.data_i = bench.beat_sums[10];
    sync_model_beat(&bench.model, &bench.beat, &bench.inputs);
    stop_after_start(c);
    plan_stop(c);
    bench.beat_valid = 1;
    bench.beat_after_reset = 0;
    bench.next_beat = bench.cycle + BEAT_GAP + (uint64_t)below(6);
    if (all_done()) {
      bench.draining = 1;
      bench.drain_until = bench.cycle + DRAIN_CYCLES;
    }
  }

  if (bench.pulse_pending && bench.cycle >= bench.pulse_at && !bench.draining) fire_pulse(bench.pulse_channel);
  if (bench.burst_active) {
    fire_pulse(bench.burst_channel);
    bench.burst_channel += 2;
    bench.burst_active = bench.burst_channel < 2 * BURST_CHANNELS;
  }
  /* channels stopped for good make no beats */
  if (!bench.draining && bench.stops && all_done()) {
    bench.draining = 1;
    bench.drain_until = bench.cycle + DRAIN_CYCLES;
  }

  bench.rec_ready = bench.draining ? 1 : chance(bench.rec_ready_percent);
  if (bench.stall && bench.cycle >= bench.stall_from && bench.cycle < bench.stall_to) bench.rec_ready = 0;
  bench.slew_ready = chance(bench.slew_ready_percent);
  return 0;
}

int tb_reset_request(void) { return bench.reset_hold > 0; }

int tb_run(int *channel) {
  *channel = bench.run_channel;
  return bench.run_valid;
}

int tb_feed(int *channel, int *flags, svBitVecVal *sums, long long *first_index, int *length, int *epoch,
            int *slews) {
  if (!bench.beat_valid) return 0;
  *channel = bench.beat.channel;
  *flags = (int)bench.beat.flags;
  for (int i = 0; i < 12; i++) sums[i] = (svBitVecVal)bench.beat_sums[i];
  *first_index = (long long)bench.beat.first_index;
  *length = (int)bench.beat.length;
  *epoch = (int)bench.beat.epoch;
  *slews = (int)bench.beat.slews;
  return 1;
}

void tb_inputs(svBitVecVal *trk_status, svBitVecVal *sec_code, svBitVecVal *sec_sel, int *cfg) {
  for (int w = 0; w < 16; w++) trk_status[w] = 0;
  for (int c = 0; c < CHANNELS; c++) {
    uint32_t word = ((bench.inputs.phase_lock >> c) & 1) ? 0x0c00u | (uint32_t)below(1024) : (uint32_t)below(1024);
    trk_status[c / 2] |= word << (16 * (c % 2));
  }
  for (int w = 0; w < 4; w++) sec_code[w] = 0;
  for (int k = 0; k < 4; k++)
    for (int b = 0; b < 25; b++)
      if ((bench.inputs.sec_code[k] >> b) & 1) sec_code[(25 * k + b) / 32] |= 1u << ((25 * k + b) % 32);
  sec_sel[0] = (svBitVecVal)bench.inputs.sec_sel;
  sec_sel[1] = (svBitVecVal)(bench.inputs.sec_sel >> 32);
  *cfg = (int)bench.inputs.cfg;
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
