#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#include "../../model/trk_loop.h"
#include "../../tests/cases/trk_jitter_theory.h"
#include "trk_signal.h"

#define CHANNELS 32
#define ENGINES 4
#define QUEUE 8
#define SEND_QUEUE 256
#define EVENT_QUEUE 64
#define REQUEST_QUEUE 64
#define IDLE_CYCLES 64
#define STALL_CYCLES 20000
#define ROUND_LIMIT_CYCLES 100000
#define SPEC_BOUND_CYCLES 13248
#define FEED_GAP 16

#define NOMINAL_CODE_RATE 78110891u
#define JITTER_SETTLE 300
#define JITTER_BLOCK 250
#define JITTER_ROUNDS 2000
#define JITTER_BLOCKS 16

enum { TEST_EXACT = 1, TEST_PULLIN, TEST_WORST, TEST_JITTER, TEST_S4, TEST_COH, TEST_COH_GPS, TEST_CN0, TEST_RESTART };

typedef struct {
  trk_dump_t dump;
  int partial;
  int evaluated;
  int record_seen;
  int update_seen;
  int feed_seen;
  int stale;
  int withheld;
  trk_result_t result;
} entry_t;

typedef struct {
  int code;
  uint64_t words[TRK_EVENT_WORDS];
} event_t;

typedef struct {
  entry_t entries[QUEUE];
  int head;
  int count;
  trk_loop_t model;
  uint32_t cfg[TRK_CFG_WORDS];
  int break_next;
  int rearm_next;
  event_t events[EVENT_QUEUE];
  int event_head;
  int event_count;

  uint64_t next_index;
  uint32_t next_epoch;
  uint32_t next_second;
  int gps;
  int started;
  int stale;
  int arrival_stale;
  int tag;
  int live_tag;

  signal_channel_t signal;
  int active;
  int case_index;
  int stage;
  int stage_at;
  int true_polarity;
  double error_sum;
  int error_count;
  double last_cn0;
  double cn0_sum;
  int cn0_count;
  int full_dumps;
  int code_lock_at;
  int phase_lock_at;
  int code_loss_at;
  int phase_loss_at;
  double worst_code_error;
  double worst_freq_error;
  double block_sum[JITTER_BLOCKS];
  double block_square[JITTER_BLOCKS];
  int blocks;
  int block_samples;
} channel_t;

typedef struct {
  trk_dump_t dump;
  uint64_t release;
  int drop;
  int run;
} send_t;

typedef struct {
  int channel;
  int code;
  uint64_t index;
  uint64_t release;
} engine_event_t;

typedef struct {
  int kind;
  int channel;
  int dir;
  uint64_t release;
} request_t;

static struct {
  int test;
  signal_rng_t rng;
  uint64_t cycle;
  int errors;
  char reason[256];

  channel_t channels[CHANNELS];
  int sync_done[CHANNELS];
  int sync_polarity[CHANNELS];
  int verified[CHANNELS];
  signal_rng_t verify_rng;
  int verify_held;
  uint32_t sec_code;
  int cfg_changed;

  send_t sends[ENGINES][SEND_QUEUE];
  int send_head[ENGINES];
  int send_count[ENGINES];
  int expected_dump_drops[ENGINES];
  int seen_dump_drops[ENGINES];

  engine_event_t injects[ENGINES][EVENT_QUEUE];
  int inject_head[ENGINES];
  int inject_count[ENGINES];
  engine_event_t expected_engine[ENGINES][EVENT_QUEUE];
  int expected_engine_head[ENGINES];
  int expected_engine_count[ENGINES];
  int seen_event_drops[ENGINES];

  request_t requests[REQUEST_QUEUE];
  int request_count;
  request_t restarts[REQUEST_QUEUE];
  int restart_count;
  int restart_on_feed;
  uint64_t rec_block_until;
  int stale_records;
  int withheld_records;
  int ignored_requests;
  int hold_active;
  int hold_channel;
  int hold_dir;

  uint64_t record[TRK_RECORD_WORDS];
  int record_beats;
  uint64_t event[TRK_EVENT_WORDS];
  int event_beats;

  uint32_t status[CHANNELS];
  int rec_ready_percent;
  int evt_ready_percent;
  int evt_hold_low;

  int reset_cycles;
  int reset_dump_pending;

  uint64_t last_activity;
  uint64_t last_dump_cycle;
  uint64_t last_update_cycle;
  uint64_t round_start;
  int quiet;
  int round;
  int phase;
  int phase_round;
  int update_order[64];
  int update_order_count;

  uint64_t last_feed;
  uint64_t feed_gap;
  int feed_armed;
  int feeds_seen;

  uint64_t worst_latency;
  uint64_t worst_latency_partial;
  int records_seen;
  int updates_seen;
  int events_seen;
  int lock_events_seen;
  int checks;
  int directed_done[8];
  int word_errors[2][TRK_RECORD_WORDS];
  int update_errors;
  int stalls;
} bench;

/* messages */

static int printed[4];

static void report(int kind, const char *format, va_list args) {
  char text[512];
  vsnprintf(text, sizeof(text), format, args);
  if (bench.errors == 0) snprintf(bench.reason, sizeof(bench.reason), "%s", text);
  if (printed[kind]++ < 10 || getenv("TRK_TRACE")) printf("error: cycle %llu: %s\n", (unsigned long long)bench.cycle, text);
  bench.errors++;
}

static void fail(const char *format, ...) {
  va_list args;
  va_start(args, format);
  report(0, format, args);
  va_end(args);
}

static void fail_kind(int kind, const char *format, ...) {
  va_list args;
  va_start(args, format);
  report(kind, format, args);
  va_end(args);
}

static uint32_t random32(void) { return (uint32_t)signal_rng_next(&bench.rng); }
static uint64_t random64(void) { return signal_rng_next(&bench.rng); }
static int chance(int percent) { return (int)(random32() % 100) < percent; }
static int below(int limit) { return (int)(random32() % (uint32_t)limit); }

/* coefficient words */

static uint32_t coefficient(double value) {
  for (int exponent = 0; exponent < 32; exponent++) {
    double mantissa = floor(value * pow(2.0, 16 - exponent) + 0.5);
    if (mantissa < 65536.0) return (uint32_t)mantissa | (uint32_t)exponent << 16;
  }
  return 0xffffu | 31u << 16;
}

typedef struct {
  double dll_bandwidth;
  double pll_bandwidth;
  double fll_bandwidth;
  double discriminator_gain;
  double update_seconds;
  int dll_second;
  int pll_third;
} loop_design_t;

static void design_loops(uint32_t cfg[TRK_CFG_WORDS], const loop_design_t *design) {
  double c = 4294967296.0 / SIGNAL_FS;
  double scale = 8589934592.0 / (design->discriminator_gain * SIGNAL_FS);
  double tu = design->update_seconds;

  if (design->dll_second) {
    double w0 = design->dll_bandwidth / 0.53;
    cfg[TRK_CFG_DLL_K1] = coefficient(2 * sqrt(2.0) * w0 * scale);
    cfg[TRK_CFG_DLL_K2] = coefficient(w0 * w0 * tu * scale);
  } else {
    cfg[TRK_CFG_DLL_K1] = coefficient(4 * design->dll_bandwidth * scale);
    cfg[TRK_CFG_DLL_K2] = 0;
  }
  if (design->pll_third) {
    double w0 = design->pll_bandwidth / 0.7845;
    cfg[TRK_CFG_PLL_K1] = coefficient(2.4 * w0 * c);
    cfg[TRK_CFG_PLL_K2] = coefficient(1.1 * w0 * w0 * tu * c);
    cfg[TRK_CFG_PLL_K3] = coefficient(w0 * w0 * w0 * tu * tu * c);
  } else {
    double w0 = design->pll_bandwidth / 0.53;
    cfg[TRK_CFG_PLL_K1] = coefficient(1.414 * w0 * c);
    cfg[TRK_CFG_PLL_K2] = coefficient(w0 * w0 * tu * c);
    cfg[TRK_CFG_PLL_K3] = 0;
  }
  cfg[TRK_CFG_FLL_K1] = coefficient(4 * design->fll_bandwidth * c);
}

static uint32_t ctrl_word(int dll_second, int pll_third, int coh, int override, int coast, int pll_only, int avg,
                          int fll_threshold, int fll_count) {
  return (uint32_t)(dll_second | pll_third << 1 | coh << 2 | override << 4 | coast << 5 | pll_only << 6 |
                    avg << 8 | (fll_threshold & 0xff) << 16 | (fll_count & 0xf) << 24);
}

static uint32_t lock_word(int cn0_lock, int code_on, int code_off, int phase_lock, int phase_on, int phase_off) {
  return (uint32_t)(cn0_lock & 0xff) | (uint32_t)(code_on & 0xf) << 8 | (uint32_t)(code_off & 0xf) << 12 |
         (uint32_t)(phase_lock & 0xff) << 16 | (uint32_t)(phase_on & 0xf) << 24 | (uint32_t)(phase_off & 0xf) << 28;
}

/* scoreboard */

static trk_sync_t channel_sync(int channel) {
  trk_sync_t sync;
  sync.done = bench.sync_done[channel];
  sync.polarity = bench.sync_polarity[channel];
  sync.sec_code = bench.sec_code;
  return sync;
}

static void push_event(channel_t *channel, int code, const uint64_t *words) {
  event_t *event;
  if (channel->event_count == EVENT_QUEUE) {
    fail("expected event queue overflow");
    return;
  }
  event = &channel->events[(channel->event_head + channel->event_count++) % EVENT_QUEUE];
  event->code = code;
  memcpy(event->words, words, sizeof(event->words));
}

static void note_lock_event(int channel_index, int code);

static void evaluate(int channel_index, int position) {
  channel_t *channel = &bench.channels[channel_index];
  entry_t *entry = &channel->entries[(channel->head + position) % QUEUE];
  if (entry->evaluated) return;
  for (int i = 0; i < position; i++) evaluate(channel_index, i);

  if (channel->break_next) {
    trk_loop_overrun(&channel->model);
    channel->break_next = 0;
  }
  if (entry->partial || entry->stale) {
    trk_loop_partial(&channel->model, &entry->dump);
  } else {
    trk_sync_t sync = channel_sync(channel_index);
    int state_before = channel->model.code_state;
    int counter_before = channel->model.code_counter;
    if (getenv("TRK_TRACE"))
      printf("trace: cycle %llu channel %d run flags %02x status %04x lock %08x ctrl %08x\n",
             (unsigned long long)bench.cycle, channel_index, entry->dump.flags, channel->model.status,
             channel->cfg[TRK_CFG_LOCK], channel->cfg[TRK_CFG_CTRL]);
    trk_loop_verify(&channel->model, bench.verified[channel_index]);
    trk_loop_run(&channel->model, &entry->dump, channel->cfg, &sync, &entry->result);
    if (!bench.verified[channel_index] && state_before != TRK_LOCKED && counter_before > 0 &&
        channel->model.code_counter == counter_before && !((entry->result.words[3] >> 48) & 1))
      bench.verify_held++;
    for (int i = 0; i < entry->result.events; i++) {
      uint64_t words[TRK_EVENT_WORDS];
      trk_event_record(&entry->dump, &entry->result, entry->result.event_code[i], words);
      push_event(channel, entry->result.event_code[i], words);
      if (getenv("TRK_TRACE"))
        printf("trace: cycle %llu channel %d expects event %02x w14 %016llx\n", (unsigned long long)bench.cycle,
               channel_index, entry->result.event_code[i], (unsigned long long)entry->result.words[3]);
    }
    if (channel->rearm_next) {
      trk_loop_bump(&channel->model, channel->rearm_next);
      channel->rearm_next = 0;
    }
  }
  entry->evaluated = 1;
}

static void retire(channel_t *channel) {
  while (channel->count > 0) {
    entry_t *entry = &channel->entries[channel->head];
    if (!entry->record_seen || (!entry->partial && !entry->stale && !entry->withheld && !entry->update_seen)) break;
    if (!entry->feed_seen && !entry->stale)
      fail("channel %d: dump at %llu left without a feed beat", entry->dump.channel,
           (unsigned long long)entry->dump.first_index);
    channel->head = (channel->head + 1) % QUEUE;
    channel->count--;
  }
}

