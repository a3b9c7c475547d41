#include <math.h>
#include <stdio.h>
#include <string.h>

#include "dm_dpi.h"
#include "dm_model.h"

#define CMD_LEAD 4
#define START_LEAD 64
#define SLEW_LEAD 64
#define LENGTH_CAP 262143
#define SPACING_MAX 0x8000u
#define E1_CHIPS 4092
#define GPS_CHIPS 1023
#define E1_SECONDARY 25
#define GPS_SECONDARY 20
#define E1_SLOTS 100
#define HALF_CHIP 0x80000000ll
#define RUN_TAGS 16
#define TAG_SPANS 32
#define SPAN_OPEN UINT64_MAX

/*
 * A dump's tag is live while it waits in a dm_trk entry. The model does not
 * time the loop processor's reads, so an entry may be read at once or up to
 * the cycle budget of 13,248 cycles (1,656 samples) after the last dump of a
 * sample, plus the cycles of the close beats that hold the feed. Within this
 * many samples of its boundary a dump's tag decides nothing.
 */
#define ENTRY_SAMPLES 2500

/*
 * ch_state and the command's arrival fall somewhere in a sample, and a run
 * counts as live for 32 cycles (four samples) after it stops, so a command
 * this close to the edges of a span is not decided by the model.
 */
#define SPAN_MARGIN 2

#define SPAN_RUN 0
#define SPAN_START 1
#define SPAN_DUMP 2
#define TAG_ACCEPTED 0
#define TAG_REFUSED 1
#define TAG_UNDECIDED 2

typedef __int128 wide_t;

/* the samples over which a tag of a channel is live, as a run, a START held, or a dump in a dm_trk entry */
typedef struct {
  int kind;
  uint32_t tag;
  uint64_t from;
  uint64_t until;
} tag_span_t;

typedef struct {
  int valid;
  int effective;
  uint64_t index;
  uint64_t start_index;
  code_phase_t phase;
  uint32_t carr_phase;
  uint32_t code_rate;
  int32_t carr_rate;
  uint64_t mode;
  uint32_t run;
} start_command;

typedef struct {
  int valid;
  int older;
  uint64_t index;
  uint64_t mode;
  int slot_change;
  loop_set_t set;
} mode_command;

typedef struct {
  int valid;
  int older;
  uint64_t index;
  int64_t move;
} slew_command;

typedef struct {
  int valid;
  int older;
  uint64_t index;
} stop_command;

typedef struct {
  int running;
  int waiting;
  int length;
  int period;
  wide_t phase;
  int crossing;
  uint32_t code_rate;
  int32_t carr_rate;
  uint64_t carrier;
  uint64_t mode;
  uint32_t jumps;
  uint32_t slews;
  uint32_t late_count;
  uint32_t issued;
  uint32_t run;

  int integrating;
  int partial_at_start;
  dump_t acc;

  start_command start;
  stop_command stop;
  mode_command mode_cmd;
  slew_command slew;
  int update_valid;
  update_t update;
  int pending_jump;

  tag_span_t spans[TAG_SPANS];
  int span_count;
  int run_span;
  int start_span;
  int refused;
} channel_t;

static channel_t channels[MODEL_CHANNELS];
static int engine_faults;
static char engine_fault_reason[256];

static void engine_fault(const char *reason) {
  if (engine_faults++ == 0) snprintf(engine_fault_reason, sizeof(engine_fault_reason), "%s", reason);
}

static int span_open(channel_t *ch, int kind, uint32_t tag, uint64_t from, uint64_t until) {
  tag_span_t *span;
  if (ch->span_count == TAG_SPANS) {
    int k;
    for (k = 1; k < TAG_SPANS; k++) ch->spans[k - 1] = ch->spans[k];
    ch->span_count--;
    if (ch->run_span >= 0) ch->run_span--;
    if (ch->start_span >= 0) ch->start_span--;
  }
  span = &ch->spans[ch->span_count];
  span->kind = kind;
  span->tag = tag;
  span->from = from;
  span->until = until;
  return ch->span_count++;
}

static void span_close(channel_t *ch, int *index, uint64_t until) {
  if (*index >= 0) ch->spans[*index].until = until;
  *index = -1;
}

