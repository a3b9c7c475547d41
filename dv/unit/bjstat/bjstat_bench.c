#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#include "bjstat_bj.h"
#include "bjstat_check.h"
#include "bjstat_signal.h"

#define CHANNELS 32
#define ENGINES 4
#define CFG_WORDS 10
#define SEND_QUEUE 64
#define FEED_QUEUE 8
#define EXPECT_QUEUE 256
#define IDLE_CYCLES 40
#define STALL_CYCLES 40000
#define BJ_LATENCY 7
#define RESTART_GAP 100000u
#define MAIN_PEAK 0.25
#define TWO_POW_32 4294967296.0

enum { TEST_MODEL = 1, TEST_PULLOUT, TEST_FALSEJUMP };

typedef struct {
  bjs_dump_t dump;
  uint64_t release;
} send_t;

typedef struct {
  uint64_t cycle;
  int channel;
  int request;
  int irq_fail;
  uint16_t status;
  int verified;
} expect_t;

typedef struct {
  bjs_channel_t signal;
  bj_state_t bj;
  uint32_t cfg[CFG_WORDS];

  bjs_dump_t feed[FEED_QUEUE];
  int feed_head;
  int feed_count;
  bjs_dump_t waiting[FEED_QUEUE];
  int waiting_head;
  int waiting_count;
  int records_due;
  int trk_jump;

  int trial;
  int active;
  int need_start;
  int stopped;
  uint64_t next_start;
  int dumps;
  int full_dumps;
  int reach;
  int left;
  int jumps;
  int away;
  int requests;
  uint64_t request_first;
  uint64_t previous_first;
  int passed;
  uint64_t passed_first;
  int tally;
} channel_t;

static struct {
  int test;
  int seed;
  bjs_rng_t rng;
  uint64_t cycle;
  int errors;
  char reason[256];
  int printed;

  /* settings */
  double cn0;
  int trials;
  int dumps;
  double start_error;
  double dll_bandwidth;
  double pll_bandwidth;
  double fll_bandwidth;
  double spacing;
  double freq_error;
  int threshold;
  int pass;
  int window;
  int cn0_min;

  channel_t channels[CHANNELS];
  uint32_t bj_cfg;
  uint32_t sec_code;
  uint32_t polarity;
  int cfg_changed;

  send_t sends[ENGINES][SEND_QUEUE];
  int send_head[ENGINES];
  int send_count[ENGINES];

  expect_t expects[EXPECT_QUEUE];
  int expect_head;
  int expect_count;
  uint64_t bj_events[EXPECT_QUEUE][BJ_EVENT_WORDS];
  int bj_event_head;
  int bj_event_count;
  uint64_t bj_record[BJ_EVENT_WORDS];
  int bj_beats;
  uint64_t trk_record[16];
  int trk_beats;
  uint64_t trk_event[8];
  int trk_event_beats;

  uint16_t trk_status[CHANNELS];
  uint16_t bj_status[CHANNELS];
  uint32_t bj_verified;

  int reset_cycles;
  uint64_t last_activity;
  int round;
  int next_trial;
  int done_trials;

  /* results */
  int reached;
  int ended_main;
  int left_main;
  int arrival[256];
  int worst_arrival;
  int false_jumps;
  int false_requests;
  int trial_jumps;
  int wrap_jumps;
  int away_jumps;
  int verify_passed;
  int verify_failed;
  int timeouts;
  int code_locked;
  int decisions;
  int side_wins;
  uint32_t top_counter;
  int verify_decisions;
  int verify_low_cn0;
  int verify_side;
  int feeds;
  int updates;
  int records;
  int bj_requests;
  int bj_event_records;
  int trk_lock_events;
  int checks;
} bench;

/* messages */

static void fail(const char *format, ...) {
  char text[512];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  if (bench.errors == 0) snprintf(bench.reason, sizeof(bench.reason), "%s", text);
  if (bench.printed++ < 20) printf("error: cycle %llu: %s\n", (unsigned long long)bench.cycle, text);
  bench.errors++;
}

static uint32_t random32(void) { return (uint32_t)bjs_rng_next(&bench.rng); }

/* loop words as firmware computes them */

static uint32_t coefficient(double value) {
  for (int exponent = 0; exponent < 32; exponent++) {
    double mantissa = floor(value * pow(2.0, 16 - exponent) + 0.5);
    if (mantissa < 65536.0) return (uint32_t)mantissa | (uint32_t)exponent << 16;
  }
  return 0xffffu | 31u << 16;
}