static void expect_dump(const trk_dump_t *dump, int run) {
  channel_t *channel = &bench.channels[dump->channel];
  entry_t *entry;
  if (channel->count == QUEUE) {
    fail("channel %d: scoreboard queue overflow", dump->channel);
    return;
  }
  entry = &channel->entries[(channel->head + channel->count++) % QUEUE];
  memset(entry, 0, sizeof(*entry));
  entry->dump = *dump;
  entry->partial = (dump->flags & TRK_FLAG_PARTIAL) != 0;

  /* a dump of another run, or one that arrives after a restart and before the
     START dump of the new run, belongs to an old run */
  if (run != channel->tag) {
    entry->stale = 1;
  } else if (dump->flags & TRK_FLAG_START) {
    channel->arrival_stale = 0;
  } else {
    entry->stale = channel->arrival_stale;
  }
}

static void schedule_dump(const trk_dump_t *dump, uint64_t release, int drop) {
  int engine = dump->channel >> 3;
  send_t *send;
  if (bench.send_count[engine] == SEND_QUEUE) {
    fail("send queue overflow");
    return;
  }
  send = &bench.sends[engine][(bench.send_head[engine] + bench.send_count[engine]++) % SEND_QUEUE];
  send->dump = *dump;
  send->release = release;
  send->drop = drop;
  send->run = -1;
}

/* a dump of a given run, instead of the run the channel is in when it arrives */
static void schedule_dump_run(const trk_dump_t *dump, uint64_t release, int run) {
  int engine = dump->channel >> 3;
  schedule_dump(dump, release, 0);
  bench.sends[engine][(bench.send_head[engine] + bench.send_count[engine] - 1) % SEND_QUEUE].run = run;
}

static void schedule_request(int kind, int channel, int dir, uint64_t release) {
  if (bench.request_count == REQUEST_QUEUE) return;
  bench.requests[bench.request_count].kind = kind;
  bench.requests[bench.request_count].channel = channel;
  bench.requests[bench.request_count].dir = dir;
  bench.requests[bench.request_count].release = release;
  bench.request_count++;
}

static void schedule_engine_event(int channel, int code, uint64_t index, uint64_t release) {
  int engine = channel >> 3;
  engine_event_t *event;
  if (bench.inject_count[engine] == EVENT_QUEUE) return;
  event = &bench.injects[engine][(bench.inject_head[engine] + bench.inject_count[engine]++) % EVENT_QUEUE];
  event->channel = channel;
  event->code = code;
  event->index = index;
  event->release = release;
}

static void schedule_restart(int channel, uint64_t release) {
  if (bench.restart_count == REQUEST_QUEUE) return;
  bench.restarts[bench.restart_count].kind = 0;
  bench.restarts[bench.restart_count].channel = channel;
  bench.restarts[bench.restart_count].dir = 0;
  bench.restarts[bench.restart_count].release = release;
  bench.restart_count++;
}

/* The pulse reaches dm_trk in the next cycle. Dumps still waiting become
   stale, and a full run in service keeps its record but withholds its update,
   with the jump cleared because it is read when the run ends. */
static void restart_channel(int channel_index) {
  channel_t *channel = &bench.channels[channel_index];
  for (int i = 0; i < channel->count; i++) {
    entry_t *entry = &channel->entries[(channel->head + i) % QUEUE];
    if (entry->record_seen) continue;
    if (!entry->feed_seen) {
      entry->stale = 1;
    } else if (!entry->partial && !entry->stale && !entry->update_seen) {
      int first_event = channel->event_count;
      evaluate(channel_index, i);
      entry->withheld = 1;
      entry->result.update.jump = 0;
      entry->result.words[3] &= ~(3ull << 51);
      entry->result.words[3] |= 1ull << 54;
      for (int k = first_event; k < channel->event_count; k++)
        channel->events[(channel->event_head + k) % EVENT_QUEUE].words[2] = entry->result.words[3];
    }
  }
  trk_loop_restart(&channel->model);
  channel->stale = 1;
  channel->arrival_stale = 1;
  channel->tag = (channel->tag + 1) & 15;
}

static void check_update(int engine, int channel_index, uint32_t code_rate, uint32_t carr_rate, int jump,
                         uint64_t not_before) {
  channel_t *channel;
  int position = -1;
  entry_t *entry;

  bench.updates_seen++;
  bench.last_update_cycle = bench.cycle;
  if (bench.update_order_count < 64) bench.update_order[bench.update_order_count++] = channel_index;
  if (channel_index >= CHANNELS || (channel_index >> 3) != engine) {
    fail("update for channel %d on engine %d", channel_index, engine);
    return;
  }
  channel = &bench.channels[channel_index];
  for (int i = 0; i < channel->count; i++) {
    entry_t *candidate = &channel->entries[(channel->head + i) % QUEUE];
    if (!candidate->partial && !candidate->stale && !candidate->withheld && !candidate->update_seen) {
      position = i;
      break;
    }
  }
  if (position < 0) {
    fail("channel %d: update without a waiting full dump", channel_index);
    return;
  }
  evaluate(channel_index, position);
  entry = &channel->entries[(channel->head + position) % QUEUE];
  entry->update_seen = 1;
  bench.checks++;
  if (entry->result.update.code_rate != code_rate || entry->result.update.carr_rate != carr_rate ||
      entry->result.update.jump != jump || entry->result.update.not_before != not_before) {
    bench.update_errors++;
    fail_kind(3, "channel %d dump at %llu: update code %08x carr %08x jump %d not_before %llu, expected %08x %08x %d %llu",
         channel_index, (unsigned long long)entry->dump.first_index, code_rate, carr_rate, jump,
         (unsigned long long)not_before, entry->result.update.code_rate, entry->result.update.carr_rate,
         entry->result.update.jump, (unsigned long long)entry->result.update.not_before);
  }

  if (bench.hold_active && bench.hold_channel == channel_index) bench.hold_active = 0;

  if (bench.channels[channel_index].active) {
    trk_update_t seen;
    seen.code_rate = code_rate;
    seen.carr_rate = carr_rate;
    seen.jump = jump;
    seen.not_before = not_before;
    signal_update(&channel->signal, &seen);
  }
  retire(channel);
}

static void check_record(const uint64_t *words) {
  int channel_index = (int)((words[0] >> 16) & 0xff);
  channel_t *channel;
  int position = -1;
  entry_t *entry;
  uint64_t expected[TRK_RECORD_WORDS];

  bench.records_seen++;
  if (channel_index >= CHANNELS) {
    fail("record for channel %d", channel_index);
    return;
  }
  channel = &bench.channels[channel_index];
  for (int i = 0; i < channel->count; i++) {
    entry_t *candidate = &channel->entries[(channel->head + i) % QUEUE];
    if (!candidate->record_seen) {
      position = i;
      break;
    }
  }
  if (position < 0) {
    fail("channel %d: record for first index %llu without a waiting dump", channel_index,
         (unsigned long long)words[1]);
    return;
  }
  entry = &channel->entries[(channel->head + position) % QUEUE];
  if (entry->dump.first_index != words[1]) {
    fail("channel %d: record for first index %llu, expected the dump at %llu next", channel_index,
         (unsigned long long)words[1], (unsigned long long)entry->dump.first_index);
    return;
  }
  evaluate(channel_index, position);
  entry->record_seen = 1;
  if (!entry->partial) channel->last_cn0 = (double)(words[14] & 0x3ff) / 16.0;
  trk_dump_record(&entry->dump, entry->partial || entry->stale ? NULL : &entry->result, expected);
  if (entry->stale) bench.stale_records++;
  if (entry->withheld) bench.withheld_records++;
  bench.checks++;
  {
    char text[400];
    int length = 0;
    for (int w = 0; w < TRK_RECORD_WORDS && length < 300; w++)
      if (words[w] != expected[w])
        length += snprintf(text + length, sizeof(text) - (size_t)length, " w%d %016llx/%016llx", w,
                           (unsigned long long)words[w], (unsigned long long)expected[w]);
    for (int w = 0; w < TRK_RECORD_WORDS; w++)
      if (words[w] != expected[w]) bench.word_errors[entry->partial][w]++;
    if (length)
      fail_kind(entry->partial ? 1 : 2, "channel %d dump at %llu (flags %02x) record, seen/expected:%s", channel_index,
           (unsigned long long)entry->dump.first_index, entry->dump.flags, text);
  }
  retire(channel);
}

static void check_event(const uint64_t *words) {
  int code = (int)((words[0] >> 16) & 0xff);
  int channel_index = (int)((words[0] >> 24) & 0xff);
  bench.events_seen++;
  if (getenv("TRK_TRACE"))
    printf("trace: cycle %llu event %02x channel %d\n", (unsigned long long)bench.cycle, code, channel_index);
  if (channel_index >= CHANNELS) {
    fail("event for channel %d", channel_index);
    return;
  }
  if (code >= TRK_EVT_CODE_LOCK && code <= TRK_EVT_PHASE_UNLOCK) {
    channel_t *channel = &bench.channels[channel_index];
    event_t *event;
    for (int i = 0; i < channel->count && channel->event_count == 0; i++) {
      entry_t *entry = &channel->entries[(channel->head + i) % QUEUE];
      if (!entry->evaluated) evaluate(channel_index, i);
    }
    if (channel->event_count == 0) {
      fail("channel %d: lock event %02x not expected", channel_index, code);
      return;
    }
    event = &channel->events[channel->event_head];
    channel->event_head = (channel->event_head + 1) % EVENT_QUEUE;
    channel->event_count--;
    bench.checks++;
    bench.lock_events_seen++;
    for (int w = 0; w < TRK_EVENT_WORDS; w++)
      if (words[w] != event->words[w]) {
        fail("channel %d: lock event word %d is %016llx, expected %016llx (code %02x)", channel_index, w,
             (unsigned long long)words[w], (unsigned long long)event->words[w], event->code);
        break;
      }
    note_lock_event(channel_index, code);
  } else {
    int engine = channel_index >> 3;
    engine_event_t *event;
    if (bench.expected_engine_count[engine] == 0) {
      fail("engine event %02x for channel %d not expected", code, channel_index);
      return;
    }
    event = &bench.expected_engine[engine][bench.expected_engine_head[engine]];
    bench.expected_engine_head[engine] = (bench.expected_engine_head[engine] + 1) % EVENT_QUEUE;
    bench.expected_engine_count[engine]--;
    bench.checks++;
    if (words[0] != (4 | (uint64_t)event->code << 16 | (uint64_t)event->channel << 24) || words[1] != event->index ||
        words[2] || words[3] || words[4] || words[5] || words[6] || words[7])
      fail("engine event: words %016llx %016llx, expected code %02x channel %d index %llu",
           (unsigned long long)words[0], (unsigned long long)words[1], event->code, event->channel,
           (unsigned long long)event->index);
  }
}

static int outstanding(void) {
  for (int c = 0; c < CHANNELS; c++)
    if (bench.channels[c].count || bench.channels[c].event_count) return 1;
  for (int e = 0; e < ENGINES; e++)
    if (bench.send_count[e] || bench.inject_count[e]) return 1;
  if (bench.request_count || bench.record_beats || bench.event_beats || bench.hold_active) return 1;
  if (bench.restart_count || bench.restart_on_feed || bench.cycle < bench.rec_block_until) return 1;
  if (bench.evt_hold_low) return 1;
  for (int e = 0; e < ENGINES; e++)
    if (bench.expected_engine_count[e] > bench.seen_event_drops[e]) return 1;
  if (bench.reset_cycles || bench.reset_dump_pending) return 1;
  return 0;
}

static void check_quiet(void) {
  for (int e = 0; e < ENGINES; e++) {
    if (bench.seen_dump_drops[e] != bench.expected_dump_drops[e])
      fail("engine %d: %d dump overruns, expected %d", e, bench.seen_dump_drops[e], bench.expected_dump_drops[e]);
    bench.seen_dump_drops[e] = bench.expected_dump_drops[e] = 0;
    if (bench.seen_event_drops[e] != bench.expected_engine_count[e])
      fail("engine %d: %d event overruns, %d engine events missing", e, bench.seen_event_drops[e],
           bench.expected_engine_count[e]);
    bench.seen_event_drops[e] = 0;
    bench.expected_engine_count[e] = 0;
  }
  for (int c = 0; c < CHANNELS; c++) {
    uint16_t expected = trk_loop_status(&bench.channels[c].model);
    bench.checks++;
    if (bench.status[c] != expected) fail("channel %d: status %04x, expected %04x", c, bench.status[c], expected);
  }
}