/*
 * Is tag N live for a START or STOP written in sample c? A run counts from
 * its first sample to four samples after the sample in which it stops, a START
 * from its write to the sample that cancels, replaces or begins it, and a dump
 * may count from its boundary for ENTRY_SAMPLES.
 */
static int tag_state(const channel_t *ch, uint32_t tag, uint64_t c) {
  int maybe = 0;
  int k;
  for (k = 0; k < ch->span_count; k++) {
    const tag_span_t *span = &ch->spans[k];
    uint64_t sure_from;
    uint64_t sure_until;
    uint64_t maybe_from;
    uint64_t maybe_until;
    if (span->tag != tag) continue;
    if (span->kind == SPAN_DUMP) {
      if (c + SPAN_MARGIN >= span->from && c <= span->from + ENTRY_SAMPLES) maybe = 1;
      continue;
    }
    if (span->kind == SPAN_RUN) {
      sure_from = span->from + SPAN_MARGIN;
      sure_until = span->until == SPAN_OPEN ? SPAN_OPEN : span->until + 4 - SPAN_MARGIN;
      maybe_until = span->until == SPAN_OPEN ? SPAN_OPEN : span->until + 4 + SPAN_MARGIN;
    } else {
      sure_from = span->from + 1;
      sure_until = span->until == SPAN_OPEN ? SPAN_OPEN : span->until - SPAN_MARGIN;
      maybe_until = span->until == SPAN_OPEN ? SPAN_OPEN : span->until + SPAN_MARGIN;
    }
    maybe_from = span->from > SPAN_MARGIN ? span->from - SPAN_MARGIN : 0;
    if (c >= sure_from && c <= sure_until) return TAG_REFUSED;
    if (c >= maybe_from && c <= maybe_until) maybe = 1;
  }
  return maybe ? TAG_UNDECIDED : TAG_ACCEPTED;
}

/* the dump of a boundary, whose tag waits in a dm_trk entry until the loop processor reads it */
static void dump_emitted(channel_t *ch, const dump_t *dump, uint64_t boundary) {
  (void)span_open(ch, SPAN_DUMP, dump->run, boundary, boundary);
}
static uint64_t next_index;
static uint32_t code_memory[MODEL_CODE_WORDS];
static int cos_table[64];
static int sin_table[64];
static int tables_ready;

void model_code_store(int word, uint32_t value) {
  if (word >= 0 && word < MODEL_CODE_WORDS) code_memory[word] = value;
}

static int word_base(int slot) { return slot < E1_SLOTS ? 128 * slot : 12800 + 32 * (slot - E1_SLOTS); }

int model_code_chip(int slot, int chip) {
  int word;
  if (slot < 0 || slot > 131) return 1;
  word = word_base(slot) + (chip >> 5);
  if (word >= MODEL_CODE_WORDS) return 1;
  return ((code_memory[word] >> (chip & 31)) & 1) ? -1 : 1;
}

static void build_tables(void) {
  int k;
  for (k = 0; k < 64; k++) {
    double angle = 2.0 * 3.14159265358979323846 * (k + 0.5) / 64.0;
    cos_table[k] = (int)lround(31.0 * cos(angle));
    sin_table[k] = (int)lround(31.0 * sin(angle));
  }
  tables_ready = 1;
}

static int mode_pilot_replica(uint64_t mode) { return (int)(mode & 3); }
static int mode_data_replica(uint64_t mode) { return (int)((mode >> 2) & 3); }
static int mode_pilot_slot(uint64_t mode) { return (int)((mode >> 4) & 0xff); }
static int mode_data_slot(uint64_t mode) { return (int)((mode >> 12) & 0xff); }

static uint32_t clamp_spacing(uint64_t value) {
  uint32_t spacing = (uint32_t)(value & 0xffff);
  return spacing > SPACING_MAX ? SPACING_MAX : spacing;
}

static uint64_t clamp_mode(uint64_t mode) {
  uint64_t early = clamp_spacing(mode >> 20);
  uint64_t very_early = clamp_spacing(mode >> 36);
  mode &= ~((uint64_t)0xffffffff << 20);
  return mode | (early << 20) | (very_early << 36);
}

static wide_t modulus(const channel_t *ch) { return (((wide_t)65536 * ch->period * ch->length) << 32); }