static void loop_words(uint32_t cfg[CFG_WORDS]) {
  double c = TWO_POW_32 / BJS_FS;
  double tu = 0.004;
  double gain = bjs_discriminator_gain(bench.spacing);
  double pll_w0 = bench.pll_bandwidth / 0.7845;

  memset(cfg, 0, CFG_WORDS * sizeof(uint32_t));

  /* first-order carrier-aided DLL, third-order PLL with FLL assist */
  cfg[1] = coefficient(4 * bench.dll_bandwidth * 8589934592.0 / (gain * BJS_FS));
  cfg[3] = coefficient(2.4 * pll_w0 * c);
  cfg[4] = coefficient(1.1 * pll_w0 * pll_w0 * tu * c);
  cfg[5] = coefficient(pll_w0 * pll_w0 * pll_w0 * tu * tu * c);
  cfg[6] = coefficient(4 * bench.fll_bandwidth * c);

  /* FLL handover below 10 Hz for 8 runs, PLL only after phase lock, averaging over 16 runs */
  cfg[0] = 1u << 1 | 1u << 6 | 4u << 8 | 160u << 16 | 8u << 24;

  /* code lock above 30 dB-Hz for 8 runs, phase lock above LM 0.7 for 8 runs */
  cfg[7] = 120u | 8u << 8 | 8u << 12 | 179u << 16 | 8u << 24 | 8u << 28;
}

/* queues */

static void schedule_dump(const bjs_dump_t *dump, uint64_t release) {
  int engine = dump->channel >> 3;
  channel_t *channel = &bench.channels[dump->channel];
  send_t *send;
  if (bench.send_count[engine] == SEND_QUEUE || channel->feed_count == FEED_QUEUE) {
    fail("channel %d: dump queue overflow", dump->channel);
    return;
  }
  send = &bench.sends[engine][(bench.send_head[engine] + bench.send_count[engine]++) % SEND_QUEUE];
  send->dump = *dump;
  send->release = release;
  channel->feed[(channel->feed_head + channel->feed_count++) % FEED_QUEUE] = *dump;
  channel->records_due++;
  if (!(dump->flags & BJS_FLAG_PARTIAL))
    channel->waiting[(channel->waiting_head + channel->waiting_count++) % FEED_QUEUE] = *dump;
}

static int outstanding(void) {
  for (int e = 0; e < ENGINES; e++)
    if (bench.send_count[e]) return 1;
  for (int c = 0; c < CHANNELS; c++) {
    channel_t *channel = &bench.channels[c];
    if (channel->feed_count || channel->waiting_count || channel->records_due) return 1;
  }
  return bench.expect_count || bench.bj_event_count || bench.bj_beats || bench.trk_beats || bench.trk_event_beats;
}

/* trials */

static void start_trial(int c, uint64_t release) {
  channel_t *channel = &bench.channels[c];
  bjs_channel_t *signal = &channel->signal;
  bjs_rng_t trial_rng;
  bjs_dump_t dump;
  double doppler, replica_freq, code_rate;
  uint64_t start_phase;
  uint32_t epoch, second;
  int trial = channel->trial;

  bjs_rng_seed(&trial_rng, ((uint64_t)(uint32_t)bench.seed << 20) + (uint64_t)trial * 7919 + bench.test);
  memset(signal, 0, sizeof(*signal));
  signal->channel = c;
  signal->cn0_dbhz = bench.cn0;
  signal->noise_sigma = 6.0;
  signal->signal_on = 1;
  signal->early_spacing = (uint32_t)floor(bench.spacing / 2 * 65536 + 0.5);
  signal->very_early_spacing = 0x8000;
  signal->sec_code = bench.sec_code;
  signal->polarity = (bench.polarity >> c) & 1;
  bjs_setup(signal, bjs_rng_next(&trial_rng));

  /* static receiver: Doppler within 4 kHz drifting up to 0.5 Hz/s, handed off within the set error */
  doppler = (bjs_rng_uniform(&trial_rng) - 0.5) * 8000.0;
  replica_freq = doppler - (2 * bjs_rng_uniform(&trial_rng) - 1) * bench.freq_error;
  signal->carr_freq = doppler / BJS_FS;
  signal->carr_freq_rate = (2 * bjs_rng_uniform(&trial_rng) - 1) * 0.5 / (BJS_FS * BJS_FS);
  signal->carr_error = bjs_rng_uniform(&trial_rng);
  if (bench.test == TEST_PULLOUT)
    signal->code_error = (trial & 1) ? -bench.start_error : bench.start_error;
  else
    signal->code_error = (2 * bjs_rng_uniform(&trial_rng) - 1) * bench.start_error;
  code_rate = BJS_CHIP_RATE / BJS_FS + replica_freq / BJS_FS / BJS_CARRIER_RATIO;
  start_phase = (bjs_rng_next(&trial_rng) % ((uint64_t)BJS_CODE_LENGTH << 32));

  /* a quarter of the trials start where the usual jump after dump 12 meets the secondary-code and count wraps */
  epoch = (uint32_t)(bjs_rng_next(&trial_rng) % BJS_SEC_PERIOD);
  second = (uint32_t)bjs_rng_next(&trial_rng) & 0xffff;
  if (trial % 4 == 1) {
    epoch = BJS_SEC_PERIOD - 12;
    second = 0xffff;
  }

  channel->dumps = channel->full_dumps = 0;
  channel->reach = -1;
  channel->left = 0;
  channel->jumps = channel->away = channel->requests = 0;
  channel->stopped = 0;
  bjs_start(signal, channel->next_start, epoch, second, start_phase, (uint32_t)floor(code_rate * TWO_POW_32 + 0.5),
            (uint32_t)(int32_t)floor(replica_freq / BJS_FS * TWO_POW_32 + 0.5), &dump);
  schedule_dump(&dump, release);
  channel->dumps = 1;
}