static void reset_bench_state(void) {
  for (int c = 0; c < CHANNELS; c++) {
    channel_t *channel = &bench.channels[c];
    trk_loop_reset(&channel->model);
    channel->count = 0;
    channel->head = 0;
    channel->event_count = 0;
    channel->event_head = 0;
    channel->break_next = 0;
    channel->rearm_next = 0;
  }
  for (int e = 0; e < ENGINES; e++) {
    bench.expected_engine_count[e] = 0;
    bench.seen_event_drops[e] = 0;
    bench.seen_dump_drops[e] = 0;
    bench.expected_dump_drops[e] = 0;
  }
  bench.record_beats = 0;
  bench.event_beats = 0;
  bench.hold_active = 0;
}

/* random stimulus */

static void random_cfg(int c) {
  channel_t *channel = &bench.channels[c];
  for (int w = 1; w <= 6; w++) channel->cfg[w] = (random32() & 0xffff) | (uint32_t)below(32) << 16;
  if (chance(50))
    for (int w = 1; w <= 6; w++) channel->cfg[w] = (random32() & 0xffff) | (uint32_t)below(8) << 16;
  channel->cfg[TRK_CFG_CTRL] = random32() & 0x0fff07ff;
  if (!chance(15)) channel->cfg[TRK_CFG_CTRL] &= ~(1u << 4);
  channel->cfg[TRK_CFG_LOCK] = random32();
  if (chance(50)) channel->cfg[TRK_CFG_LOCK] = (channel->cfg[TRK_CFG_LOCK] & 0xff00ff00u) | (uint32_t)below(120) |
                                              (uint32_t)below(200) << 16;
  channel->cfg[TRK_CFG_OVR_CODE] = random32();
  channel->cfg[TRK_CFG_OVR_CARR] = random32();
  bench.cfg_changed = 1;
}

static int32_t random_sum(int exponent) {
  int64_t span = (int64_t)1 << exponent;
  int pick = below(40);
  if (pick == 0) return (int32_t)0x80000000u;
  if (pick == 1) return 0x7fffffff;
  if (pick == 2) return 0;
  if (pick == 3) return -1;
  return (int32_t)((int64_t)(random64() % (uint64_t)(2 * span)) - span);
}

static void random_dump(int c, int partial, int start, trk_dump_t *dump) {
  channel_t *channel = &bench.channels[c];
  int exponent = below(31) + 1;
  uint32_t period = channel->gps ? 20 : 25;

  memset(dump, 0, sizeof(*dump));
  dump->channel = c;
  if (start || !channel->started) {
    start = 1;
    partial = 1;
    channel->started = 1;
    channel->gps = c >= 28 ? 1 : chance(10);
    period = channel->gps ? 20 : 25;
    channel->next_index = chance(10) ? ~0ull - (uint64_t)below(1000000) : random64() >> below(20);
    channel->next_epoch = (uint32_t)below((int)period);
    channel->next_second = random32() & 0xffff;
  }
  dump->first_index = channel->next_index;
  dump->length = partial ? (uint32_t)(below(225000) + 1) : (channel->gps ? 56250u : 225000u) - 3 + (uint32_t)below(7);
  if (chance(3)) dump->length = (uint32_t)below(262143) + 1;
  dump->epoch = channel->next_epoch;
  dump->second = channel->next_second;
  dump->code_phase = random64() & 0xfffffffffffull;
  dump->jumps = random32() & 0xff;
  dump->slews = random32() & 0xff;
  dump->code_rate = chance(50) ? NOMINAL_CODE_RATE + (random32() % 20000) - 10000 : random32();
  dump->carr_rate = chance(50) ? (uint32_t)((int32_t)(random32() % 2000000) - 1000000) : random32();
  dump->flags = (partial ? TRK_FLAG_PARTIAL : 0) | (start ? TRK_FLAG_START : 0) | (channel->gps ? TRK_FLAG_GPS : 0);
  if (chance(10)) dump->flags |= TRK_FLAG_MODE_APPLIED;
  if (chance(5)) dump->flags |= TRK_FLAG_LATE_UPDATE;
  if (chance(5)) dump->flags |= TRK_FLAG_JUMPED;
  if (chance(5)) dump->flags |= TRK_FLAG_SLEWED;
  if (chance(2)) dump->flags |= TRK_FLAG_START;
  if (chance(2)) dump->flags |= 0x80;

  for (int i = 0; i < 12; i++) dump->sums[i] = random_sum(exponent);
  if (chance(60)) {
    double scale = ldexp(1.0, exponent);
    double angle = signal_rng_uniform(&bench.rng) * 6.283185307179586;
    double prompt = scale * (0.5 + 0.5 * signal_rng_uniform(&bench.rng));
    double noise = scale * 0.1 * signal_rng_uniform(&bench.rng);
    double levels[5] = {0.1, 0.8, 1.0, 0.7, 0.1};
    for (int k = 0; k < 6; k++) {
      double level = k < 5 ? levels[k] : 0.9 * (chance(50) ? 1 : -1);
      if (k == 1 || k == 3) level *= 0.7 + 0.6 * signal_rng_uniform(&bench.rng);
      dump->sums[2 * k] = (int32_t)(prompt * level * cos(angle) + noise * signal_rng_gauss(&bench.rng));
      dump->sums[2 * k + 1] = (int32_t)(prompt * level * sin(angle) + noise * signal_rng_gauss(&bench.rng));
    }
  }

  channel->next_index = dump->first_index + dump->length;
  channel->next_epoch = chance(5) ? (uint32_t)below((int)period) : (dump->epoch + 1) % period;
  if (channel->next_epoch == 0) channel->next_second = (channel->next_second + 1) & 0xffff;
}

/* closed loop */

static void setup_signal(int c, int replica, int waveform, double spacing, double cn0, int gps) {
  channel_t *channel = &bench.channels[c];
  signal_channel_t *signal = &channel->signal;
  memset(signal, 0, sizeof(*signal));
  channel->active = 1;
  signal->channel = c;
  signal->gps = gps;
  signal->pilot_replica = replica;
  signal->pilot_waveform = waveform;
  signal->data_replica = replica == REPLICA_BOC11 ? REPLICA_BOC11 : REPLICA_CBOC_PLUS;
  signal->data_waveform = WAVEFORM_CBOC_PLUS;
  signal->early_spacing = (uint32_t)floor(spacing / 2 * 65536 + 0.5);
  signal->very_early_spacing = 0x8000;
  signal->cn0_dbhz = cn0;
  signal->signal_on = 1;
  signal->noise_sigma = 6.0;
  signal->sec_code = bench.sec_code;
  signal->polarity = bench.sync_polarity[c];
  signal_setup(signal, random64());
  channel->code_lock_at = channel->phase_lock_at = -1;
  channel->code_loss_at = channel->phase_loss_at = -1;
}

static void setup_signal_channel(int c, int replica, int waveform, double spacing, double cn0) {
  setup_signal(c, replica, waveform, spacing, cn0, 0);
}

static void start_signal_channel(int c, double code_error, double freq_hz, uint64_t release) {
  channel_t *channel = &bench.channels[c];
  signal_channel_t *signal = &channel->signal;
  trk_dump_t dump;
  double true_freq = (signal_rng_uniform(&bench.rng) - 0.5) * 8000.0;
  double replica_freq = true_freq - freq_hz;
  double code_rate = signal_nominal_code_rate(0) + replica_freq / SIGNAL_FS / SIGNAL_CARRIER_RATIO;
  uint64_t start_phase = ((uint64_t)below((int)signal->code_length) << 32) | random32();

  signal->carr_freq = true_freq / SIGNAL_FS;
  signal->carr_error = signal_rng_uniform(&bench.rng);
  signal->code_error = code_error;
  signal_start(signal, random64() >> 8, start_phase, (uint32_t)floor(code_rate * 4294967296.0 + 0.5),
               (uint32_t)(int32_t)floor(replica_freq / SIGNAL_FS * 4294967296.0 + 0.5), &dump);
  schedule_dump(&dump, release, 0);
}

static void note_lock_event(int c, int code) {
  channel_t *channel = &bench.channels[c];
  int when = channel->full_dumps;
  if (code == TRK_EVT_CODE_LOCK && channel->code_lock_at < 0) channel->code_lock_at = when;
  if (code == TRK_EVT_PHASE_LOCK && channel->phase_lock_at < 0) channel->phase_lock_at = when;
  if (code == TRK_EVT_CODE_UNLOCK && channel->code_loss_at < 0) channel->code_loss_at = when;
  if (code == TRK_EVT_PHASE_UNLOCK && channel->phase_loss_at < 0) channel->phase_loss_at = when;
}

static void closed_loop_round(uint64_t release) {
  for (int slot = 0; slot < 8; slot++)
    for (int e = 0; e < ENGINES; e++) {
      int c = 8 * e + slot;
      trk_dump_t dump;
      if (!bench.channels[c].active) continue;
      signal_next(&bench.channels[c].signal, &dump);
      bench.channels[c].full_dumps++;
      schedule_dump(&dump, release + (uint64_t)slot, 0);
    }
}

/* tests */

static void exact_config(void) {
  for (int c = 0; c < CHANNELS; c++) {
    random_cfg(c);
    bench.sync_done[c] = chance(50);
    bench.sync_polarity[c] = chance(50);
  }
  bench.sec_code = random32() & 0x1ffffff;
}

static int scenario_exact(uint64_t now) {
  int round = bench.round++;
  uint64_t release = now + 1;

  if (round == 400) return 1;

  for (int e = 0; e < ENGINES; e++) {
    bench.rec_ready_percent = chance(30) ? 100 : 40 + below(60);
    bench.evt_ready_percent = chance(30) ? 100 : 40 + below(60);
  }

  /* directed rounds */
  if (round == 40 || round == 41 || round == 42) {
    if (round == 40) {
      bench.hold_active = 1;
      bench.hold_channel = 13;
      bench.hold_dir = 2;
      trk_loop_bump(&bench.channels[13].model, 2);
      bench.channels[13].rearm_next = 2;
    }
    for (int slot = 0; slot < 8; slot++)
      for (int e = 0; e < ENGINES; e++) {
        trk_dump_t dump;
        random_dump(8 * e + slot, 0, 0, &dump);
        schedule_dump(&dump, release + slot, 0);
      }
    bench.directed_done[0] = 1;
    return 0;
  }
  if (round == 60) {
    bench.phase = 1;
    bench.rec_ready_percent = 100;
    for (int slot = 0; slot < 8; slot++)
      for (int e = 0; e < ENGINES; e++) {
        trk_dump_t dump;
        random_dump(8 * e + slot, 0, 0, &dump);
        schedule_dump(&dump, release + slot, 0);
      }
    bench.update_order_count = 0;
    return 0;
  }
  if (round == 80) {
    bench.evt_hold_low = 1;
    bench.rec_ready_percent = 100;
    for (int i = 0; i < 14; i++) schedule_engine_event(16 + (i % 8), 0x14 + (i & 1), random64(), release + i);
    for (int e = 0; e < ENGINES; e++)
      if (e != 2) schedule_engine_event(8 * e + below(8), 0x15, random64(), release + 20);
    bench.phase = 2;
    bench.phase_round = 0;
    bench.directed_done[2] = 1;
    return 0;
  }
  if (round == 100) {
    for (int slot = 0; slot < 8; slot++)
      for (int e = 0; e < ENGINES; e++) {
        trk_dump_t dump;
        random_dump(8 * e + slot, 0, 0, &dump);
        schedule_dump(&dump, release + slot, 0);
      }
    bench.phase = 3;
    bench.phase_round = (int)(release + 40 + below(400));
    return 0;
  }

  /* random round */
  if (chance(15)) exact_config();
  for (int c = 0; c < CHANNELS; c++) {
    if (chance(15)) random_cfg(c);
    if (chance(8)) bench.sync_done[c] ^= 1;
    if (chance(5)) bench.sync_polarity[c] ^= 1;
    if (chance(8)) {
      int dir = 1 + below(2);
      schedule_request(1, c, dir, release);
    }
    if (chance(8)) {
      schedule_request(2, c, below(2), release);
      if (chance(30)) schedule_request(2, c, below(2), release + 1);
    }
  }
  if (chance(5)) bench.sec_code = random32() & 0x1ffffff;
  bench.cfg_changed = 1;

  /* handoff verification, from its own stream so the rest of the stimulus is unchanged */
  for (int c = 0; c < CHANNELS; c++)
    if (signal_rng_next(&bench.verify_rng) % 100 < 12) bench.verified[c] ^= 1;

  release += 4;
  for (int slot = 0; slot < 8; slot++)
    for (int e = 0; e < ENGINES; e++) {
      int c = 8 * e + slot;
      trk_dump_t dump;
      if (!chance(80)) continue;
      random_dump(c, chance(10), chance(4), &dump);
      schedule_dump(&dump, release + slot + (uint64_t)below(3) * 8, 0);
      if (!(dump.flags & TRK_FLAG_PARTIAL) && chance(15)) {
        random_dump(c, 1, 0, &dump);
        dump.flags |= TRK_FLAG_JUMPED;
        schedule_dump(&dump, release + slot + 40, 0);
      }
    }
  for (int i = below(4); i > 0; i--) {
    int c = below(CHANNELS);
    schedule_engine_event(c, 0x14 + below(2), random64(), release + (uint64_t)below(200));
  }
  return 0;
}