static wide_t wrap(const channel_t *ch, wide_t value) {
  wide_t m = modulus(ch);
  value %= m;
  if (value < 0) value += m;
  return value;
}

static wide_t phase_of(const channel_t *ch, code_phase_t p) {
  wide_t chips = ((wide_t)p.second * ch->period + p.code_count) * ch->length + p.chip;
  return wrap(ch, (chips << 32) + p.fraction);
}

static code_phase_t digits(const channel_t *ch, wide_t phase) {
  code_phase_t p;
  wide_t chips = phase >> 32;
  wide_t periods = chips / ch->length;
  p.fraction = (uint32_t)(phase & 0xffffffffu);
  p.chip = (uint32_t)(chips % ch->length);
  p.code_count = (uint32_t)(periods % ch->period);
  p.second = (uint32_t)((periods / ch->period) & 0xffff);
  return p;
}

static int level(int replica, int slot, int chip, uint32_t fraction) {
  int c = model_code_chip(slot, chip);
  int sa = fraction < 0x80000000u ? 1 : -1;
  int sb = ((((uint64_t)fraction * 12) >> 32) & 1) ? -1 : 1;
  switch (replica) {
    case 0: return 4 * c;
    case 1: return 4 * c * sa;
    case 2: return c * (3 * sa + sb);
    default: return c * (3 * sa - sb);
  }
}

/* tap at the prompt plus offset (2^-32 chip, within half a chip either way) */
static void tap_phase(const channel_t *ch, code_phase_t prompt, int64_t offset, int *chip, uint32_t *fraction) {
  int64_t sum = (int64_t)prompt.fraction + offset;
  int carry = 0;
  if (sum >= (int64_t)1 << 32) carry = 1;
  if (sum < 0) carry = -1;
  *fraction = (uint32_t)sum;
  *chip = ((int)prompt.chip + carry + ch->length) % ch->length;
}

static void clear_pending_after_stop(channel_t *ch) {
  ch->mode_cmd.valid = 0;
  ch->slew.valid = 0;
  ch->update_valid = 0;
  ch->pending_jump = 0;
}

/* a STOP that ends the run just before a pending START takes effect keeps a MODE or SLEW written after the START */
static void clear_older_than_start(channel_t *ch) {
  if (ch->mode_cmd.older) ch->mode_cmd.valid = 0;
  if (ch->slew.older) ch->slew.valid = 0;
  ch->update_valid = 0;
  ch->pending_jump = 0;
}

static void emit_idle_latch(int channel, uint64_t index) {
  latch_t latch;
  memset(&latch, 0, sizeof(latch));
  latch.channel = channel;
  latch.index = index;
  model_emit_latch(&latch);
}

static dump_t finish_integration(const channel_t *ch, int ends_at_cap) {
  dump_t dump = ch->acc;
  if (ch->partial_at_start || ends_at_cap) dump.flags |= DUMP_PARTIAL;
  return dump;
}

static void begin_integration(channel_t *ch, int channel, uint64_t index, uint32_t flags, int partial) {
  memset(&ch->acc, 0, sizeof(ch->acc));
  ch->acc.channel = channel;
  ch->acc.first_index = index;
  ch->acc.phase = digits(ch, ch->phase);
  ch->acc.jumps = ch->jumps;
  ch->acc.slews = ch->slews;
  ch->acc.code_rate = ch->code_rate;
  ch->acc.carr_rate = ch->carr_rate;
  ch->acc.flags = flags | (ch->length == GPS_CHIPS ? DUMP_GPS : 0);
  ch->acc.run = ch->run;
  ch->partial_at_start = partial;
  ch->integrating = 1;
}