/* verification and lock as they stand once the last dump of a trial has been served */
static void tally_status(int c) {
  channel_t *channel = &bench.channels[c];
  if (!channel->tally) return;
  channel->tally = 0;
  if (channel->bj.verify == BJ_PASSED) bench.verify_passed++;
  if (channel->bj.verify == BJ_FAILED) bench.verify_failed++;
  if (channel->bj.timeout) bench.timeouts++;
  if ((bench.trk_status[c] >> 10) & 1) bench.code_locked++;
}

static void end_trial(int c) {
  channel_t *channel = &bench.channels[c];
  int reached = channel->reach >= 0 && channel->reach <= bench.dumps;
  int on_main = fabs(channel->signal.mid_code_error) < MAIN_PEAK;

  channel->stopped = 1;
  channel->next_start = channel->signal.index + RESTART_GAP;
  bench.done_trials++;
  bench.trial_jumps += channel->jumps;
  bench.away_jumps += channel->away;
  channel->tally = 1;

  if (bench.test == TEST_PULLOUT) {
    if (reached && on_main && !channel->left) {
      bench.reached++;
      if (channel->reach < 256) bench.arrival[channel->reach]++;
      if (channel->reach > bench.worst_arrival) bench.worst_arrival = channel->reach;
    } else {
      printf("bjstat: trial %d on channel %d from %+.2f chip: reached %d, left %d, ended at %+.3f chip, %d jumps, "
             "%d requests\n",
             channel->trial, c, (channel->trial & 1) ? -bench.start_error : bench.start_error, channel->reach,
             channel->left, channel->signal.mid_code_error, channel->jumps, channel->requests);
    }
    if (channel->left) bench.left_main++;
  } else {
    if (on_main) bench.ended_main++;
    bench.false_jumps += channel->jumps;
    bench.false_requests += channel->requests;
    if (channel->jumps || channel->requests)
      printf("bjstat: trial %d on channel %d: %d jumps, %d requests, ended at %+.3f chip\n", channel->trial, c,
             channel->jumps, channel->requests, channel->signal.mid_code_error);
  }

  channel->trial += CHANNELS;
  if (channel->trial < bench.trials)
    channel->need_start = 1;
  else
    channel->active = 0;
}

/* after each dump the model knows the true code error and whether a jump applied at its end */
static int account(int c, const bjs_dump_t *dump) {
  channel_t *channel = &bench.channels[c];
  double error = channel->signal.mid_code_error;
  int on_main = fabs(error) < MAIN_PEAK;

  if (!(dump->flags & BJS_FLAG_PARTIAL)) channel->full_dumps++;
  if (on_main && channel->reach < 0) channel->reach = channel->dumps;
  if (!on_main && channel->reach >= 0) channel->left = 1;
  if (channel->signal.applied_jump) {
    double after = channel->signal.code_error;

    /* the update of the requesting dump carries the jump to the end of the dump after it */
    if (channel->request_first != channel->previous_first)
      fail("channel %d: jump applied at %llu, but the request came from the dump at %llu, not the one at %llu", c,
           (unsigned long long)channel->signal.index, (unsigned long long)channel->request_first,
           (unsigned long long)channel->previous_first);
    channel->jumps++;
    if (channel->signal.epoch == BJS_SEC_PERIOD - 1 && channel->signal.applied_jump == BJS_JUMP_EARLY)
      bench.wrap_jumps++;
    if (fabs(after) > fabs(after + (channel->signal.applied_jump == BJS_JUMP_LATE ? 0.5 : -0.5))) channel->away++;
  }
  if (!(dump->flags & BJS_FLAG_PARTIAL)) channel->previous_first = dump->first_index;
  if (bench.test == TEST_PULLOUT) return channel->dumps >= bench.dumps;
  return channel->full_dumps >= bench.dumps;
}