static void setup_exact(void) {
  exact_config();
  bench.rec_ready_percent = 70;
  bench.evt_ready_percent = 70;
}

/* pull-in */

#define PULLIN_CN0 45.0
#define PULLIN_FREQ 20.0
#define PULLIN_CODE 0.2
#define PULLIN_ROUNDS 600
#define PULLIN_SIGNAL_OFF 450
#define PULLIN_CODE_LOCK 100
#define PULLIN_PHASE_LOCK 300
#define PULLIN_SETTLED 400
#define PULLIN_CODE_ERROR 0.02
#define PULLIN_FREQ_ERROR 0.5
#define PULLIN_LOSS 100

static void standard_cfg(int c, double dll_bandwidth, double gain, int coh) {
  channel_t *channel = &bench.channels[c];
  loop_design_t design;
  design.dll_bandwidth = dll_bandwidth;
  design.pll_bandwidth = 10.0;
  design.fll_bandwidth = 5.0;
  design.discriminator_gain = gain;
  design.update_seconds = 0.004;
  design.dll_second = 0;
  design.pll_third = 1;
  memset(channel->cfg, 0, sizeof(channel->cfg));
  design_loops(channel->cfg, &design);
  /* handover below 10 Hz for 8 runs, code lock above 33 dB-Hz, phase lock above LM 0.7 */
  channel->cfg[TRK_CFG_CTRL] = ctrl_word(0, 1, coh, 0, 0, 1, 4, 160, 8);
  channel->cfg[TRK_CFG_LOCK] = lock_word(132, 8, 8, 179, 8, 8);
  bench.cfg_changed = 1;
}

static void setup_pullin(void) {
  double gain = 2 * fabs(signal_slope(REPLICA_CBOC_MINUS, WAVEFORM_CBOC_MINUS, 0.05)) /
                signal_correlation(REPLICA_CBOC_MINUS, WAVEFORM_CBOC_MINUS, 0.05);
  bench.sec_code = random32() & 0x1ffffff;
  bench.rec_ready_percent = 100;
  bench.evt_ready_percent = 100;
  for (int c = 0; c < CHANNELS; c++) {
    bench.sync_done[c] = 0;
    bench.sync_polarity[c] = chance(50);
    standard_cfg(c, 2.0, gain, 0);
    setup_signal_channel(c, REPLICA_CBOC_MINUS, WAVEFORM_CBOC_MINUS, 0.1, PULLIN_CN0);
  }
}

static int finish_pullin(void) {
  int worst_code = 0, worst_phase = 0, worst_loss = 0;
  double worst_code_error = 0, worst_freq_error = 0;
  for (int c = 0; c < CHANNELS; c++) {
    channel_t *channel = &bench.channels[c];
    if (channel->code_lock_at < 0 || channel->code_lock_at > PULLIN_CODE_LOCK)
      fail("channel %d: code lock at dump %d, limit %d", c, channel->code_lock_at, PULLIN_CODE_LOCK);
    if (channel->phase_lock_at < 0 || channel->phase_lock_at > PULLIN_PHASE_LOCK)
      fail("channel %d: phase lock at dump %d, limit %d", c, channel->phase_lock_at, PULLIN_PHASE_LOCK);
    if (channel->code_loss_at < 0 || channel->code_loss_at - PULLIN_SIGNAL_OFF > PULLIN_LOSS)
      fail("channel %d: code lock lost at dump %d after the signal left at %d, limit %d", c, channel->code_loss_at,
           PULLIN_SIGNAL_OFF, PULLIN_LOSS);
    if (channel->phase_loss_at < 0 || channel->phase_loss_at > channel->code_loss_at ||
        channel->phase_loss_at < PULLIN_SIGNAL_OFF)
      fail("channel %d: phase lock lost at dump %d, code lock at %d", c, channel->phase_loss_at,
           channel->code_loss_at);
    if (channel->code_lock_at > worst_code) worst_code = channel->code_lock_at;
    if (channel->phase_lock_at > worst_phase) worst_phase = channel->phase_lock_at;
    if (channel->code_loss_at - PULLIN_SIGNAL_OFF > worst_loss) worst_loss = channel->code_loss_at - PULLIN_SIGNAL_OFF;
    if (channel->worst_code_error > worst_code_error) worst_code_error = channel->worst_code_error;
    if (fabs(channel->worst_freq_error) > worst_freq_error) worst_freq_error = fabs(channel->worst_freq_error);
  }
  printf("trk_pullin: %.0f dB-Hz, %+.0f Hz and %.1f chip start, CBOC(-) 0.1 chip, DLL 2 Hz, PLL 10 Hz, FLL 5 Hz\n",
         PULLIN_CN0, PULLIN_FREQ, PULLIN_CODE);
  printf("trk_pullin: code lock by dump %d (limit %d), phase lock by dump %d (limit %d)\n", worst_code,
         PULLIN_CODE_LOCK, worst_phase, PULLIN_PHASE_LOCK);
  printf("trk_pullin: over dumps %d to %d: worst code error %.4f chip (limit %.2f), worst mean frequency error "
         "%.2f Hz (limit %.1f)\n",
         PULLIN_SETTLED, PULLIN_SIGNAL_OFF, worst_code_error, PULLIN_CODE_ERROR, worst_freq_error, PULLIN_FREQ_ERROR);
  printf("trk_pullin: code lock lost %d dumps after the signal left (limit %d)\n", worst_loss, PULLIN_LOSS);
  if (worst_code_error > PULLIN_CODE_ERROR || worst_freq_error > PULLIN_FREQ_ERROR)
    fail("pull-in did not settle: code %.4f chip, frequency %.2f Hz", worst_code_error, worst_freq_error);
  return 0;
}

static int scenario_pullin(uint64_t now) {
  int round = bench.round++;
  if (round > 0) {
    for (int c = 0; c < CHANNELS; c++) {
      channel_t *channel = &bench.channels[c];
      int dumps = channel->full_dumps;
      if (dumps >= PULLIN_SETTLED && dumps < PULLIN_SIGNAL_OFF) {
        if (fabs(channel->signal.last_code_error) > channel->worst_code_error)
          channel->worst_code_error = fabs(channel->signal.last_code_error);
        channel->worst_freq_error += channel->signal.last_freq_error / (PULLIN_SIGNAL_OFF - PULLIN_SETTLED);
      }
      if (dumps == PULLIN_SIGNAL_OFF) channel->signal.signal_on = 0;
    }
  }
  if (round == 0) {
    for (int c = 0; c < CHANNELS; c++)
      start_signal_channel(c, (c & 1) ? -PULLIN_CODE : PULLIN_CODE, (c & 2) ? -PULLIN_FREQ : PULLIN_FREQ,
                           now + 1 + (uint64_t)c);
    return 0;
  }
  if (round > PULLIN_ROUNDS) return 1;
  closed_loop_round(now + 1);
  return 0;
}

/* worst case */

#define WORST_ROUNDS 24

static void setup_worst(void) {
  loop_design_t design = {1.0, 10.0, 5.0, 15.0, 0.004, 1, 1};
  bench.sec_code = random32() & 0x1ffffff;
  bench.rec_ready_percent = 100;
  bench.evt_ready_percent = 100;
  for (int c = 0; c < CHANNELS; c++) {
    channel_t *channel = &bench.channels[c];
    design_loops(channel->cfg, &design);
    channel->cfg[TRK_CFG_CTRL] = ctrl_word(1, 1, (c & 1) ? 1 : 0, 0, 0, 1, 3, 33, 4);
    channel->cfg[TRK_CFG_LOCK] = lock_word(40, 2, 2, 100, 2, 2);
    bench.sync_done[c] = 1;
    bench.sync_polarity[c] = chance(50);
  }
  bench.cfg_changed = 1;
}

static void worst_measure(void) {
  uint64_t latency = bench.last_update_cycle - bench.last_dump_cycle;
  int with_partials = bench.phase;
  if (with_partials) {
    if (latency > bench.worst_latency_partial) bench.worst_latency_partial = latency;
  } else if (latency > bench.worst_latency) {
    bench.worst_latency = latency;
  }
  if (bench.update_order_count != CHANNELS) {
    fail("round %d: %d updates, expected %d", bench.round, bench.update_order_count, CHANNELS);
  } else {
    for (int i = 2; i < CHANNELS; i++)
      if (bench.update_order[i] != (bench.update_order[i - 1] + 1) % CHANNELS) {
        fail("round %d: update %d went to channel %d after channel %d, not in round-robin order", bench.round, i,
             bench.update_order[i], bench.update_order[i - 1]);
        break;
      }
  }
}

static int scenario_worst(uint64_t now) {
  int round = bench.round++;
  if (round >= 2) worst_measure();
  if (round == WORST_ROUNDS) return 1;
  bench.update_order_count = 0;
  bench.phase = round & 1;
  for (int slot = 0; slot < 8; slot++)
    for (int e = 0; e < ENGINES; e++) {
      int c = 8 * e + slot;
      trk_dump_t dump;
      random_dump(c, round == 0, round == 0, &dump);
      dump.flags &= ~(TRK_FLAG_JUMPED | TRK_FLAG_SLEWED | TRK_FLAG_START | TRK_FLAG_PARTIAL);
      if (round == 0) dump.flags |= TRK_FLAG_START | TRK_FLAG_PARTIAL;
      schedule_dump(&dump, now + 1 + (uint64_t)slot, 0);
      if (bench.phase && round > 0) {
        random_dump(c, 1, 0, &dump);
        dump.flags = TRK_FLAG_PARTIAL | TRK_FLAG_JUMPED | (dump.flags & TRK_FLAG_GPS);
        schedule_dump(&dump, now + 1 + 220 + (uint64_t)slot, 0);
      }
    }
  return 0;
}

static int finish_worst(void) {
  printf("trk_worst: 32 channels dumping in one sample, %d rounds\n", WORST_ROUNDS);
  printf("trk_worst: last dump to last update %llu cycles with full dumps only, %llu with a partial dump per channel\n",
         (unsigned long long)bench.worst_latency, (unsigned long long)bench.worst_latency_partial);
  printf("trk_worst: limits %d cycles (requirement) and %d cycles (specification bound)\n", ROUND_LIMIT_CYCLES,
         SPEC_BOUND_CYCLES);
  if (bench.worst_latency == 0 || bench.worst_latency_partial == 0) fail("no latency measured");
  if (bench.worst_latency > ROUND_LIMIT_CYCLES || bench.worst_latency_partial > ROUND_LIMIT_CYCLES)
    fail("last update later than %d cycles", ROUND_LIMIT_CYCLES);
  if (bench.worst_latency > SPEC_BOUND_CYCLES || bench.worst_latency_partial > SPEC_BOUND_CYCLES)
    fail("last update later than the specification bound of %d cycles", SPEC_BOUND_CYCLES);
  return 0;
}