static void integrate(channel_t *ch, code_phase_t prompt, int sample_i, int sample_q) {
  int k = (int)(((uint32_t)ch->carrier) >> 26);
  int yi = sample_i * cos_table[k] + sample_q * sin_table[k];
  int yq = sample_q * cos_table[k] - sample_i * sin_table[k];
  int64_t early = (int64_t)clamp_spacing(ch->mode >> 20) << 16;
  int64_t very_early = (int64_t)clamp_spacing(ch->mode >> 36) << 16;
  int64_t offsets[5];
  int pilot_replica = mode_pilot_replica(ch->mode);
  int pilot_slot = mode_pilot_slot(ch->mode);
  int levels[6];
  int tap;

  offsets[0] = very_early;
  offsets[1] = early;
  offsets[2] = 0;
  offsets[3] = -early;
  offsets[4] = -very_early;
  for (tap = 0; tap < 5; tap++) {
    int chip;
    uint32_t fraction;
    tap_phase(ch, prompt, offsets[tap], &chip, &fraction);
    levels[tap] = level(pilot_replica, pilot_slot, chip, fraction);
  }
  levels[5] = level(mode_data_replica(ch->mode), mode_data_slot(ch->mode), (int)prompt.chip, prompt.fraction);

  for (tap = 0; tap < 6; tap++) {
    ch->acc.sums[2 * tap] = (int32_t)((uint32_t)ch->acc.sums[2 * tap] + (uint32_t)(yi * levels[tap]));
    ch->acc.sums[2 * tap + 1] = (int32_t)((uint32_t)ch->acc.sums[2 * tap + 1] + (uint32_t)(yq * levels[tap]));
  }
  ch->acc.length++;
}

static void emit_running_latch(const channel_t *ch, int channel, uint64_t index, code_phase_t prompt) {
  latch_t latch;
  memset(&latch, 0, sizeof(latch));
  latch.channel = channel;
  latch.index = index;
  latch.phase = prompt;
  latch.carrier = (ch->carrier >> 16) & 0xffffffffffffull;
  latch.code_rate = ch->code_rate;
  latch.carr_rate = ch->carr_rate;
  latch.slews = ch->slews;
  latch.jumps = ch->jumps;
  latch.running = 1;
  latch.gps = ch->length == GPS_CHIPS;
  model_emit_latch(&latch);
}

static void begin_run(channel_t *ch, uint64_t n) {
  int slot = mode_pilot_slot(ch->start.mode);
  span_close(ch, &ch->start_span, n);
  ch->run_span = span_open(ch, SPAN_RUN, ch->start.run, n, SPAN_OPEN);
  ch->length = slot < E1_SLOTS ? E1_CHIPS : GPS_CHIPS;
  ch->period = slot < E1_SLOTS ? E1_SECONDARY : GPS_SECONDARY;
  ch->phase = phase_of(ch, ch->start.phase);
  ch->carrier = ch->start.carr_phase;
  ch->code_rate = ch->start.code_rate;
  ch->carr_rate = ch->start.carr_rate;
  ch->mode = ch->start.mode;
  ch->run = ch->start.run;
  ch->jumps = 0;
  ch->slews = 0;
  ch->late_count = 0;
  ch->crossing = 0;
  ch->running = 1;
  ch->waiting = 0;
  ch->start.valid = 0;
}