static void round_start(uint64_t now) {
  uint64_t release = now + 1;
  int followers[CHANNELS] = {0};

  bench.round++;
  for (int slot = 0; slot < 8; slot++)
    for (int e = 0; e < ENGINES; e++) {
      int c = 8 * e + slot;
      channel_t *channel = &bench.channels[c];
      bjs_dump_t dump;
      if (!channel->active) continue;
      if (channel->need_start) {
        channel->need_start = 0;
        start_trial(c, release + slot);
        continue;
      }
      bjs_next(&channel->signal, &dump);
      channel->dumps++;
      schedule_dump(&dump, release + slot);
      if (account(c, &dump))
        end_trial(c);
      else if (channel->signal.applied_jump == BJS_JUMP_EARLY)
        followers[c] = 1;
    }

  /* a -0.5 chip jump leaves half a chip to the next epoch, so that partial dump follows within the round */
  for (int slot = 0; slot < 8; slot++)
    for (int e = 0; e < ENGINES; e++) {
      int c = 8 * e + slot;
      channel_t *channel = &bench.channels[c];
      bjs_dump_t dump;
      if (!followers[c]) continue;
      bjs_next(&channel->signal, &dump);
      channel->dumps++;
      schedule_dump(&dump, release + slot + 8 * (uint64_t)dump.length);
      if (account(c, &dump)) end_trial(c);
    }
}

/* dpi */