/* jitter */


static void setup_jitter(void) {
  bench.sec_code = random32() & 0x1ffffff;
  bench.rec_ready_percent = 100;
  bench.evt_ready_percent = 100;
  for (int c = 0; c < CHANNELS; c++) {
    int index = c / (CHANNELS / TRK_JITTER_CASES);
    bench.sync_done[c] = 1;
    bench.sync_polarity[c] = chance(50);
    standard_cfg(c, TRK_JITTER_BANDWIDTH, trk_jitter_cases[index].slope, 0);
    setup_signal_channel(c, trk_jitter_cases[index].replica, trk_jitter_cases[index].signal,
                         trk_jitter_cases[index].spacing, TRK_JITTER_CN0_DBHZ);
  }
}

static int scenario_jitter(uint64_t now) {
  int round = bench.round++;
  if (round > 0)
    for (int c = 0; c < CHANNELS; c++) {
      channel_t *channel = &bench.channels[c];
      if (channel->full_dumps > JITTER_SETTLE && channel->blocks < JITTER_BLOCKS) {
        double error = channel->signal.last_code_error;
        channel->block_sum[channel->blocks] += error;
        channel->block_square[channel->blocks] += error * error;
        if (++channel->block_samples == JITTER_BLOCK) {
          channel->blocks++;
          channel->block_samples = 0;
        }
      }
    }
  if (round == 0) {
    for (int c = 0; c < CHANNELS; c++) start_signal_channel(c, 0.0, 0.0, now + 1 + (uint64_t)c);
    return 0;
  }
  if (round > JITTER_ROUNDS) return 1;
  closed_loop_round(now + 1);
  return 0;
}

static int finish_jitter(void) {
  int per_case = CHANNELS / TRK_JITTER_CASES;
  const char *names[4] = {"BPSK", "BOC(1,1)", "CBOC(+)", "CBOC(-)"};
  printf("trk_jitter: %.0f dB-Hz, DLL first order %.1f Hz, 4 ms, %d dumps per channel after %d, %d channels per case\n",
         TRK_JITTER_CN0_DBHZ, TRK_JITTER_BANDWIDTH, JITTER_ROUNDS - JITTER_SETTLE, JITTER_SETTLE, per_case);
  for (int k = 0; k < TRK_JITTER_CASES; k++) {
    double sum = 0, square = 0, bias = 0;
    int blocks = 0;
    double variance, spread, measured, theory, difference, uncertainty;
    for (int c = k * per_case; c < (k + 1) * per_case; c++) {
      channel_t *channel = &bench.channels[c];
      double total = 0, mean;
      for (int b = 0; b < channel->blocks; b++) total += channel->block_sum[b];
      if (channel->blocks == 0) continue;
      mean = total / (channel->blocks * JITTER_BLOCK);
      bias += mean / per_case;
      for (int b = 0; b < channel->blocks; b++) {
        double square_mean = (channel->block_square[b] - 2 * mean * channel->block_sum[b]) / JITTER_BLOCK + mean * mean;
        sum += square_mean;
        square += square_mean * square_mean;
        blocks++;
      }
    }
    if (blocks < 2) {
      fail("case %d: no jitter blocks", k);
      continue;
    }
    variance = sum / blocks;
    spread = sqrt((square / blocks - variance * variance) / (blocks - 1));
    measured = sqrt(variance);
    theory = trk_jitter_cases[k].jitter;
    difference = 20 * log10(measured / theory);
    uncertainty = 10 * log10(1 + spread / variance);
    printf("trk_jitter: %s d=%.2f chip: measured %.5f chip, theory %.5f chip, %+.2f dB (estimate +/-%.2f dB, "
           "%d blocks of %d dumps, mean error %+.5f chip)\n",
           names[trk_jitter_cases[k].replica], trk_jitter_cases[k].spacing, measured, theory, difference,
           uncertainty, blocks, JITTER_BLOCK, bias);
    if (fabs(difference) > 1.5) fail("%s d=%.2f: jitter %+.2f dB from theory, limit 1.5 dB",
                                     names[trk_jitter_cases[k].replica], trk_jitter_cases[k].spacing, difference);
    if (uncertainty > 0.5) fail("%s d=%.2f: estimate uncertainty %.2f dB, above 0.5 dB",
                                names[trk_jitter_cases[k].replica], trk_jitter_cases[k].spacing, uncertainty);
  }
  return 0;
}

/* loop words for a given update interval */

static void tracking_cfg_order(int c, double dll_bandwidth, double gain, int coh, double update_seconds,
                               double pll_bandwidth, double fll_bandwidth, int pll_third) {
  channel_t *channel = &bench.channels[c];
  loop_design_t design;
  design.dll_bandwidth = dll_bandwidth;
  design.pll_bandwidth = pll_bandwidth;
  design.fll_bandwidth = fll_bandwidth;
  design.discriminator_gain = gain;
  design.update_seconds = update_seconds;
  design.dll_second = 0;
  design.pll_third = pll_third;
  memset(channel->cfg, 0, sizeof(channel->cfg));
  design_loops(channel->cfg, &design);
  channel->cfg[TRK_CFG_CTRL] = ctrl_word(0, pll_third, coh, 0, 0, 1, 4, 160, 8);
  channel->cfg[TRK_CFG_LOCK] = lock_word(132, 8, 8, 179, 8, 8);
  bench.cfg_changed = 1;
}

static void tracking_cfg(int c, double dll_bandwidth, double gain, int coh, double update_seconds,
                         double pll_bandwidth, double fll_bandwidth) {
  tracking_cfg_order(c, dll_bandwidth, gain, coh, update_seconds, pll_bandwidth, fll_bandwidth, 1);
}

/* code-rate remainder: a 0.1 Hz first-order DLL whose aided code rate lies just above an NCO step */

#define S4_CN0 80.0
#define S4_BANDWIDTH 0.1
#define S4_SETTLE 2500
#define S4_MEASURE 1000
#define S4_CHANNELS 8

static const int s4_steps[S4_CHANNELS] = {1, 3, 10, 30, 60, 100, 150, 190};

static double s4_bound(void) {
  double rate = signal_nominal_code_rate(0);
  return 4092.0 / rate / 4294967296.0;
}

static void setup_s4(void) {
  double gain = trk_jitter_cases[0].slope;
  bench.sec_code = random32() & 0x1ffffff;
  bench.rec_ready_percent = 100;
  bench.evt_ready_percent = 100;
  for (int k = 0; k < S4_CHANNELS; k++) {
    int c = 4 * k + (k & 3);
    bench.sync_done[c] = 1;
    bench.sync_polarity[c] = chance(50);
    tracking_cfg(c, S4_BANDWIDTH, gain, 0, 0.004, 10.0, 5.0);
    setup_signal_channel(c, REPLICA_CBOC_MINUS, WAVEFORM_CBOC_MINUS, 0.1, S4_CN0);
    bench.channels[c].case_index = k;
  }
}

/* The replica starts on a carrier rate whose aided code rate is an exact NCO step
   (to 1e-4 LSB), and the signal sits s4_steps carrier LSBs higher, so after
   carrier pull-in the 48-bit aided code rate is that many 1540ths of an LSB above
   the step. */
static void start_s4_channel(int c, int step, uint64_t release) {
  signal_channel_t *signal = &bench.channels[c].signal;
  trk_dump_t dump;
  double nominal = signal_nominal_code_rate(0) * 4294967296.0;
  double scaled = 1540.0 * nominal;
  double code_step = ceil(nominal);
  int64_t carrier = (int64_t)(1540.0 * code_step - floor(scaled + 0.5));

  signal->carr_freq = (double)(carrier + step) / 4294967296.0;
  signal->carr_error = signal_rng_uniform(&bench.rng);
  signal->code_error = 0.0;
  signal_start(signal, random64() >> 8, ((uint64_t)below(4092) << 32) | random32(), (uint32_t)code_step,
               (uint32_t)(int32_t)carrier, &dump);
  schedule_dump(&dump, release, 0);
}

static int scenario_s4(uint64_t now) {
  int round = bench.round++;
  if (round > 0)
    for (int c = 0; c < CHANNELS; c++) {
      channel_t *channel = &bench.channels[c];
      if (channel->active && channel->full_dumps > S4_SETTLE && channel->error_count < S4_MEASURE) {
        channel->error_sum += channel->signal.last_code_error;
        channel->error_count++;
      }
    }
  if (round == 0) {
    for (int c = 0; c < CHANNELS; c++)
      if (bench.channels[c].active) start_s4_channel(c, s4_steps[bench.channels[c].case_index], now + 1 + (uint64_t)c);
    return 0;
  }
  if (round > S4_SETTLE + S4_MEASURE) return 1;
  closed_loop_round(now + 1);
  return 0;
}

static int finish_s4(void) {
  double bound = s4_bound();
  double worst = 0;
  printf("trk_s4: CBOC(-) d=0.10 chip, DLL first order %.1f Hz, %.0f dB-Hz, mean code error over dumps %d to %d\n",
         S4_BANDWIDTH, S4_CN0, S4_SETTLE, S4_SETTLE + S4_MEASURE);
  for (int c = 0; c < CHANNELS; c++) {
    channel_t *channel = &bench.channels[c];
    double bias;
    if (!channel->active) continue;
    if (channel->error_count < S4_MEASURE) {
      fail("channel %d: %d of %d dumps measured", c, channel->error_count, S4_MEASURE);
      continue;
    }
    bias = channel->error_sum / channel->error_count;
    if (fabs(bias) > worst) worst = fabs(bias);
    printf("trk_s4: channel %d: aided code rate %d/1540 LSB above an NCO step, bias %+.3e chip\n", c,
           s4_steps[channel->case_index], bias);
    if (fabs(bias) >= bound) fail("channel %d: bias %.3e chip, bound %.3e chip", c, bias, bound);
  }
  printf("trk_s4: worst bias %.3e chip (%.4f ns), bound %.3e chip\n", worst, worst / SIGNAL_CHIP_RATE * 1e9, bound);
  return 0;
}

/* coherent integration after secondary-code sync */

#define COH_NARROW_AFTER 50
#define COH_SYNC_E1 250
#define COH_SETTLE_E1 1000
#define COH_MEASURE_E1 3000
#define COH_BLOCK_E1 500
#define COH_SYNC_GPS 250
#define COH_SETTLE_GPS 2500
#define COH_MEASURE_GPS 5000
#define COH_BLOCK_GPS 1000
#define COH_ROUND_LIMIT 12000
#define COH_CASE_BLOCKS 64

enum { COH_PULL_IN, COH_NARROW, COH_SYNCED };

static struct {
  int first_case;
  int cases;
  int sync_after;
  int settle;
  int measure;
  int block;
} coh;

static double coh_block_sum[CHANNELS][COH_CASE_BLOCKS];
static double coh_block_square[CHANNELS][COH_CASE_BLOCKS];

static void setup_coh(int gps) {
  coh.first_case = gps ? 4 : 0;
  coh.cases = gps ? 2 : 4;
  coh.sync_after = gps ? COH_SYNC_GPS : COH_SYNC_E1;
  coh.settle = gps ? COH_SETTLE_GPS : COH_SETTLE_E1;
  coh.measure = gps ? COH_MEASURE_GPS : COH_MEASURE_E1;
  coh.block = gps ? COH_BLOCK_GPS : COH_BLOCK_E1;
  bench.sec_code = random32() & 0x1ffffff;
  bench.rec_ready_percent = 100;
  bench.evt_ready_percent = 100;
  for (int c = 0; c < CHANNELS; c++) {
    int k = coh.first_case + c / (CHANNELS / coh.cases);
    channel_t *channel = &bench.channels[c];
    bench.sync_done[c] = 0;
    bench.sync_polarity[c] = 0;
    channel->true_polarity = chance(50);
    tracking_cfg(c, 1.0, trk_coh_cases[k].slope, trk_coh_cases[k].coh, gps ? 0.001 : 0.004, 10.0, 5.0);
    setup_signal(c, trk_coh_cases[k].replica, trk_coh_cases[k].signal, trk_coh_cases[k].spacing, TRK_JITTER_CN0_DBHZ,
                 trk_coh_cases[k].gps);
    channel->signal.polarity = channel->true_polarity;
    channel->case_index = k;
    channel->stage = COH_PULL_IN;
  }
}

