#include <string.h>

#include "dm_model.h"
#include "dm_dpi.h"

#define BJ_WINDOW_MAX 8191
#define BJ_FREEZE_LIMIT 8
#define BJ_CN0_FLOOR 320
#define BJ_CN0_STEP 32

#define EVT_BJ_JUMP 0x30
#define EVT_BJ_PASSED 0x31
#define EVT_BJ_FAILED 0x32

enum { BJ_VERIFY, BJ_PASSED, BJ_FAILED };

typedef struct {
  uint32_t config;
  int enable;
  int replica;
  uint32_t mode;
} bj_config_t;

typedef struct {
  int early;
  int late;
  int frozen;
  uint32_t stored_jumps;
  int age;
  int verify;
  int run;
  int window;
  uint32_t requests;
  int direction;
  int timeout;
} bj_channel_t;

static bj_channel_t state[MODEL_CHANNELS];
static bj_config_t active[MODEL_CHANNELS];
static int verify_failures;

static void clear_channel(bj_channel_t *ch) { memset(ch, 0, sizeof(*ch)); }

void bj_reset(void) {
  int channel;
  for (channel = 0; channel < MODEL_CHANNELS; channel++) clear_channel(&state[channel]);
  memset(active, 0, sizeof(active));
  verify_failures = 0;
}

/* CH_BJ, BJ_ENABLE and PILOT_REPLICA become active with the rest of the channel's loop fields */
static void bj_config_active(int channel, uint32_t ch_bj, uint32_t ch_mode) {
  if (channel < 0 || channel >= MODEL_CHANNELS) return;
  active[channel].config = ch_bj & 0xffff;
  active[channel].enable = (int)((ch_mode >> 24) & 1);
  active[channel].replica = (int)(ch_mode & 3);
  active[channel].mode = ch_mode;
}

int chan_secondary_select(int channel) { return (int)((active[channel].mode >> 20) & 3); }

uint32_t bj_status(int channel) {
  const bj_channel_t *ch = &state[channel];
  return (uint32_t)(ch->verify == BJ_PASSED) | (uint32_t)(ch->verify == BJ_FAILED) << 1 |
         (uint32_t)ch->frozen << 2 | (uint32_t)ch->timeout << 3 | (uint32_t)(ch->direction & 3) << 4 |
         (ch->requests & 0xff) << 8;
}

int bj_verified(int channel) { return state[channel].verify == BJ_PASSED || !active[channel].enable; }

static int bj_verify_failures(void) { return verify_failures; }

static int msb(uint32_t value) {
  int index = 0;
  while (value >>= 1) index++;
  return index;
}

typedef struct {
  uint32_t very_early;
  uint32_t prompt;
  uint32_t very_late;
  int shift;
} bj_powers_t;

static void powers(const int32_t *sums, bj_powers_t *out) {
  static const int taps[6] = {0, 1, 4, 5, 8, 9};
  int64_t scaled[6];
  uint32_t bits = 0;
  int k;
  int p;

  for (k = 0; k < 6; k++) bits |= (uint32_t)(sums[taps[k]] ^ (sums[taps[k]] >> 31));
  p = msb(bits);
  out->shift = p > 14 ? p - 14 : 0;
  for (k = 0; k < 6; k++) scaled[k] = (int64_t)(sums[taps[k]] >> out->shift);
  out->very_early = (uint32_t)(scaled[0] * scaled[0] + scaled[1] * scaled[1]);
  out->prompt = (uint32_t)(scaled[2] * scaled[2] + scaled[3] * scaled[3]);
  out->very_late = (uint32_t)(scaled[4] * scaled[4] + scaled[5] * scaled[5]);
}