static void channel_sample(int channel, uint64_t n, int sample_i, int sample_q, int latch_now) {
  channel_t *ch = &channels[channel];
  int first_of_run = 0;
  int boundary;
  uint32_t flags = 0;
  int partial = 0;
  code_phase_t prompt;
  uint32_t old_chip;

  if (ch->start.valid && !ch->start.effective && n >= ch->start.index + CMD_LEAD) {
    if (ch->running) span_close(ch, &ch->run_span, n);
    ch->running = 0;
    ch->integrating = 0;
    if (ch->mode_cmd.valid && ch->mode_cmd.older) ch->mode_cmd.valid = 0;
    if (ch->slew.valid && ch->slew.older) ch->slew.valid = 0;
    if (ch->stop.valid && ch->stop.older) ch->stop.valid = 0;
    ch->update_valid = 0;
    ch->pending_jump = 0;
    ch->start.effective = 1;
    ch->waiting = 1;
  }

  /* a STOP older than the pending START cancels nothing */
  if (!ch->running && ch->stop.valid && n >= ch->stop.index + CMD_LEAD) {
    if (!(ch->stop.older && ch->start.valid)) {
      if (ch->start.valid) span_close(ch, &ch->start_span, n);
      ch->start.valid = 0;
      ch->waiting = 0;
      clear_pending_after_stop(ch);
    }
    ch->stop.valid = 0;
  }

  if (ch->waiting && ch->start.valid && n == ch->start.start_index) {
    begin_run(ch, n);
    first_of_run = 1;
  }

  if (!ch->running) {
    if (latch_now) emit_idle_latch(channel, n);
    return;
  }

  boundary = first_of_run || ch->crossing || (ch->integrating && ch->acc.length >= LENGTH_CAP);

  if (first_of_run) {
    flags |= DUMP_START;
    partial = 1;
    if (ch->mode_cmd.valid && !ch->mode_cmd.slot_change && n >= ch->mode_cmd.index + CMD_LEAD) {
      ch->mode = ch->mode_cmd.mode;
      ch->mode_cmd.valid = 0;
      flags |= DUMP_MODE_APPLIED;
      model_emit_mode_applied(channel, &ch->mode_cmd.set);
    }
  } else if (boundary) {
    int ends_at_cap = !ch->crossing;
    int ending_partial = ch->partial_at_start || ends_at_cap;
    wide_t move = 0;
    int moved = 0;

    dump_t finished = finish_integration(ch, ends_at_cap);

    /* the loop run of this dump ends long after the boundary, so its update
       is handed over only after the pending registers have applied */
    if (ch->stop.valid && n >= ch->stop.index + CMD_LEAD) {
      span_close(ch, &ch->run_span, n);
      ch->running = 0;
      ch->integrating = 0;
      ch->stop.valid = 0;
      if (ch->start.valid && !ch->start.effective) {
        clear_older_than_start(ch);
      } else {
        clear_pending_after_stop(ch);
      }
      dump_emitted(ch, &finished, n);
      trk_dump(&finished);
      if (latch_now) emit_idle_latch(channel, n);
      return;
    }

    if (ch->mode_cmd.valid && !ch->mode_cmd.slot_change && n >= ch->mode_cmd.index + CMD_LEAD) {
      ch->mode = ch->mode_cmd.mode;
      ch->mode_cmd.valid = 0;
      flags |= DUMP_MODE_APPLIED;
      model_emit_mode_applied(channel, &ch->mode_cmd.set);
    }

    if (ch->update_valid && n >= ch->update.not_before) {
      ch->code_rate = ch->update.code_rate;
      ch->carr_rate = ch->update.carr_rate;
      if (ch->acc.first_index >= ch->update.not_before) {
        flags |= DUMP_LATE_UPDATE;
        ch->late_count = (ch->late_count + 1) & 0xff;
        model_emit_event(channel, EVT_UPDATE_LATE, n, NULL);
      }
      if (ch->update.jump != 0) ch->pending_jump = ch->update.jump;
      ch->update_valid = 0;
    }

    if (!ending_partial) {
      int slew_due = ch->slew.valid && n >= ch->slew.index + SLEW_LEAD;
      int switch_pending = ch->mode_cmd.valid && ch->mode_cmd.slot_change;
      int switch_due = switch_pending && n >= ch->mode_cmd.index + SLEW_LEAD;
      int apply_slew = slew_due && (!switch_pending || switch_due);
      int apply_switch = switch_due && (!ch->slew.valid || slew_due);

      if (ch->pending_jump != 0) {
        move += ch->pending_jump == 1 ? HALF_CHIP : -HALF_CHIP;
        ch->jumps = (ch->jumps + 1) & 0xff;
        ch->pending_jump = 0;
        flags |= DUMP_JUMPED;
        moved = 1;
      }
      if (apply_slew) {
        move += ch->slew.move;
        ch->slews = (ch->slews + 1) & 0xff;
        ch->slew.valid = 0;
        flags |= DUMP_SLEWED;
        moved = 1;
      }
      if (apply_switch) {
        ch->mode = ch->mode_cmd.mode;
        ch->mode_cmd.valid = 0;
        flags |= DUMP_MODE_APPLIED;
        model_emit_mode_applied(channel, &ch->mode_cmd.set);
      }
      if (moved) {
        wide_t whole = (wide_t)ch->length << 32;
        wide_t rest = move % whole;
        if (rest != 0) partial = 1;
        ch->phase = wrap(ch, ch->phase + move);
      }
    }
    dump_emitted(ch, &finished, n);
    trk_dump(&finished);
  }

  if (boundary) begin_integration(ch, channel, n, flags, partial);

  prompt = digits(ch, ch->phase);
  integrate(ch, prompt, sample_i, sample_q);
  if (latch_now) emit_running_latch(ch, channel, n, prompt);

  old_chip = prompt.chip;
  ch->phase = wrap(ch, ch->phase + ch->code_rate);
  ch->crossing = old_chip == (uint32_t)(ch->length - 1) && digits(ch, ch->phase).chip == 0;
  ch->carrier += (uint64_t)(int64_t)ch->carr_rate;
}