/* Firmware narrows the loops once the Costas PLL holds phase lock, to a
   second-order PLL whose state carries over without an acceleration term. */
static void coh_narrow(int c) {
  channel_t *channel = &bench.channels[c];
  int k = channel->case_index;
  if (trk_coh_cases[k].gps)
    tracking_cfg(c, TRK_COH_BANDWIDTH, trk_coh_cases[k].slope, trk_coh_cases[k].coh, 0.001, 10.0, 5.0);
  else
    tracking_cfg_order(c, TRK_COH_BANDWIDTH, trk_coh_cases[k].slope, trk_coh_cases[k].coh, 0.004, 2.0, 1.0, 0);
}

/* The bench plays the sync unit: it raises sync_done with the polarity that the
   prompt signs show against the secondary code, which includes the half-cycle
   ambiguity of the Costas loop, and firmware sets the loops for the coherent
   length. */
static void coh_sync(int c) {
  channel_t *channel = &bench.channels[c];
  int k = channel->case_index;
  double update = trk_coh_cases[k].seconds;
  double phase = channel->signal.carr_error - floor(channel->signal.carr_error);
  int flipped = phase >= 0.25 && phase < 0.75;
  bench.sync_done[c] = 1;
  bench.sync_polarity[c] = channel->true_polarity ^ flipped;
  if (!trk_coh_cases[k].gps)
    tracking_cfg_order(c, TRK_COH_BANDWIDTH, trk_coh_cases[k].slope, trk_coh_cases[k].coh, update, 0.04 / update,
                       0.05 / update, 0);
}

static int scenario_coh(uint64_t now) {
  int round = bench.round++;
  int done = 1;
  if (round > 0)
    for (int c = 0; c < CHANNELS; c++) {
      channel_t *channel = &bench.channels[c];
      int dumps = channel->full_dumps;
      int locked = (bench.status[c] & 0xb800) == 0xa800;
      if (channel->stage == COH_PULL_IN && dumps >= COH_NARROW_AFTER && locked) {
        coh_narrow(c);
        channel->stage = COH_NARROW;
        channel->stage_at = dumps;
      } else if (channel->stage == COH_NARROW && dumps >= channel->stage_at + coh.sync_after) {
        coh_sync(c);
        channel->stage = COH_SYNCED;
        channel->stage_at = dumps;
      } else if (channel->stage == COH_SYNCED && dumps > channel->stage_at + coh.settle &&
                 channel->blocks < coh.measure / coh.block) {
        double error = channel->signal.last_code_error;
        coh_block_sum[c][channel->blocks] += error;
        coh_block_square[c][channel->blocks] += error * error;
        if (++channel->block_samples == coh.block) {
          channel->blocks++;
          channel->block_samples = 0;
        }
      }
      if (channel->blocks < coh.measure / coh.block) done = 0;
    }
  if (round == 0) {
    for (int c = 0; c < CHANNELS; c++) start_signal_channel(c, 0.0, 0.0, now + 1 + (uint64_t)c);
    return 0;
  }
  if (done || round > COH_ROUND_LIMIT) return 1;
  closed_loop_round(now + 1);
  return 0;
}

static int finish_coh(void) {
  const char *names[4] = {"BPSK(1)", "BOC(1,1)", "CBOC(+)", "CBOC(-)"};
  int per_case = CHANNELS / coh.cases;
  printf("%s: %.0f dB-Hz, DLL first order %.2f Hz, sync %d dumps after the loops narrow, measured over %d dumps "
         "from %d dumps after sync, %d channels per case\n",
         coh.first_case ? "trk_coh_gps" : "trk_coh", TRK_JITTER_CN0_DBHZ, TRK_COH_BANDWIDTH, coh.sync_after, coh.measure,
         coh.settle, per_case);
  for (int k = coh.first_case; k < coh.first_case + coh.cases; k++) {
    double sum = 0, square = 0, bias = 0;
    int blocks = 0, lost = 0;
    double variance, spread, measured, theory, difference, uncertainty, correction;
    for (int c = 0; c < CHANNELS; c++) {
      channel_t *channel = &bench.channels[c];
      double total = 0, mean;
      if (channel->case_index != k) continue;
      if (!(bench.status[c] & 0x800)) lost++;
      if (channel->blocks < coh.measure / coh.block) fail("channel %d: %d of %d blocks measured", c, channel->blocks,
                                                         coh.measure / coh.block);
      if (channel->blocks == 0) continue;
      for (int b = 0; b < channel->blocks; b++) total += coh_block_sum[c][b];
      mean = total / (channel->blocks * coh.block);
      bias += mean / per_case;
      for (int b = 0; b < channel->blocks; b++) {
        double square_mean = (coh_block_square[c][b] - 2 * mean * coh_block_sum[c][b]) / coh.block + mean * mean;
        sum += square_mean;
        square += square_mean * square_mean;
        blocks++;
      }
    }
    if (blocks < 2) {
      fail("case %d: no jitter blocks", k);
      continue;
    }
    /* Each channel's own mean is removed, because a first-order DLL keeps the
       rounding of its initial code rate as a bias. That also removes the slow
       part of the jitter, so the variance is scaled back by the expected loss
       for the loop's exponential correlation over the measured span. */
    {
      double tau = 1.0 / (4.0 * trk_coh_cases[k].gain * TRK_COH_BANDWIDTH);
      double span = coh.measure * (trk_coh_cases[k].gps ? 0.001 : 0.004);
      correction = 1.0 - 2.0 * tau / span * (1.0 - tau / span * (1.0 - exp(-span / tau)));
    }
    variance = sum / blocks / correction;
    spread = sqrt((square / blocks - sum / blocks * sum / blocks) / (blocks - 1)) / correction;
    measured = sqrt(variance);
    theory = trk_coh_cases[k].jitter;
    difference = 20 * log10(measured / theory);
    uncertainty = 10 * log10(1 + spread / variance);
    printf("%s: %s d=%.2f chip COH=%d (%.0f ms coherent): measured %.5f chip, theory %.5f chip, %+.2f dB "
           "(estimate +/-%.2f dB, mean removal %+.2f dB restored, %d blocks of %d dumps, mean error %+.5f chip, "
           "%d channels without phase lock)\n",
           coh.first_case ? "trk_coh_gps" : "trk_coh", names[trk_coh_cases[k].replica], trk_coh_cases[k].spacing,
           trk_coh_cases[k].coh, trk_coh_cases[k].seconds * 1000, measured, theory, difference, uncertainty,
           -10 * log10(correction), blocks, coh.block, bias, lost);
    if (fabs(difference) > 1.5)
      fail("%s COH=%d: jitter %+.2f dB from theory, limit 1.5 dB", names[trk_coh_cases[k].replica],
           trk_coh_cases[k].coh, difference);
    if (uncertainty > 0.5)
      fail("%s COH=%d: estimate uncertainty %.2f dB, above 0.5 dB", names[trk_coh_cases[k].replica],
           trk_coh_cases[k].coh, uncertainty);
    if (lost) fail("%s COH=%d: %d channels without phase lock at the end", names[trk_coh_cases[k].replica],
                   trk_coh_cases[k].coh, lost);
  }
  return 0;
}

/* c/n0 estimate against the signal's own c/n0, on E1 CBOC(-) at 4 ms or on
   GPS BPSK(1) with 1,023-chip codes at 1 ms */

#define CN0_LEVELS 16
#define CN0_LOW_TOLERANCE 2.0
#define CN0_HIGH_TOLERANCE 0.5

static struct {
  int gps;
  double low;
  double high_from;
  int settle;
  int measure;
} cn0;

static void setup_cn0(int gps) {
  double gain = trk_jitter_cases[0].slope;
  for (int k = 0; k < TRK_COH_CASES; k++)
    if (gps && trk_coh_cases[k].gps) gain = trk_coh_cases[k].slope;
  /* a GPS prompt has the SNR of an E1 prompt 3 dB stronger, so its levels and
     tolerances sit 3 dB higher, and twice as many 1 ms runs are averaged */
  cn0.gps = gps;
  cn0.low = gps ? 33.0 : 30.0;
  cn0.high_from = gps ? 39.0 : 36.0;
  cn0.settle = gps ? 500 : 250;
  cn0.measure = gps ? 2000 : 1000;
  bench.sec_code = random32() & 0x1ffffff;
  bench.rec_ready_percent = 100;
  bench.evt_ready_percent = 100;
  for (int c = 0; c < CHANNELS; c++) {
    channel_t *channel = &bench.channels[c];
    bench.sync_done[c] = 0;
    bench.sync_polarity[c] = chance(50);
    tracking_cfg(c, 1.0, gain, 0, gps ? 0.001 : 0.004, 10.0, 5.0);
    /* code lock from 25 dB-Hz, so every level tracks with its loops closed */
    channel->cfg[TRK_CFG_LOCK] = lock_word(100, 8, 8, 179, 8, 8);
    channel->case_index = c % CN0_LEVELS;
    if (gps)
      setup_signal(c, REPLICA_BPSK, WAVEFORM_BPSK, 0.5, cn0.low + channel->case_index, 1);
    else
      setup_signal_channel(c, REPLICA_CBOC_MINUS, WAVEFORM_CBOC_MINUS, 0.1, cn0.low + channel->case_index);
  }
}

static int scenario_cn0(uint64_t now) {
  int round = bench.round++;
  if (round > 0)
    for (int c = 0; c < CHANNELS; c++) {
      channel_t *channel = &bench.channels[c];
      if (channel->full_dumps > cn0.settle && channel->cn0_count < cn0.measure) {
        channel->cn0_sum += channel->last_cn0;
        channel->cn0_count++;
      }
    }
  if (round == 0) {
    for (int c = 0; c < CHANNELS; c++) start_signal_channel(c, 0.0, 0.0, now + 1 + (uint64_t)c);
    return 0;
  }
  if (round > cn0.settle + cn0.measure) return 1;
  closed_loop_round(now + 1);
  return 0;
}

static int finish_cn0(void) {
  const char *name = cn0.gps ? "trk_cn0_gps" : "trk_cn0";
  double worst_low = 0, worst_high = 0;
  if (cn0.gps)
    printf("%s: GPS BPSK(1), 1,023 chips, d=0.5 chip, 1 ms dumps, AVG 4, mean reported C/N0 over dumps %d to %d, "
           "%d channels per level\n",
           name, cn0.settle, cn0.settle + cn0.measure, CHANNELS / CN0_LEVELS);
  else
    printf("%s: E1 CBOC(-), 4 ms dumps, AVG 4, mean reported C/N0 over dumps %d to %d, %d channels per level\n", name,
           cn0.settle, cn0.settle + cn0.measure, CHANNELS / CN0_LEVELS);
  for (int level = 0; level < CN0_LEVELS; level++) {
    double truth = cn0.low + level;
    double total = 0;
    int count = 0;
    double error, tolerance = truth >= cn0.high_from ? CN0_HIGH_TOLERANCE : CN0_LOW_TOLERANCE;
    for (int c = 0; c < CHANNELS; c++) {
      channel_t *channel = &bench.channels[c];
      if (channel->case_index != level) continue;
      total += channel->cn0_sum;
      count += channel->cn0_count;
    }
    if (count < cn0.measure) {
      fail("%.0f dB-Hz: %d runs measured", truth, count);
      continue;
    }
    error = total / count - truth;
    printf("%s: %.0f dB-Hz: reported %.2f dB-Hz, error %+.2f dB (tolerance %.1f dB)\n", name, truth, total / count,
           error, tolerance);
    if (truth >= cn0.high_from && fabs(error) > worst_high) worst_high = fabs(error);
    if (truth < cn0.high_from && fabs(error) > worst_low) worst_low = fabs(error);
    if (fabs(error) > tolerance) fail("%.0f dB-Hz: C/N0 error %+.2f dB, tolerance %.1f dB", truth, error, tolerance);
  }
  printf("%s: worst error %.2f dB below %.0f dB-Hz, %.2f dB from %.0f dB-Hz\n", name, worst_low, cn0.high_from,
         worst_high, cn0.high_from);
  return 0;
}