static void emit(int channel, int code, const dump_t *dump, int direction, int early, int late,
                 const bj_powers_t *p, uint32_t trk_word, const bj_config_t *cfg) {
  record_t record;
  const bj_channel_t *ch = &state[channel];
  memset(&record, 0, sizeof(record));
  record.ring = RING_EVENT;
  record.words = 8;
  record.word[0] = REC_EVENT | (uint64_t)(code & 0xff) << 16 | (uint64_t)(channel & 0xff) << 24;
  record.word[1] = dump->first_index + dump->length;
  record.word[2] = (uint64_t)(direction & 3) | (uint64_t)(dump->jumps & 0xff) << 8 |
                   (uint64_t)(dump->slews & 0xff) << 16 | (uint64_t)(early & 0x3f) << 24 |
                   (uint64_t)(late & 0x3f) << 32 | (uint64_t)(bj_status(channel) & 0xffff) << 48;
  record.word[3] = (uint64_t)p->very_early | (uint64_t)p->prompt << 32;
  record.word[4] = (uint64_t)p->very_late | (uint64_t)(p->shift & 0x1f) << 32 | (uint64_t)(trk_word & 0xffff) << 48;
  record.word[5] = (uint64_t)(cfg->config & 0xffff) | (uint64_t)(cfg->replica & 3) << 16 |
                   (uint64_t)(ch->run & 0x1f) << 20 | (uint64_t)(ch->window & 0x1fff) << 32 |
                   (uint64_t)(dump->length & 0x3ffff) << 46;
  model_emit_chan_record(&record);
  if (code == EVT_BJ_JUMP) regs_irq_event(18, record.word[1]);
  if (code == EVT_BJ_FAILED) regs_irq_event(19, record.word[1]);
}

/* one feed beat; returns the jump requested from it (0 none, 1 +0.5 chip, 2 -0.5 chip) */
int bj_feed(const dump_t *dump, uint32_t trk_word) {
  int channel = dump->channel;
  bj_channel_t *ch;
  bj_config_t cfg;
  bj_powers_t p;
  int was_frozen;
  int threshold;
  int pass;
  int window_limit;
  int early;
  int late;
  int request = 0;
  int code = 0;

  if (channel < 0 || channel >= MODEL_CHANNELS) return 0;
  ch = &state[channel];
  cfg = active[channel];

  if (dump->flags & DUMP_START) clear_channel(ch);

  was_frozen = ch->frozen;
  if (ch->frozen) {
    if ((dump->jumps & 0xff) != ch->stored_jumps) {
      ch->frozen = 0;
      ch->early = 0;
      ch->late = 0;
      ch->run = 0;
    } else if (++ch->age >= BJ_FREEZE_LIMIT) {
      ch->frozen = 0;
      ch->timeout = 1;
      ch->early = 0;
      ch->late = 0;
      ch->run = 0;
    }
  } else if (dump->flags & DUMP_JUMPED) {
    ch->early = 0;
    ch->late = 0;
    ch->run = 0;
  }

  if (dump->flags & (DUMP_MODE_APPLIED | DUMP_SLEWED)) {
    ch->early = 0;
    ch->late = 0;
    ch->run = 0;
  }

  if (was_frozen || (dump->flags & DUMP_PARTIAL)) return 0;
  if (!cfg.enable) {
    ch->early = 0;
    ch->late = 0;
    ch->run = 0;
    return 0;
  }

  /* decision */
  powers(dump->sums, &p);
  threshold = (cfg.config & 0x1f) ? (int)(cfg.config & 0x1f) : 32;
  pass = ((cfg.config >> 5) & 0xf) ? (int)((cfg.config >> 5) & 0xf) : 16;
  window_limit = 32 << ((cfg.config >> 9) & 7);

  if (cfg.replica == 0) {
    early = 0;
    late = 0;
  } else {
    int early_win = p.very_early > p.prompt && p.very_early > p.very_late;
    int late_win = p.very_late > p.prompt && p.very_late > p.very_early;
    int lower_early = ch->early - 1 < 0 ? 0 : ch->early - 1;
    int lower_late = ch->late - 1 < 0 ? 0 : ch->late - 1;
    early = early_win ? ch->early + 1 : (lower_early < threshold - 1 ? lower_early : threshold - 1);
    late = late_win ? ch->late + 1 : (lower_late < threshold - 1 ? lower_late : threshold - 1);
    if (early_win && early >= threshold) request = DM_MODEL_JUMP_LATE;
    if (late_win && late >= threshold) request = DM_MODEL_JUMP_EARLY;
  }

  if (request) {
    ch->frozen = 1;
    ch->stored_jumps = dump->jumps & 0xff;
    ch->age = 0;
    ch->early = 0;
    ch->late = 0;
    ch->run = 0;
    ch->requests = (ch->requests + 1) & 0xff;
    ch->direction = request;
    code = EVT_BJ_JUMP;
  } else {
    ch->early = early;
    ch->late = late;
  }

  /* handoff verification */
  if (ch->verify == BJ_VERIFY) {
    int floor = BJ_CN0_FLOOR + BJ_CN0_STEP * (int)((cfg.config >> 12) & 0xf);
    int qualifies = p.prompt > p.very_early && p.prompt > p.very_late && (int)(trk_word & 0x3ff) >= floor;
    if (ch->window < BJ_WINDOW_MAX) ch->window++;
    ch->run = qualifies ? ch->run + 1 : 0;
    if (ch->run >= pass) {
      ch->verify = BJ_PASSED;
      code = EVT_BJ_PASSED;
    } else if (ch->window >= window_limit && !request) {
      ch->verify = BJ_FAILED;
      verify_failures++;
      code = EVT_BJ_FAILED;
    }
  }

  if (code) emit(channel, code, dump, code == EVT_BJ_JUMP ? request : 0, early, late, &p, trk_word, &cfg);
  return request;
}