#ifdef __cplusplus
extern "C" {
#endif

void tb_option(const char *name, double value) {
  if (!strcmp(name, "cn0")) bench.cn0 = value;
  else if (!strcmp(name, "trials")) bench.trials = (int)value;
  else if (!strcmp(name, "dumps")) bench.dumps = (int)value;
  else if (!strcmp(name, "start")) bench.start_error = value;
  else if (!strcmp(name, "dll_bw")) bench.dll_bandwidth = value;
  else if (!strcmp(name, "pll_bw")) bench.pll_bandwidth = value;
  else if (!strcmp(name, "fll_bw")) bench.fll_bandwidth = value;
  else if (!strcmp(name, "spacing")) bench.spacing = value;
  else if (!strcmp(name, "freq")) bench.freq_error = value;
  else if (!strcmp(name, "threshold")) bench.threshold = (int)value;
  else if (!strcmp(name, "pass")) bench.pass = (int)value;
  else if (!strcmp(name, "window")) bench.window = (int)value;
  else if (!strcmp(name, "cn0_min")) bench.cn0_min = (int)value;
  else fail("unknown option %s", name);
}

void tb_defaults(void) {
  memset(&bench, 0, sizeof(bench));
  bench.trials = 400;
  bench.dumps = 200;
  bench.dll_bandwidth = 1.0;
  bench.pll_bandwidth = 12.0;
  bench.fll_bandwidth = 5.0;
  bench.spacing = 0.1;
  bench.freq_error = 20.0;
  /* ten side wins keep a false request below 1e-12 per 200-dump trial at 35 dB-Hz (model check), and eight
     qualifying dumps in 256 decisions pass a main-peak handoff at 35 dB-Hz with a 28 dB-Hz floor */
  bench.threshold = 10;
  bench.pass = 8;
  bench.window = 3;
  bench.cn0_min = 4;
  bench.cn0 = -1;
  bench.start_error = -1;
}

int tb_init(const char *test, int seed) {
  if (!strcmp(test, "model")) bench.test = TEST_MODEL;
  else if (!strcmp(test, "pullout")) bench.test = TEST_PULLOUT;
  else if (!strcmp(test, "falsejump")) bench.test = TEST_FALSEJUMP;
  else return 1;
  bench.seed = seed;
  bjs_rng_seed(&bench.rng, (uint64_t)(uint32_t)seed * 31 + (uint64_t)bench.test);
  printf("bjstat: test %s, seed %d\n", test, seed);

  if (bench.test == TEST_MODEL) {
    if (bjs_model_check() != 0) fail("the dump model failed its own checks");
    return 0;
  }

  if (bench.cn0 < 0) bench.cn0 = bench.test == TEST_PULLOUT ? 40.0 : 35.0;
  if (bench.start_error < 0) bench.start_error = bench.test == TEST_PULLOUT ? 0.5 : 0.05;
  bench.bj_cfg = (uint32_t)(bench.threshold & 0x1f) | (uint32_t)(bench.pass & 0xf) << 5 |
                 (uint32_t)(bench.window & 7) << 9 | (uint32_t)(bench.cn0_min & 0xf) << 12;
  bench.sec_code = random32() & 0x1ffffff;
  bench.polarity = random32();
  for (int c = 0; c < CHANNELS; c++) {
    channel_t *channel = &bench.channels[c];
    loop_words(channel->cfg);
    bj_reset(&channel->bj);
    channel->trial = c;
    channel->active = c < bench.trials;
    channel->need_start = 1;
    channel->next_start = (bjs_rng_next(&bench.rng) >> 24) + 1000000;
  }
  bench.cfg_changed = 1;
  bench.reset_cycles = 8;

  printf("bjstat: %.1f dB-Hz, %d trials, %d dumps each, start %s%.2f chip, handoff frequency error within %.0f Hz\n",
         bench.cn0, bench.trials, bench.dumps, bench.test == TEST_PULLOUT ? "+/-" : "within +/-", bench.start_error,
         bench.freq_error);
  printf("bjstat: CBOC(-) pilot, E-L spacing %.2f chip, VE and VL at 0.5 chip, 4 ms dumps, no secondary-code sync\n",
         bench.spacing);
  printf("bjstat: first-order DLL %.1f Hz (Gd %.3f per chip), third-order PLL %.1f Hz, FLL %.1f Hz\n",
         bench.dll_bandwidth, bjs_discriminator_gain(bench.spacing), bench.pll_bandwidth, bench.fll_bandwidth);
  printf("bjstat: CH_BJ %04x: threshold %d, pass %d, window %d, C/N0 floor %d dB-Hz\n", bench.bj_cfg,
         bench.threshold ? bench.threshold : 32, bench.pass ? bench.pass : 16, 32 << bench.window,
         20 + 2 * bench.cn0_min);
  return 0;
}

int tb_reset_request(void) { return bench.reset_cycles > 0; }

int tb_cycle(void) {
  if (bench.test == TEST_MODEL) return 1;
  if (bench.reset_cycles > 0) {
    bench.reset_cycles--;
    bench.last_activity = bench.cycle;
    return 0;
  }

  /* a decision that expected outputs has passed its cycle */
  if (bench.expect_count && bench.expects[bench.expect_head].cycle < bench.cycle) {
    expect_t *expect = &bench.expects[bench.expect_head];
    fail("channel %d: dm_bj outputs of cycle %llu were not checked", expect->channel,
         (unsigned long long)expect->cycle);
    bench.expect_head = (bench.expect_head + 1) % EXPECT_QUEUE;
    bench.expect_count--;
  }

  if (!outstanding()) {
    if (bench.cycle - bench.last_activity >= IDLE_CYCLES) {
      int active = 0;
      for (int c = 0; c < CHANNELS; c++) {
        channel_t *channel = &bench.channels[c];
        bench.checks++;
        if (bench.bj_status[c] != bj_status_word(&channel->bj))
          fail("channel %d: bj_status %04x, expected %04x", c, bench.bj_status[c], bj_status_word(&channel->bj));
        if (((bench.bj_verified >> c) & 1) != (uint32_t)bj_verified(&channel->bj, 1))
          fail("channel %d: bj_verified %u, expected %d", c, (bench.bj_verified >> c) & 1,
               bj_verified(&channel->bj, 1));
        active += channel->active;
        tally_status(c);
      }
      if (!active) return 1;
      round_start(bench.cycle);
      bench.last_activity = bench.cycle;
    }
  } else if (bench.cycle - bench.last_activity > STALL_CYCLES) {
    fail("no progress for %d cycles in round %d", STALL_CYCLES, bench.round);
    for (int c = 0; c < CHANNELS; c++) {
      channel_t *channel = &bench.channels[c];
      if (channel->feed_count || channel->waiting_count || channel->records_due)
        printf("waiting: channel %d: %d dumps not fed, %d updates and %d records missing\n", c, channel->feed_count,
               channel->waiting_count, channel->records_due);
    }
    return 1;
  }
  return 0;
}

int tb_dump(int engine, int *channel, svBitVecVal *sums, long long *first_index, int *length, long long *code_phase,
            int *epoch, int *second, int *jumps, int *slews, int *code_rate, int *carr_rate, int *flags) {
  send_t *send;
  const bjs_dump_t *dump;
  if (bench.reset_cycles > 0 || bench.send_count[engine] == 0) return 0;
  send = &bench.sends[engine][bench.send_head[engine]];
  if (send->release > bench.cycle) return 0;
  bench.send_head[engine] = (bench.send_head[engine] + 1) % SEND_QUEUE;
  bench.send_count[engine]--;
  dump = &send->dump;
  *channel = dump->channel;
  for (int i = 0; i < 12; i++) sums[i] = (svBitVecVal)dump->sums[i];
  *first_index = (long long)dump->first_index;
  *length = (int)dump->length;
  *code_phase = (long long)dump->code_phase;
  *epoch = (int)dump->epoch;
  *second = (int)dump->second;
  *jumps = (int)dump->jumps;
  *slews = (int)dump->slews;
  *code_rate = (int)dump->code_rate;
  *carr_rate = (int)dump->carr_rate;
  *flags = (int)dump->flags;
  bench.last_activity = bench.cycle;
  return 1;
}

int tb_cfg_changed(void) {
  int changed = bench.cfg_changed;
  bench.cfg_changed = 0;
  return changed;
}

int tb_cfg_word(int channel, int word) { return (int)bench.channels[channel].cfg[word]; }

int tb_bj_cfg(void) { return (int)bench.bj_cfg; }

void tb_sync(int *polarity, int *sec_code) {
  *polarity = (int)bench.polarity;
  *sec_code = (int)bench.sec_code;
}

void tb_observe(long long cycle, const svBitVecVal *trk_status, const svBitVecVal *bj_status, int bj_verified) {
  bench.cycle = (uint64_t)cycle;
  for (int c = 0; c < CHANNELS; c++) {
    bench.trk_status[c] = (uint16_t)(trk_status[c / 2] >> (16 * (c & 1)));
    bench.bj_status[c] = (uint16_t)(bj_status[c / 2] >> (16 * (c & 1)));
  }
  bench.bj_verified = (uint32_t)bj_verified;
}

void tb_update(int engine, int channel_index, int code_rate, int carr_rate, int jump, long long not_before) {
  channel_t *channel;
  bjs_dump_t *dump;
  bjs_update_t update;

  bench.last_activity = bench.cycle;
  bench.updates++;
  if (channel_index >= CHANNELS || (channel_index >> 3) != engine) {
    fail("update for channel %d on engine %d", channel_index, engine);
    return;
  }
  channel = &bench.channels[channel_index];
  if (channel->waiting_count == 0) {
    fail("channel %d: update without a full dump", channel_index);
    return;
  }
  dump = &channel->waiting[channel->waiting_head];
  channel->waiting_head = (channel->waiting_head + 1) % FEED_QUEUE;
  channel->waiting_count--;
  bench.checks++;
  if ((uint64_t)not_before != dump->first_index + dump->length + BJS_UPDATE_LEAD)
    fail("channel %d dump at %llu: not_before %llu, expected %llu", channel_index,
         (unsigned long long)dump->first_index, (unsigned long long)not_before,
         (unsigned long long)(dump->first_index + dump->length + BJS_UPDATE_LEAD));
  if (jump != channel->trk_jump)
    fail("channel %d dump at %llu: update carries jump %d, the pending request is %d", channel_index,
         (unsigned long long)dump->first_index, jump, channel->trk_jump);
  channel->trk_jump = BJS_JUMP_NONE;

  /* a stopped channel discards its pending update */
  if (channel->stopped) return;
  update.code_rate = (uint32_t)code_rate;
  update.carr_rate = (uint32_t)carr_rate;
  update.jump = jump;
  update.not_before = (uint64_t)not_before;
  bjs_update(&channel->signal, &update);
}

void tb_feed(int channel_index, int flags, const svBitVecVal *sums, long long first_index, int length, int epoch,
             int second, int jumps, int slews) {
  channel_t *channel;
  bjs_dump_t *sent;
  bj_result_t result;
  expect_t *expect;
  int same = 1;

  bench.last_activity = bench.cycle;
  bench.feeds++;
  if (channel_index >= CHANNELS) {
    fail("feed beat for channel %d", channel_index);
    return;
  }
  channel = &bench.channels[channel_index];
  if (channel->feed_count == 0) {
    fail("channel %d: feed beat without a dump", channel_index);
    return;
  }
  sent = &channel->feed[channel->feed_head];
  channel->feed_head = (channel->feed_head + 1) % FEED_QUEUE;
  channel->feed_count--;

  /* the feed carries the dump as the engine sent it */
  bench.checks++;
  for (int i = 0; i < 12; i++) same &= (int32_t)sums[i] == sent->sums[i];
  same &= (uint32_t)flags == sent->flags && (uint64_t)first_index == sent->first_index &&
          (uint32_t)length == sent->length && (uint32_t)epoch == sent->epoch && (uint32_t)second == sent->second &&
          (uint32_t)jumps == sent->jumps && (uint32_t)slews == sent->slews;
  if (!same)
    fail("channel %d: feed beat (first index %llu, flags %02x, jumps %d) differs from the dump at %llu", channel_index,
         (unsigned long long)first_index, flags, jumps, (unsigned long long)sent->first_index);

  if (channel->bj.verify == BJ_VERIFY && !channel->bj.frozen && !(sent->flags & BJS_FLAG_PARTIAL)) {
    bj_powers_t powers;
    bj_powers(sent->sums, &powers);
    bench.verify_decisions++;
    if ((bench.trk_status[channel_index] & 0x3ff) < 320 + 32 * (uint32_t)bench.cn0_min) bench.verify_low_cn0++;
    if (powers.p2 <= powers.ve2 || powers.p2 <= powers.vl2) bench.verify_side++;
  }
  bj_feed(&channel->bj, sent, channel_index, bench.bj_cfg, 1, 3, bench.trk_status[channel_index], 0, &result);

  if (result.decision) {
    bench.decisions++;
    const bj_powers_t *p = &result.powers;
    if ((p->ve2 > p->p2 && p->ve2 > p->vl2) || (p->vl2 > p->p2 && p->vl2 > p->ve2)) bench.side_wins++;
    if (result.early > bench.top_counter) bench.top_counter = result.early;
    if (result.late > bench.top_counter) bench.top_counter = result.late;
  }

  if (bench.expect_count == EXPECT_QUEUE) {
    fail("expectation queue overflow");
    return;
  }
  expect = &bench.expects[(bench.expect_head + bench.expect_count++) % EXPECT_QUEUE];
  expect->cycle = bench.cycle + BJ_LATENCY;
  expect->channel = channel_index;
  expect->request = result.request;
  expect->irq_fail = result.irq_fail;
  expect->status = bj_status_word(&channel->bj);
  expect->verified = bj_verified(&channel->bj, 1);
  if (sent->flags & BJS_FLAG_START) channel->passed = 0;
  if (result.event == BJ_EVT_PASSED) {
    channel->passed = 1;
    channel->passed_first = sent->first_index;
  }
  if (result.request) {
    channel->requests++;
    channel->request_first = sent->first_index;
  }
  if (result.event) {
    if (bench.bj_event_count == EXPECT_QUEUE) {
      fail("event queue overflow");
      return;
    }
    memcpy(bench.bj_events[(bench.bj_event_head + bench.bj_event_count++) % EXPECT_QUEUE], result.words,
           sizeof(result.words));
  }
}

void tb_bj_outputs(int valid, int channel_index, int dir, int irq_jump, int irq_fail) {
  expect_t *expect = NULL;

  /* the request goes to dm_trk, which sends it with the channel's next update */
  if (valid) {
    bench.bj_requests++;
    if (channel_index < CHANNELS) bench.channels[channel_index].trk_jump = dir;
  }

  if (bench.expect_count && bench.expects[bench.expect_head].cycle == bench.cycle) {
    expect = &bench.expects[bench.expect_head];
    bench.expect_head = (bench.expect_head + 1) % EXPECT_QUEUE;
    bench.expect_count--;
  }
  if (!expect) {
    if (valid || irq_jump || irq_fail)
      fail("dm_bj: bj_valid %d (channel %d, dir %d), irq_jump %d, irq_fail %d with no decision due", valid,
           channel_index, dir, irq_jump, irq_fail);
    return;
  }
  bench.checks++;
  if (valid != (expect->request != 0) || irq_jump != (expect->request != 0) || irq_fail != expect->irq_fail ||
      (valid && (channel_index != expect->channel || dir != expect->request)))
    fail("channel %d: dm_bj request %d (channel %d, dir %d, irq_jump %d, irq_fail %d), expected request %d, "
         "irq_fail %d",
         expect->channel, valid, channel_index, dir, irq_jump, irq_fail, expect->request, expect->irq_fail);
  if (bench.bj_status[expect->channel] != expect->status)
    fail("channel %d: bj_status %04x after the decision, expected %04x", expect->channel,
         bench.bj_status[expect->channel], expect->status);
  if ((int)((bench.bj_verified >> expect->channel) & 1) != expect->verified)
    fail("channel %d: bj_verified %u after the decision, expected %d", expect->channel,
         (bench.bj_verified >> expect->channel) & 1, expect->verified);
}

void tb_bj_event_beat(long long data, int last) {
  bench.last_activity = bench.cycle;
  if (bench.bj_beats < BJ_EVENT_WORDS) bench.bj_record[bench.bj_beats] = (uint64_t)data;
  bench.bj_beats++;
  if (last != (bench.bj_beats == BJ_EVENT_WORDS)) fail("dm_bj event beat %d: last is %d", bench.bj_beats - 1, last);
  if (!last && bench.bj_beats < BJ_EVENT_WORDS) return;
  bench.bj_event_records++;
  if (bench.bj_event_count == 0) {
    fail("dm_bj event record %016llx not expected", (unsigned long long)bench.bj_record[0]);
  } else {
    const uint64_t *expected = bench.bj_events[bench.bj_event_head];
    bench.checks++;
    for (int w = 0; w < BJ_EVENT_WORDS; w++)
      if (bench.bj_record[w] != expected[w]) {
        fail("dm_bj event (code %02x, channel %d) word %d is %016llx, expected %016llx",
             (int)((expected[0] >> 16) & 0xff), (int)((expected[0] >> 24) & 0xff), w,
             (unsigned long long)bench.bj_record[w], (unsigned long long)expected[w]);
        break;
      }
    bench.bj_event_head = (bench.bj_event_head + 1) % EXPECT_QUEUE;
    bench.bj_event_count--;
  }
  bench.bj_beats = 0;
}

void tb_record_beat(long long data, int last) {
  bench.last_activity = bench.cycle;
  if (bench.trk_beats < 16) bench.trk_record[bench.trk_beats] = (uint64_t)data;
  bench.trk_beats++;
  if (last != (bench.trk_beats == 16)) fail("dump record beat %d: last is %d", bench.trk_beats - 1, last);
  if (!last && bench.trk_beats < 16) return;
  {
    int c = (int)((bench.trk_record[0] >> 16) & 0xff);
    bench.records++;
    if (c >= CHANNELS || bench.channels[c].records_due == 0)
      fail("dump record for channel %d not expected", c);
    else
      bench.channels[c].records_due--;
  }
  bench.trk_beats = 0;
}

void tb_event_beat(long long data, int last) {
  bench.last_activity = bench.cycle;
  if (bench.trk_event_beats < 8) bench.trk_event[bench.trk_event_beats] = (uint64_t)data;
  bench.trk_event_beats++;
  if (last != (bench.trk_event_beats == 8)) fail("loop event beat %d: last is %d", bench.trk_event_beats - 1, last);
  if (!last && bench.trk_event_beats < 8) return;

  /* code lock needs the verification passed by a dump before the one that gains it */
  if (((bench.trk_event[0] >> 16) & 0xff) == 0x10) {
    int c = (int)((bench.trk_event[0] >> 24) & 0xff);
    bench.trk_lock_events++;
    bench.checks++;
    if (c >= CHANNELS || !bench.channels[c].passed || bench.channels[c].passed_first >= bench.trk_event[5])
      fail("channel %d: code lock gained by the dump at %llu before the handoff verification passed", c,
           (unsigned long long)bench.trk_event[5]);
  }
  bench.trk_event_beats = 0;
}

void tb_overrun(int dump_mask, int event_mask) {
  if (dump_mask) fail("dm_trk dropped a dump (engines %x)", dump_mask);
  if (event_mask) fail("dm_trk dropped an engine event (engines %x)", event_mask);
}

int tb_finish(void) {
  if (bench.test == TEST_MODEL) return bench.errors == 0;

  if (bench.done_trials != bench.trials) fail("%d of %d trials ran", bench.done_trials, bench.trials);
  printf("bjstat: %d rounds, %d feed beats, %d updates, %d dump records, %d requests, %d dm_bj event records, "
         "%d comparisons\n",
         bench.round, bench.feeds, bench.updates, bench.records, bench.bj_requests, bench.bj_event_records,
         bench.checks);
  printf("bjstat: handoff verification passed on %d and failed on %d of %d trials, %d requests timed out, "
         "code lock at the end on %d\n",
         bench.verify_passed, bench.verify_failed, bench.done_trials, bench.timeouts, bench.code_locked);
  printf("bjstat: %d code-lock events, each after the handoff verification passed\n", bench.trk_lock_events);
  printf("bjstat: of %d decisions under verification, %d had the loop C/N0 below the floor and %d a side tap at or "
         "above the prompt\n",
         bench.verify_decisions, bench.verify_low_cn0, bench.verify_side);

  if (bench.test == TEST_PULLOUT) {
    double share = bench.done_trials ? 100.0 * bench.reached / bench.done_trials : 0.0;
    int median = -1, count = 0;
    for (int k = 0; k < 256 && median < 0; k++)
      if ((count += bench.arrival[k]) * 2 >= bench.reached && bench.reached) median = k;
    printf("bjstat_pullout: %.0f dB-Hz, %d trials (%d from +%.2f chip, %d from -%.2f chip): %d reached the main peak "
           "within %d dumps and stayed, %.2f%% (target at least 98%%)\n",
           bench.cn0, bench.done_trials, (bench.done_trials + 1) / 2, bench.start_error, bench.done_trials / 2,
           bench.start_error, bench.reached, bench.dumps, share);
    printf("bjstat_pullout: arrival dump median %d, worst %d; %d jumps in all, %d of them away from the main peak; "
           "%d trials left the main peak after reaching it\n",
           median, bench.worst_arrival, bench.trial_jumps, bench.away_jumps, bench.left_main);
    printf("bjstat_pullout: %d jumps of -0.5 chip crossed back over the secondary-code boundary\n", bench.wrap_jumps);
    if (share < 98.0) fail("%.2f%% of trials reached the main peak within %d dumps, target at least 98%%", share,
                           bench.dumps);
  } else {
    printf("bjstat_falsejump: %.0f dB-Hz, %d trials started on the main peak, %d full dumps each: %d false jumps "
           "(target at most 1), %d requests, %d trials ended on the main peak\n",
           bench.cn0, bench.done_trials, bench.dumps, bench.false_jumps, bench.false_requests, bench.ended_main);
    printf("bjstat_falsejump: a side tap won %d of %d decisions, and the highest counter reached %u of the threshold "
           "%d\n",
           bench.side_wins, bench.decisions, bench.top_counter, bench.threshold ? bench.threshold : 32);
    if (bench.false_jumps > 1) fail("%d false jumps in %d trials, target at most 1", bench.false_jumps,
                                    bench.done_trials);
  }
  printf("bjstat: %d errors\n", bench.errors);
  return bench.errors == 0;
}

const char *tb_reason(void) { return bench.reason; }

#ifdef __cplusplus
}
#endif