/* restarts */

#define RESTART_TARGET 9
#define RESTART_RUNNING 25
#define RESTART_BLOCK_A 1
#define RESTART_BLOCK_B 17

static void restart_dump(int c, int partial, int start, uint64_t release, int drop) {
  trk_dump_t dump;
  random_dump(c, partial, start, &dump);
  dump.flags &= ~TRK_FLAG_START;
  if (start) dump.flags |= TRK_FLAG_START | TRK_FLAG_PARTIAL;
  if (partial) dump.flags |= TRK_FLAG_PARTIAL;
  schedule_dump(&dump, release, drop);
}

static void setup_restart(void) {
  exact_config();
  bench.rec_ready_percent = 100;
  bench.evt_ready_percent = 100;
}

/* Two blocking runs hold the sequencer with the record port stalled, so the
   target's dumps wait in their slot while the restart arrives. */
static void restart_block(uint64_t release, uint64_t unblock) {
  restart_dump(RESTART_BLOCK_A, 0, 0, release, 0);
  restart_dump(RESTART_BLOCK_B, 0, 0, release + 1, 0);
  bench.rec_block_until = unblock;
}

static int scenario_restart(uint64_t now) {
  int round = bench.round++;
  uint64_t release = now + 1;
  const int used[4] = {RESTART_BLOCK_A, RESTART_TARGET, RESTART_BLOCK_B, RESTART_RUNNING};

  switch (round) {
    /* every channel of the test runs and is initialized */
    case 0:
    case 1:
      for (int i = 0; i < 4; i++) restart_dump(used[i], round == 0, round == 0, release + 40 * (uint64_t)i, 0);
      return 0;

    /* a dump waiting with a jump and a carrier step pending, then a run in
       service with a jump pending, each meeting a restart */
    case 2:
      restart_block(release, release + 1500);
      restart_dump(RESTART_TARGET, 0, 0, release + 700, 0);
      schedule_request(1, RESTART_TARGET, 1, release + 720);
      schedule_request(2, RESTART_TARGET, 0, release + 730);
      schedule_restart(RESTART_TARGET, release + 900);
      schedule_request(1, RESTART_TARGET, 2, release + 1000);
      schedule_request(2, RESTART_TARGET, 1, release + 1010);
      schedule_request(1, RESTART_RUNNING, 2, release + 1600);
      restart_dump(RESTART_RUNNING, 0, 0, release + 1700, 0);
      bench.restart_on_feed = RESTART_RUNNING + 1;
      bench.directed_done[0] = 1;
      return 0;

    /* the new runs: the requests of the old run and those made while the
       channel was stale never apply, a request after the START does */
    case 3:
      restart_dump(RESTART_TARGET, 1, 1, release, 0);
      restart_dump(RESTART_RUNNING, 1, 1, release + 1, 0);
      schedule_request(1, RESTART_RUNNING, 1, release + 1000);
      restart_dump(RESTART_TARGET, 0, 0, release + 2000, 0);
      restart_dump(RESTART_RUNNING, 0, 0, release + 2001, 0);
      return 0;

    /* a START dump that finds both entries occupied replaces the jump partial */
    case 4:
      restart_block(release, release + 1300);
      restart_dump(RESTART_TARGET, 0, 0, release + 700, 0);
      {
        trk_dump_t dump;
        random_dump(RESTART_TARGET, 1, 0, &dump);
        dump.flags = (dump.flags & ~TRK_FLAG_START) | TRK_FLAG_PARTIAL | TRK_FLAG_JUMPED;
        schedule_dump(&dump, release + 710, 1);
      }
      schedule_restart(RESTART_TARGET, release + 900);
      restart_dump(RESTART_TARGET, 1, 1, release + 1000, 0);
      bench.expected_dump_drops[RESTART_TARGET >> 3]++;
      restart_dump(RESTART_TARGET, 0, 0, release + 2500, 0);
      bench.directed_done[1] = 1;
      return 0;

    /* a restart with no START after it leaves the channel stale */
    case 5:
      schedule_restart(RESTART_RUNNING, release);
      restart_dump(RESTART_RUNNING, 0, 0, release + 100, 0);
      schedule_request(2, RESTART_RUNNING, 0, release + 200);
      bench.directed_done[2] = 1;
      return 0;

    /* two restarts, then the START dump of the first: it and the full dump
       of its run are stale, a request between them is ignored, and only the
       START dump of the second restart ends the stale state */
    case 6: {
      int first = (bench.channels[RESTART_TARGET].tag + 1) & 15;
      trk_dump_t dump;
      schedule_restart(RESTART_TARGET, release);
      schedule_restart(RESTART_TARGET, release + 50);
      random_dump(RESTART_TARGET, 1, 1, &dump);
      dump.flags |= TRK_FLAG_START | TRK_FLAG_PARTIAL;
      schedule_dump_run(&dump, release + 100, first);
      random_dump(RESTART_TARGET, 0, 0, &dump);
      dump.flags &= ~(TRK_FLAG_START | TRK_FLAG_PARTIAL);
      schedule_dump_run(&dump, release + 300, first);
      schedule_request(1, RESTART_TARGET, 1, release + 500);
      schedule_request(2, RESTART_TARGET, 1, release + 510);
      restart_dump(RESTART_TARGET, 1, 1, release + 800, 0);
      restart_dump(RESTART_TARGET, 0, 0, release + 2000, 0);
      schedule_request(1, RESTART_TARGET, 2, release + 2800);
      restart_dump(RESTART_TARGET, 0, 0, release + 4000, 0);
      bench.directed_done[3] = 1;
      return 0;
    }

    default:
      return 1;
  }
}

static int finish_restart(void) {
  for (int i = 0; i < 4; i++)
    if (!bench.directed_done[i]) fail("restart case %d did not run", i);
  printf("trk_restart: %d stale dump records, %d runs with the update withheld, %d requests ignored\n",
         bench.stale_records, bench.withheld_records, bench.ignored_requests);
  if (bench.stale_records < 3) fail("%d stale dump records, at least 3 expected", bench.stale_records);
  if (bench.withheld_records != 1) fail("%d withheld updates, 1 expected", bench.withheld_records);
  if (bench.ignored_requests < 3) fail("%d requests ignored, at least 3 expected", bench.ignored_requests);
  return 0;
}

/* dpi */