void engine_reset(void) {
  int channel;
  memset(channels, 0, sizeof(channels));
  for (channel = 0; channel < MODEL_CHANNELS; channel++) {
    channels[channel].run_span = -1;
    channels[channel].start_span = -1;
  }
  next_index = 0;
  engine_faults = 0;
  engine_fault_reason[0] = 0;
  if (!tables_ready) build_tables();
}

/* a START or STOP written in sample index: 0 taken, 1 refused for its run tag, 2 not decided by the model */
int model_run_tag_check(int channel, long long index) {
  const channel_t *ch;
  if (channel < 0 || channel >= MODEL_CHANNELS) return TAG_ACCEPTED;
  ch = &channels[channel];
  return tag_state(ch, (ch->issued + 1) % RUN_TAGS, (uint64_t)index);
}

int model_run_refusals(int channel) {
  if (channel < 0 || channel >= MODEL_CHANNELS) return 0;
  return channels[channel].refused;
}

int model_engine_faults(void) { return engine_faults; }
const char *model_engine_fault_reason(void) { return engine_fault_reason; }

/*
 * A command with the sample index of its write. Every accepted START and STOP
 * takes the channel's next run tag and sends the run pulse, which restarts the
 * channel in the loop processor and closes its open symbol record. A START
 * refused as late, and a START or STOP whose new tag is live, change nothing.
 * Returns 0 for a refused command.
 */
static int run_tag_refused(channel_t *ch, int channel, uint64_t index) {
  int state = tag_state(ch, (ch->issued + 1) % RUN_TAGS, index);
  if (state == TAG_UNDECIDED) {
    char reason[160];
    snprintf(reason, sizeof(reason), "a START or STOP of channel %d in sample %llu came while tag %u may or may not be live",
             channel, (unsigned long long)index, (ch->issued + 1) % RUN_TAGS);
    engine_fault(reason);
  }
  if (state != TAG_REFUSED) return 0;
  ch->refused++;
  model_emit_event(channel, EVT_RUN_REFUSED, index, NULL);
  regs_run_refused(channel);
  return 1;
}

int engine_command(int op, int channel, uint64_t index, uint64_t start_index, code_phase_t phase,
                   uint32_t carr_phase, uint32_t code_rate, int32_t carr_rate, uint64_t mode, int64_t slew,
                   const loop_set_t *set) {
  channel_t *ch;
  if (channel < 0 || channel >= MODEL_CHANNELS) return 0;
  ch = &channels[channel];

  switch (op) {
    case OP_START:
      if (start_index < index + START_LEAD) {
        model_emit_event(channel, EVT_START_LATE, index, NULL);
        regs_start_late(channel);
        return 0;
      }
      if (run_tag_refused(ch, channel, index)) return 0;
      ch->issued = (ch->issued + 1) % RUN_TAGS;
      model_emit_run(channel, ch->issued);
      span_close(ch, &ch->start_span, index);
      ch->start_span = span_open(ch, SPAN_START, ch->issued, index, SPAN_OPEN);
      ch->start.run = ch->issued;
      ch->start.valid = 1;
      ch->start.effective = 0;
      ch->start.index = index;
      ch->start.start_index = start_index;
      ch->start.phase = phase;
      ch->start.carr_phase = carr_phase;
      ch->start.code_rate = code_rate;
      ch->start.carr_rate = carr_rate;
      ch->start.mode = clamp_mode(mode);
      ch->mode_cmd.older = 1;
      ch->slew.older = 1;
      ch->stop.older = 1;
      break;

    case OP_STOP:
      if (run_tag_refused(ch, channel, index)) return 0;
      ch->issued = (ch->issued + 1) % RUN_TAGS;
      model_emit_run(channel, ch->issued);
      ch->stop.valid = 1;
      ch->stop.older = 0;
      ch->stop.index = index;
      break;

    case OP_MODE: {
      uint64_t before = (ch->start.valid) ? ch->start.mode : ch->mode;
      mode = clamp_mode(mode);

      /* the swap set of the replaced slots is fetched again, so the pending slew waits for it */
      if (ch->mode_cmd.valid && ch->mode_cmd.slot_change && ch->mode_cmd.index < index && ch->slew.valid &&
          ch->slew.index < index) {
        ch->slew.index = index;
      }
      ch->mode_cmd.valid = 1;
      ch->mode_cmd.older = 0;
      ch->mode_cmd.index = index;
      ch->mode_cmd.mode = mode;
      ch->mode_cmd.slot_change =
          mode_pilot_slot(mode) != mode_pilot_slot(before) || mode_data_slot(mode) != mode_data_slot(before);
      if (set) {
        ch->mode_cmd.set = *set;
      } else {
        memset(&ch->mode_cmd.set, 0, sizeof(ch->mode_cmd.set));
      }
      break;
    }

    case OP_SLEW:
      ch->slew.valid = 1;
      ch->slew.older = 0;
      ch->slew.index = index;
      ch->slew.move = slew;
      break;

    default:
      break;
  }
  return 1;
}