/* the loop processor's verification and carrier-step inputs, where the loop model offers them */
extern void trk_set_verified(int channel, int verified) __attribute__((weak));
extern void trk_set_step(int channel, int dir) __attribute__((weak));

static uint32_t status_before[MODEL_CHANNELS];
static int run_jump[MODEL_CHANNELS];
static int verified_at_dispatch[MODEL_CHANNELS];
static int chan_faults;
static char chan_fault_text[160];

static void chan_fault(const char *text) {
  if (chan_faults++ == 0) strncpy(chan_fault_text, text, sizeof(chan_fault_text) - 1);
}

int chan_fault_count(void) { return chan_faults; }

const char *chan_fault_reason(void) { return chan_fault_text; }

void chan_reset(void) {
  bj_reset();
  sync_reset();
  memset(status_before, 0, sizeof(status_before));
  memset(run_jump, 0, sizeof(run_jump));
  memset(verified_at_dispatch, 0, sizeof(verified_at_dispatch));
  chan_faults = 0;
  chan_fault_text[0] = 0;
}

void chan_set_step(int channel, int dir) {
  if (trk_set_step)
    trk_set_step(channel, dir);
  else
    chan_fault("a carrier step was requested, and the loop model has no step input");
}

/* the feed beat rebuilt from the correlator-dump record of the same dump */
static void dump_from_record(const record_t *record, dump_t *dump) {
  int k;
  memset(dump, 0, sizeof(*dump));
  dump->channel = (int)((record->word[0] >> 16) & 0xff);
  dump->flags = (uint32_t)((record->word[0] >> 9) & 0x3f) | (uint32_t)((record->word[0] >> 30) & 1) << 6;
  dump->first_index = record->word[1];
  dump->length = (uint32_t)(record->word[2] & 0x3ffff);
  dump->jumps = (uint32_t)((record->word[2] >> 24) & 0xff);
  dump->slews = (uint32_t)((record->word[2] >> 32) & 0xff);
  dump->phase.code_count = (uint32_t)((record->word[2] >> 40) & 0x1f);
  dump->phase.second = (uint32_t)((record->word[2] >> 48) & 0xffff);
  dump->code_rate = (uint32_t)record->word[3];
  dump->carr_rate = (int32_t)(uint32_t)(record->word[3] >> 32);
  dump->phase.fraction = (uint32_t)record->word[4];
  dump->phase.chip = (uint32_t)((record->word[4] >> 32) & 0xfff);
  for (k = 0; k < 6; k++) {
    dump->sums[2 * k] = (int32_t)(uint32_t)record->word[5 + k];
    dump->sums[2 * k + 1] = (int32_t)(uint32_t)(record->word[5 + k] >> 32);
  }
}