#ifdef __cplusplus
extern "C" {
#endif

int tb_init(const char *test, int seed) {
  memset(&bench, 0, sizeof(bench));
  if (!strcmp(test, "trk_exact")) bench.test = TEST_EXACT;
  else if (!strcmp(test, "trk_pullin")) bench.test = TEST_PULLIN;
  else if (!strcmp(test, "trk_worst")) bench.test = TEST_WORST;
  else if (!strcmp(test, "trk_jitter")) bench.test = TEST_JITTER;
  else if (!strcmp(test, "trk_s4")) bench.test = TEST_S4;
  else if (!strcmp(test, "trk_coh")) bench.test = TEST_COH;
  else if (!strcmp(test, "trk_coh_gps")) bench.test = TEST_COH_GPS;
  else if (!strcmp(test, "trk_cn0")) bench.test = TEST_CN0;
  else if (!strcmp(test, "trk_cn0_gps")) {
    bench.test = TEST_CN0;
    cn0.gps = 1;
  }
  else if (!strcmp(test, "trk_restart")) bench.test = TEST_RESTART;
  else return 1;
  signal_rng_seed(&bench.rng, (uint64_t)(uint32_t)seed + 0x5eedull * bench.test);
  signal_rng_seed(&bench.verify_rng, (uint64_t)(uint32_t)seed + 0x7e11f1edull);
  for (int c = 0; c < CHANNELS; c++) bench.verified[c] = 1;
  printf("%s: seed %d\n", test, seed);
  for (int c = 0; c < CHANNELS; c++) trk_loop_reset(&bench.channels[c].model);
  bench.reset_cycles = 8;
  if (bench.test == TEST_EXACT) setup_exact();
  if (bench.test == TEST_PULLIN) setup_pullin();
  if (bench.test == TEST_WORST) setup_worst();
  if (bench.test == TEST_JITTER) setup_jitter();
  if (bench.test == TEST_S4) setup_s4();
  if (bench.test == TEST_COH) setup_coh(0);
  if (bench.test == TEST_COH_GPS) setup_coh(1);
  if (bench.test == TEST_CN0) setup_cn0(cn0.gps);
  if (bench.test == TEST_RESTART) setup_restart();
  bench.cfg_changed = 1;
  return 0;
}

int tb_reset_request(void) { return bench.reset_cycles > 0; }

static int scenario(uint64_t now) {
  switch (bench.test) {
    case TEST_EXACT: return scenario_exact(now);
    case TEST_PULLIN: return scenario_pullin(now);
    case TEST_WORST: return scenario_worst(now);
    case TEST_S4: return scenario_s4(now);
    case TEST_COH:
    case TEST_COH_GPS: return scenario_coh(now);
    case TEST_CN0: return scenario_cn0(now);
    case TEST_RESTART: return scenario_restart(now);
    default: return scenario_jitter(now);
  }
}

int tb_cycle(long long cycle) {
  bench.cycle = (uint64_t)cycle;

  if (bench.reset_cycles > 0) {
    bench.reset_cycles--;
    if (bench.reset_cycles == 0 && bench.reset_dump_pending) {
      trk_dump_t dump;
      random_dump(5, 0, 1, &dump);
      schedule_dump(&dump, bench.cycle, 0);
      bench.reset_dump_pending = 0;
    }
    bench.last_activity = bench.cycle;
    return 0;
  }

  /* directed phases that act inside a round */
  if (bench.test == TEST_EXACT && bench.phase == 1 && bench.update_order_count == 1 && !bench.directed_done[1]) {
    int target = (bench.update_order[0] + 16) % CHANNELS;
    channel_t *channel = &bench.channels[target];
    trk_dump_t dump;
    random_dump(target, 1, 0, &dump);
    schedule_dump(&dump, bench.cycle + 1, 0);
    random_dump(target, chance(50), 0, &dump);
    dump.flags &= ~TRK_FLAG_START;
    schedule_dump(&dump, bench.cycle + 2, 1);
    bench.expected_dump_drops[target >> 3]++;
    channel->break_next = 1;
    bench.directed_done[1] = 1;
    bench.phase = 0;
  }
  if (bench.test == TEST_EXACT && bench.phase == 2) {
    int injected = 0;
    for (int e = 0; e < ENGINES; e++) injected += bench.inject_count[e];
    if (injected == 0 && ++bench.phase_round > 40) {
      bench.evt_hold_low = 0;
      bench.phase = 0;
    }
  }
  if (bench.test == TEST_EXACT && bench.phase == 3 && bench.cycle >= (uint64_t)bench.phase_round) {
    bench.reset_cycles = 4 + below(4);
    bench.reset_dump_pending = 1;
    bench.request_count = 0;
    for (int e = 0; e < ENGINES; e++) bench.send_count[e] = bench.inject_count[e] = 0;
    reset_bench_state();
    bench.feed_armed = 0;
    bench.phase = 0;
    bench.directed_done[3] = 1;
    return 0;
  }

  if (!outstanding()) {
    if (bench.cycle - bench.last_activity >= IDLE_CYCLES) {
      int done;
      check_quiet();
      done = scenario(bench.cycle);
      if (getenv("TRK_TRACE")) printf("trace: cycle %llu round %d\n", (unsigned long long)bench.cycle, bench.round);
      bench.last_activity = bench.cycle;
      if (done) return 1;
    }
  } else if (bench.cycle - bench.last_activity > STALL_CYCLES) {
    int missing = 0;
    for (int c = 0; c < CHANNELS; c++) missing += bench.channels[c].count + bench.channels[c].event_count;
    fail("no output for %d cycles with %d dumps or events outstanding", STALL_CYCLES, missing);
    for (int c = 0; c < CHANNELS; c++) {
      channel_t *channel = &bench.channels[c];
      for (int i = 0; i < channel->count; i++) {
        entry_t *entry = &channel->entries[(channel->head + i) % QUEUE];
        printf("waiting: channel %d dump at %llu flags %02x record %s update %s\n", c,
               (unsigned long long)entry->dump.first_index, entry->dump.flags, entry->record_seen ? "seen" : "missing",
               entry->partial ? "none" : entry->update_seen ? "seen" : "missing");
      }
      for (int i = 0; i < channel->event_count; i++)
        printf("waiting: channel %d lock event %02x\n", c,
               channel->events[(channel->event_head + i) % EVENT_QUEUE].code);
    }
    for (int e = 0; e < ENGINES; e++)
      if (bench.expected_engine_count[e])
        printf("waiting: engine %d: %d engine events, %d overruns\n", e, bench.expected_engine_count[e],
               bench.seen_event_drops[e]);

    /* drop what never came and go on, so the later rounds still run */
    for (int c = 0; c < CHANNELS; c++) {
      bench.channels[c].count = 0;
      bench.channels[c].event_count = 0;
    }
    for (int e = 0; e < ENGINES; e++) bench.expected_engine_count[e] = bench.seen_event_drops[e] = 0;
    bench.last_activity = bench.cycle;
    if (++bench.stalls > 40) return 1;
  }
  return 0;
}

int tb_dump(int engine, int *channel, svBitVecVal *sums, long long *first_index, int *length, long long *code_phase,
            int *epoch, int *second, int *jumps, int *slews, int *code_rate, int *carr_rate, int *flags,
            int *run) {
  send_t *send;
  const trk_dump_t *dump;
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
  {
    channel_t *target = &bench.channels[dump->channel];
    if (send->run >= 0) {
      *run = send->run;
    } else {
      if (dump->flags & TRK_FLAG_START) target->live_tag = target->tag;
      *run = target->live_tag;
    }
  }
  if (!send->drop) expect_dump(dump, *run);
  bench.last_dump_cycle = bench.cycle + 1;
  bench.last_activity = bench.cycle;
  return 1;
}

int tb_cfg_changed(void) {
  int changed = bench.cfg_changed;
  bench.cfg_changed = 0;
  return changed;
}

int tb_cfg_word(int channel, int word) { return (int)bench.channels[channel].cfg[word]; }

void tb_sync(int *done, int *polarity, int *sec_code, int *verified) {
  uint32_t d = 0, p = 0, v = 0;
  for (int c = 0; c < CHANNELS; c++) {
    d |= (uint32_t)(bench.sync_done[c] & 1) << c;
    p |= (uint32_t)(bench.sync_polarity[c] & 1) << c;
    v |= (uint32_t)(bench.verified[c] & 1) << c;
  }
  *done = (int)d;
  *polarity = (int)p;
  *sec_code = (int)bench.sec_code;
  *verified = (int)v;
}

/* the feed carries every dump taken from a slot, in the order of each channel's dumps */
void tb_feed(int channel_index, int flags, const svBitVecVal *sums, long long first_index, int length, int epoch,
             int second, int jumps, int slews) {
  channel_t *channel;
  entry_t *entry = NULL;
  const trk_dump_t *dump;
  int same;

  if (bench.feed_armed) {
    uint64_t gap = bench.cycle - bench.last_feed;
    if (bench.feed_gap == 0 || gap < bench.feed_gap) bench.feed_gap = gap;
    if (gap < FEED_GAP) fail("feed beats %llu cycles apart, at least %d expected", (unsigned long long)gap, FEED_GAP);
  }
  bench.last_feed = bench.cycle;
  bench.feed_armed = 1;
  bench.feeds_seen++;
  if (channel_index >= CHANNELS) {
    fail("feed beat for channel %d", channel_index);
    return;
  }
  channel = &bench.channels[channel_index];
  for (int i = 0; i < channel->count; i++) {
    entry_t *candidate = &channel->entries[(channel->head + i) % QUEUE];
    if (!candidate->feed_seen && !candidate->stale) {
      entry = candidate;
      break;
    }
  }
  if (!entry) {
    fail("channel %d: feed beat for first index %llu without a waiting dump", channel_index,
         (unsigned long long)first_index);
    return;
  }
  entry->feed_seen = 1;
  dump = &entry->dump;
  same = (uint32_t)flags == (dump->flags & 0xff) && (uint64_t)first_index == dump->first_index &&
         (uint32_t)length == (dump->length & 0x3ffff) && (uint32_t)epoch == (dump->epoch & 0x1f) &&
         (uint32_t)second == (dump->second & 0xffff) && (uint32_t)jumps == (dump->jumps & 0xff) &&
         (uint32_t)slews == (dump->slews & 0xff);
  for (int i = 0; i < 12; i++) same = same && (int32_t)sums[i] == dump->sums[i];
  bench.checks++;
  if (!same)
    fail("channel %d: feed beat for first index %llu flags %02x does not match the dump at %llu flags %02x",
         channel_index, (unsigned long long)first_index, flags, (unsigned long long)dump->first_index, dump->flags);
  if (dump->flags & TRK_FLAG_START) channel->stale = 0;
  if (bench.restart_on_feed == channel_index + 1 && !entry->partial) {
    schedule_restart(channel_index, bench.cycle + 10);
    bench.restart_on_feed = 0;
  }
}

void tb_requests(int *bj_valid, int *bj_channel, int *bj_dir, int *step_valid, int *step_channel, int *step_dir) {
  int bump_taken = 0;
  int step_taken = 0;
  *bj_valid = *bj_channel = *bj_dir = 0;
  *step_valid = *step_channel = *step_dir = 0;
  if (bench.reset_cycles > 0) return;
  if (bench.hold_active) {
    *bj_valid = 1;
    *bj_channel = bench.hold_channel;
    *bj_dir = bench.hold_dir;
    bump_taken = 1;
  }
  for (int i = 0; i < bench.request_count;) {
    request_t *request = &bench.requests[i];
    int take = request->release <= bench.cycle &&
               ((request->kind == 1 && !bump_taken) || (request->kind == 2 && !step_taken));
    if (take) {
      int ignored = bench.channels[request->channel].stale;
      bench.ignored_requests += ignored;
      if (request->kind == 1) {
        *bj_valid = 1;
        *bj_channel = request->channel;
        *bj_dir = request->dir;
        if (!ignored) trk_loop_bump(&bench.channels[request->channel].model, request->dir);
        bump_taken = 1;
      } else {
        *step_valid = 1;
        *step_channel = request->channel;
        *step_dir = request->dir;
        if (!ignored) trk_loop_step(&bench.channels[request->channel].model, request->dir);
        step_taken = 1;
      }
      bench.requests[i] = bench.requests[--bench.request_count];
      bench.last_activity = bench.cycle;
    } else {
      i++;
    }
  }
}

int tb_engine_event(int engine, int *channel, int *code, long long *index) {
  engine_event_t *event;
  if (bench.reset_cycles > 0 || bench.inject_count[engine] == 0) return 0;
  event = &bench.injects[engine][bench.inject_head[engine]];
  if (event->release > bench.cycle) return 0;
  bench.inject_head[engine] = (bench.inject_head[engine] + 1) % EVENT_QUEUE;
  bench.inject_count[engine]--;
  *channel = event->channel;
  *code = event->code;
  *index = (long long)event->index;
  if (bench.expected_engine_count[engine] < EVENT_QUEUE) {
    bench.expected_engine[engine][(bench.expected_engine_head[engine] + bench.expected_engine_count[engine]++) %
                                  EVENT_QUEUE] = *event;
  }
  bench.last_activity = bench.cycle;
  return 1;
}

void tb_restart(int *valid, int *channel_index, int *run) {
  *valid = *channel_index = *run = 0;
  if (bench.reset_cycles > 0) return;
  for (int i = 0; i < bench.restart_count; i++) {
    if (bench.restarts[i].release > bench.cycle) continue;
    *valid = 1;
    *channel_index = bench.restarts[i].channel;
    restart_channel(bench.restarts[i].channel);
    *run = bench.channels[bench.restarts[i].channel].tag;
    bench.restarts[i] = bench.restarts[--bench.restart_count];
    bench.last_activity = bench.cycle;
    return;
  }
}

void tb_ready(int *rec_ready, int *evt_ready) {
  *rec_ready = bench.cycle < bench.rec_block_until ? 0 : chance(bench.rec_ready_percent);
  *evt_ready = bench.evt_hold_low ? 0 : chance(bench.evt_ready_percent);
}

void tb_update(int engine, int channel, int code_rate, int carr_rate, int jump, long long not_before) {
  bench.last_activity = bench.cycle;
  check_update(engine, channel, (uint32_t)code_rate, (uint32_t)carr_rate, jump, (uint64_t)not_before);
}

void tb_record_beat(long long data, int last) {
  bench.last_activity = bench.cycle;
  if (bench.record_beats < TRK_RECORD_WORDS) bench.record[bench.record_beats] = (uint64_t)data;
  bench.record_beats++;
  if (last != (bench.record_beats == TRK_RECORD_WORDS))
    fail("record beat %d: last is %d", bench.record_beats - 1, last);
  if (last || bench.record_beats == TRK_RECORD_WORDS) {
    if (bench.record_beats == TRK_RECORD_WORDS) check_record(bench.record);
    bench.record_beats = 0;
  }
}

void tb_event_beat(long long data, int last) {
  bench.last_activity = bench.cycle;
  if (bench.event_beats < TRK_EVENT_WORDS) bench.event[bench.event_beats] = (uint64_t)data;
  bench.event_beats++;
  if (last != (bench.event_beats == TRK_EVENT_WORDS)) fail("event beat %d: last is %d", bench.event_beats - 1, last);
  if (last || bench.event_beats == TRK_EVENT_WORDS) {
    if (bench.event_beats == TRK_EVENT_WORDS) check_event(bench.event);
    bench.event_beats = 0;
  }
}

void tb_overrun(int dump_mask, int event_mask) {
  for (int e = 0; e < ENGINES; e++) {
    if ((dump_mask >> e) & 1) bench.seen_dump_drops[e]++;
    if ((event_mask >> e) & 1) bench.seen_event_drops[e]++;
  }
}

void tb_status(const svBitVecVal *status) {
  for (int c = 0; c < CHANNELS; c++) bench.status[c] = (status[c / 2] >> (16 * (c & 1))) & 0xffff;
}

int tb_finish(void) {
  if (bench.test == TEST_PULLIN) finish_pullin();
  if (bench.test == TEST_WORST) finish_worst();
  if (bench.test == TEST_JITTER) finish_jitter();
  if (bench.test == TEST_S4) finish_s4();
  if (bench.test == TEST_COH || bench.test == TEST_COH_GPS) finish_coh();
  if (bench.test == TEST_CN0) finish_cn0();
  if (bench.test == TEST_RESTART) finish_restart();
  if (bench.test == TEST_EXACT) {
    for (int i = 0; i < 4; i++)
      if (!bench.directed_done[i]) fail("directed case %d did not run", i);
    if (bench.lock_events_seen == 0) fail("no lock event was produced");
    if (bench.verify_held == 0) fail("no run had its code lock held back by bj_verified");
    printf("trk_exact: %d runs held back by bj_verified, closest feed beats %llu cycles apart\n", bench.verify_held,
           (unsigned long long)bench.feed_gap);
  }
  if (bench.errors) {
    printf("mismatches: %d updates; record words of full dumps", bench.update_errors);
    for (int w = 0; w < TRK_RECORD_WORDS; w++) printf(" %d", bench.word_errors[0][w]);
    printf("; of partial dumps");
    for (int w = 0; w < TRK_RECORD_WORDS; w++) printf(" %d", bench.word_errors[1][w]);
    printf("\n");
  }
  if (bench.feeds_seen == 0 && bench.records_seen > 0) fail("no feed beat");
  printf("%d updates, %d dump records, %d feed beats, %d event records, %d comparisons, %d errors\n",
         bench.updates_seen, bench.records_seen, bench.feeds_seen, bench.events_seen, bench.checks, bench.errors);
  return bench.errors == 0;
}

const char *tb_reason(void) { return bench.reason; }

#ifdef __cplusplus
}
#endif