void engine_update(const update_t *update) {
  channel_t *ch;
  if (update->channel < 0 || update->channel >= MODEL_CHANNELS) return;
  ch = &channels[update->channel];
  ch->update = *update;
  ch->update_valid = 1;
}

extern void sync_slew_sample(uint64_t index) __attribute__((weak));

int engine_slew_pending(int channel) {
  if (channel < 0 || channel >= MODEL_CHANNELS) return 0;
  return channels[channel].slew.valid;
}

uint32_t engine_run_issued(int channel) {
  if (channel < 0 || channel >= MODEL_CHANNELS) return 0;
  return channels[channel].issued;
}

void engine_sample(uint64_t index, int sample_i, int sample_q, int latch_now) {
  int channel;
  if (sync_slew_sample) sync_slew_sample(index);
  for (channel = 0; channel < MODEL_CHANNELS; channel++) channel_sample(channel, index, sample_i, sample_q, latch_now);
  next_index = index + 1;
}

/* the count-th code-epoch boundary from now, with the rate in force held throughout */
long long model_boundary_after(int channel, int count) {
  const channel_t *ch;
  wide_t epoch_length;
  wide_t position;
  uint64_t index = next_index;
  int k;
  if (channel < 0 || channel >= MODEL_CHANNELS || count < 1) return -1;
  ch = &channels[channel];
  if (!ch->running || ch->code_rate == 0) return -1;
  epoch_length = (wide_t)ch->length << 32;
  position = ch->phase % epoch_length;
  for (k = 0; k < count; k++) {
    wide_t samples = (epoch_length - position + ch->code_rate - 1) / ch->code_rate;
    if (k == 0 && ch->crossing) samples = 0;
    index += (uint64_t)samples;
    position = (position + samples * ch->code_rate) % epoch_length;
    if (k == 0 && ch->crossing) position = ch->phase % epoch_length;
  }
  return (long long)index;
}

/* the boundary that ends the running integration */
long long model_next_boundary(int channel) { return model_boundary_after(channel, 1); }

int model_channel_running(int channel) {
  if (channel < 0 || channel >= MODEL_CHANNELS) return 0;
  return channels[channel].running;
}

int engine_running(int channel) { return channels[channel].running; }

/* CH_STATUS bits 0 to 3: RUNNING, START_PENDING, SLEW_PENDING, MODE_PENDING */
int model_channel_state(int channel) {
  const channel_t *ch;
  if (channel < 0 || channel >= MODEL_CHANNELS) return 0;
  ch = &channels[channel];
  return ch->running | ch->start.valid << 1 | ch->slew.valid << 2 | ch->mode_cmd.valid << 3;
}

void engine_channel_state(int channel, code_phase_t *phase, uint64_t *carrier, uint32_t *code_rate,
                          int32_t *carr_rate) {
  const channel_t *ch = &channels[channel];
  *phase = digits(ch, ch->phase);
  *carrier = ch->carrier;
  *code_rate = ch->code_rate;
  *carr_rate = ch->carr_rate;
}