/*
 * Called with every correlator-dump record after the loop run of its dump.
 * The feed beat comes while the run is still going, so both units see the
 * status word of the previous run, and a jump requested here leaves with
 * this run's update, whose jump field is patched into the record.
 */
void chan_dump_record(record_t *record) {
  dump_t dump;
  int channel;
  int jump;

  dump_from_record(record, &dump);
  channel = dump.channel;
  if (channel < 0 || channel >= MODEL_CHANNELS) return;
  run_jump[channel] = 0;

  /* a full dump recorded without a run is stale and never reaches the feed */
  if (!(dump.flags & DUMP_PARTIAL) && record->word[14] == 0) {
    status_before[channel] = trk_status(channel);
    return;
  }
  verified_at_dispatch[channel] = bj_verified(channel);

  jump = bj_feed(&dump, status_before[channel]);
  if (jump) {
    run_jump[channel] = jump;
    record->word[14] = (record->word[14] & ~(3ull << 51)) | (uint64_t)jump << 51;
  }
  sync_queue_drain();
  sync_feed(&dump, status_before[channel]);
  regs_chan_status(0, channel, dump.first_index + dump.length, bj_status(channel));
  regs_chan_status(1, channel, dump.first_index + dump.length, sync_status(channel));

  status_before[channel] = trk_status(channel);
  if (trk_set_verified) trk_set_verified(channel, bj_verified(channel));
}

void chan_run(int channel) {
  if (channel >= 0 && channel < MODEL_CHANNELS) sync_run(channel);
}

void chan_update(update_t *update) {
  if (update->channel >= 0 && update->channel < MODEL_CHANNELS && run_jump[update->channel])
    update->jump = run_jump[update->channel];
}

/* lock events carry word 14 of the run's record */
void chan_event(int channel, int code, uint64_t *words) {
  if (channel < 0 || channel >= MODEL_CHANNELS || code < EVT_CODE_LOCK || code > EVT_PHASE_UNLOCK) return;
  if (run_jump[channel]) words[0] = (words[0] & ~(3ull << 51)) | (uint64_t)run_jump[channel] << 51;
  if (code == EVT_CODE_LOCK && !trk_set_verified && !verified_at_dispatch[channel])
    chan_fault("the loop model gained code lock on a channel that the bump-jump unit has not verified");
}

/* the set of the applied MODE, once the register page has made it active */
void chan_mode_applied(int channel, const loop_set_t *set) {
  bj_config_active(channel, set->ch_bj, set->ch_mode);
  if (trk_set_verified) trk_set_verified(channel, bj_verified(channel));
}

/* firmware's START (1) of a channel, taken with the page as the command saw it; a refused START changes nothing.
   An APPLY reaches the unit with its MODE command. */
void model_chan_command(int channel, int command) {
  uint32_t base = 0x11000 + 0x80 * (uint32_t)channel;
  if (channel < 0 || channel >= MODEL_CHANNELS) return;
  if (command == 1 && !regs_start_refused(channel)) bj_config_active(channel, regs_value(base + 0x10), regs_value(base + 0x08));
}

int model_bj_status(int channel) {
  if (channel < 0 || channel >= MODEL_CHANNELS) return 0;
  return (int)bj_status(channel);
}

int model_bj_failures(void) { return bj_verify_failures(); }

int model_sync_status(int channel) {
  if (channel < 0 || channel >= MODEL_CHANNELS) return 0;
  return (int)sync_status(channel);
}

int model_sync_slews(void) { return sync_slews_sent(); }

void model_sync_slew_arrival(long long index) { sync_slew_arrival((uint64_t)index); }

int model_sync_request_unseen(void) { return sync_request_unseen(); }

int model_sync_open_symbols(int channel) {
  if (channel < 0 || channel >= MODEL_CHANNELS) return 0;
  return sync_open_symbols(channel);
}

long long model_sync_next_number(int channel) {
  if (channel < 0 || channel >= MODEL_CHANNELS) return 0;
  return (long long)sync_next_number(channel);
}

int model_chan_faults(void) { return chan_fault_count(); }

const char *model_chan_fault_reason(void) { return chan_fault_reason(); }
