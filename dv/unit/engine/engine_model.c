/* Sample-level model of one correlator engine, written from doc/engine.rst.
 * The code phase is kept as one integer Phi modulo M = 2^16 S L 2^32, so moves and
 * rate steps are plain additions here, unlike the digit arithmetic of the design. */
#include <math.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define CHANNELS 8
#define CMD_LEAD 4
#define SLEW_LEAD 64
#define START_LEAD 64
#define LENGTH_MAX 262143
#define CODE_WORDS 13824
#define QUEUE 4096
#define HISTORY 8
#define RUN_TAIL 32

typedef unsigned __int128 u128;
typedef __int128 s128;

enum { OP_START = 1, OP_STOP = 2, OP_SLEW = 3, OP_MODE = 4 };
/* decision bits of model_command, above the four bits of the tag */
enum {
  DECIDE_ACCEPTED = 0x10,
  DECIDE_LATE = 0x20,
  DECIDE_REFUSED = 0x40,
  DECIDE_RUNNING = 0x80,
  DECIDE_PENDING = 0x100,
  DECIDE_WAITING = 0x200,
  DECIDE_ENTRY = 0x400,
  DECIDE_AMBIGUOUS = 0x800,
  DECIDE_MISMATCH = 0x1000
};
enum { F_PARTIAL = 1, F_START = 2, F_MODE = 4, F_LATE = 8, F_JUMPED = 16, F_SLEWED = 32, F_GPS = 64 };

struct mode {
  int pilot_replica, data_replica, pilot_slot, data_slot;
  uint32_t early, very;
};

struct channel {
  int running, waiting, start_pend;
  int issue, start_tag, run_tag;
  int64_t start_thresh, start_index;
  u128 start_phi_digits[4]; /* N, K, C, F */
  uint32_t start_carr, start_code_rate, start_carr_rate;
  struct mode start_mode;

  int stop_pend, stop_old;
  int64_t stop_thresh;
  int mode_pend, mode_old, mode_slot;
  int64_t mode_thresh, mode_index;
  struct mode mode_value;
  int slew_pend, slew_old;
  int64_t slew_thresh, slew_value;
  int upd_pend, upd_jump;
  uint32_t upd_code_rate, upd_carr_rate;
  int64_t upd_not_before, upd_visible;
  int jump_pend;

  int long_code;
  u128 phi;
  uint64_t carr;
  uint32_t code_rate, carr_rate;
  int jumps, slews, late_count;
  struct mode mode;
  int crossed;

  int64_t first;
  int length;
  u128 first_phi;
  int first_jumps, first_slews, flags;
  uint32_t first_code_rate, first_carr_rate;
  int32_t sums[12];
};

struct dump_record {
  int channel, length, epoch, second, jumps, slews, flags, run;
  int64_t first, phase;
  uint32_t code_rate, carr_rate;
  int32_t sums[12];
};

struct latch_record {
  int channel;
  int64_t index;
  uint32_t words[8];
};

struct event_record {
  int channel, code;
  int64_t index;
};

struct run_record {
  int channel, tag;
};

/* what ch_state and the tags show of a channel, before and after its decisions of a sample */
struct snapshot {
  int64_t index;
  int running, holding, pending, run_tag, start_tag;
};

static uint32_t code_memory[CODE_WORDS];
static struct channel ch[CHANNELS];
static struct dump_record dumps[QUEUE];
static struct latch_record latches[QUEUE];
static struct event_record events[QUEUE];
static struct run_record runs[QUEUE];
static int late_pulses[QUEUE];
static int dump_head, dump_tail, latch_head, latch_tail, event_head, event_tail, run_head, run_tail;
static int late_head, late_tail;
static struct snapshot before[HISTORY][CHANNELS], after[HISTORY][CHANNELS];
static const struct snapshot reset_state = {0, 0, 0, 0, 0, 0};
static int64_t first_sample;


static int code_length(int long_code) { return long_code ? 1023 : 4092; }
static int secondary_length(int long_code) { return long_code ? 20 : 25; }
static u128 modulus(int long_code) {
  return ((u128)65536 * secondary_length(long_code) * code_length(long_code)) << 32;
}

static struct mode decode_mode(uint64_t word) {
  struct mode m;
  m.pilot_replica = word & 3;
  m.data_replica = (word >> 2) & 3;
  m.pilot_slot = (word >> 4) & 255;
  m.data_slot = (word >> 12) & 255;
  m.early = (word >> 20) & 0xffff;
  m.very = (word >> 36) & 0xffff;
  if (m.early > 0x8000) m.early = 0x8000;
  if (m.very > 0x8000) m.very = 0x8000;
  return m;
}

static int table_cos(int k) { return (int)lround(31.0 * cos(2.0 * M_PI * (k + 0.5) / 64.0)); }
static int table_sin(int k) { return (int)lround(31.0 * sin(2.0 * M_PI * (k + 0.5) / 64.0)); }

static int code_bit(int slot, int chip) {
  int base = slot < 100 ? 128 * slot : 12800 + 32 * (slot - 100);
  return (code_memory[(base + (chip >> 5)) % CODE_WORDS] >> (chip & 31)) & 1;
}

static int replica_level(int replica, int bit, uint32_t u) {
  int c = bit ? -1 : 1;
  int sa = (u >> 31) ? -1 : 1;
  int sb = ((((uint64_t)u * 12) >> 32) & 1) ? -1 : 1;
  switch (replica) {
    case 0: return 4 * c;
    case 1: return 4 * c * sa;
    case 2: return c * (3 * sa + sb);
    default: return c * (3 * sa - sb);
  }
}

static void digits(const struct channel *c, u128 phi, uint32_t *f, int *chip, int *k, int *n) {
  int l = code_length(c->long_code), s = secondary_length(c->long_code);
  u128 chips = phi >> 32;
  *f = (uint32_t)phi;
  *chip = (int)(chips % l);
  *k = (int)((chips / l) % s);
  *n = (int)((chips / l / s) & 0xffff);
}

static u128 add_move(const struct channel *c, u128 phi, s128 move) {
  s128 m = (s128)modulus(c->long_code);
  s128 r = ((s128)phi + move) % m;
  if (r < 0) r += m;
  return (u128)r;
}

static void clear_for_stop(struct channel *c) {
  c->mode_pend = 0;
  c->slew_pend = 0;
  c->upd_pend = 0;
  c->jump_pend = 0;
}

static void push_event(int channel, int code, int64_t index) {
  struct event_record *e = &events[event_tail++ % QUEUE];
  e->channel = channel;
  e->code = code;
  e->index = index;
}

/* an accepted START or STOP takes the next tag of its channel */
static int issue_tag(int channel, struct channel *c) {
  struct run_record *r = &runs[run_tail++ % QUEUE];
  c->issue = (c->issue + 1) & 15;
  r->channel = channel;
  r->tag = c->issue;
  return c->issue;
}

static void emit_dump(int s, struct channel *c, int cap_only) {
  struct dump_record *d = &dumps[dump_tail++ % QUEUE];
  uint32_t f;
  int chip, k, n;
  digits(c, c->first_phi, &f, &chip, &k, &n);
  d->channel = s;
  d->first = c->first;
  d->length = c->length;
  d->phase = ((int64_t)chip << 32) | f;
  d->epoch = k;
  d->second = n;
  d->jumps = c->first_jumps;
  d->slews = c->first_slews;
  d->code_rate = c->first_code_rate;
  d->carr_rate = c->first_carr_rate;
  d->flags = c->flags | (cap_only ? F_PARTIAL : 0);
  d->run = c->run_tag;
  memcpy(d->sums, c->sums, sizeof d->sums);
}

static void integrate(int s, struct channel *c, int64_t index, int sample_i, int sample_q, int latch,
                      int restart) {
  static const int sign[5] = {1, 1, 0, -1, -1};
  uint32_t f;
  int chip, k, n, t, l = code_length(c->long_code);
  int kk = (int)((uint32_t)c->carr >> 26);
  int yi = sample_i * table_cos(kk) + sample_q * table_sin(kk);
  int yq = sample_q * table_cos(kk) - sample_i * table_sin(kk);

  digits(c, c->phi, &f, &chip, &k, &n);
  if (restart) memset(c->sums, 0, sizeof c->sums);
  for (t = 0; t < 6; t++) {
    int64_t offset = 0, position;
    int tap_chip, level;
    uint32_t u;
    if (t == 0 || t == 4) offset = (int64_t)c->mode.very << 16;
    if (t == 1 || t == 3) offset = (int64_t)c->mode.early << 16;
    if (t < 5) offset *= sign[t];
    position = ((int64_t)chip << 32) + f + offset;
    if (position < 0) position += (int64_t)l << 32;
    if (position >= ((int64_t)l << 32)) position -= (int64_t)l << 32;
    tap_chip = (int)(position >> 32);
    u = (uint32_t)position;
    if (t < 5) {
      level = replica_level(c->mode.pilot_replica, code_bit(c->mode.pilot_slot, tap_chip), u);
    } else {
      level = replica_level(c->mode.data_replica, code_bit(c->mode.data_slot, tap_chip), u);
    }
    c->sums[2 * t] = (int32_t)((uint32_t)c->sums[2 * t] + (uint32_t)(yi * level));
    c->sums[2 * t + 1] = (int32_t)((uint32_t)c->sums[2 * t + 1] + (uint32_t)(yq * level));
  }

  if (latch) {
    struct latch_record *r = &latches[latch_tail++ % QUEUE];
    uint64_t carrier = c->carr >> 16;
    r->channel = s;
    r->index = index;
    r->words[0] = f;
    r->words[1] = (uint32_t)chip | ((uint32_t)k << 12) | ((uint32_t)(n & 0x7fff) << 17);
    r->words[2] = (uint32_t)carrier;
    r->words[3] = (uint32_t)(carrier >> 32) | (c->code_rate << 16);
    r->words[4] = (c->code_rate >> 16) | (c->carr_rate << 16);
    r->words[5] = (c->carr_rate >> 16) | ((uint32_t)c->slews << 16) | ((uint32_t)c->jumps << 24);
    r->words[6] = 1u | ((uint32_t)c->long_code << 1);
    r->words[7] = 0;
  }

  /* advance into the next sample */
  c->crossed = (chip == l - 1) && ((uint64_t)f + c->code_rate >= ((uint64_t)1 << 32));
  c->phi = add_move(c, c->phi, c->code_rate);
  c->carr += (uint64_t)(int64_t)(int32_t)c->carr_rate;
  c->length++;
}

void model_reset(void) {
  int k, s;
  memset(ch, 0, sizeof ch);
  dump_head = dump_tail = latch_head = latch_tail = event_head = event_tail = 0;
  run_head = run_tail = 0;
  late_head = late_tail = 0;
  for (k = 0; k < HISTORY; k++) {
    for (s = 0; s < CHANNELS; s++) before[k][s].index = after[k][s].index = -1;
  }
  first_sample = -1;
}

static void take_snapshots(struct snapshot *row, int64_t n) {
  int s;
  for (s = 0; s < CHANNELS; s++) {
    const struct channel *c = &ch[s];
    row[s].index = n;
    row[s].running = c->running;
    row[s].holding = c->start_pend || c->waiting;
    row[s].pending = c->start_pend;
    row[s].run_tag = c->run_tag;
    row[s].start_tag = c->start_tag;
  }
}

static const struct snapshot *find_snapshot(struct snapshot table[HISTORY][CHANNELS], int s,
                                            int64_t n) {
  const struct snapshot *p;
  /* before the first sample out of reset every channel shows its reset state */
  if (first_sample < 0 || n < first_sample) return &reset_state;
  p = &table[n % HISTORY][s];
  return p->index == n ? p : 0;
}

/* Live tags, from the channel's state in the samples around the command. A command of sample
 * c arrives in cycles t0(c) + 2 to t0(c) + 9, where ch_state shows the state before or after
 * the channel's decisions of sample c, and its 32 cycles of running look back into sample
 * c - 4. The cycle of the change within a sample is not fixed, so the run rule takes since,
 * the cycles from the last cycle in which the bench saw ch_state show the channel running to
 * the arrival cycle. The bench has seen ch_state up to the command's write, three or four
 * cycles before the arrival. A run that it saw must be one of the model's, and it must have
 * seen a run of sample c - 2 or of sample c - 1 before its decisions (a mismatch). A run that
 * begins at sample c - 1 shows by t0(c) + 2, and one that begins at c is not decided. */
static int rule_running(int s, int64_t c, int tag, int64_t since, int *ambiguous,
                        int *mismatch) {
  int64_t n;
  int shown = 0, live = 0;
  for (n = c - 4; n <= c; n++) {
    const struct snapshot *p[2];
    int k;
    p[0] = find_snapshot(before, s, n);
    p[1] = find_snapshot(after, s, n);
    for (k = 0; k < 2; k++) {
      int running = p[k] && p[k]->running;
      shown |= running;
      if (running && p[k]->run_tag == tag) live = 1;
      if (since <= RUN_TAIL || !running) continue;
      if (n == c - 2 || (n == c - 1 && k == 0)) *mismatch = 1;
      if (n == c - 1 && k == 1 && p[k]->run_tag == tag) return 1;
      if (n == c && k == 1 && p[k]->run_tag == tag) *ambiguous = 1;
    }
  }
  if (since > RUN_TAIL) return 0;
  if (!shown) *mismatch = 1;
  return live;
}

static int rule_holding(int s, int64_t c, int tag, int *ambiguous, int *pending) {
  const struct snapshot *p = find_snapshot(before, s, c);
  const struct snapshot *q = find_snapshot(after, s, c);
  int live_p = p && p->holding && p->start_tag == tag;
  int live_q = q && q->holding && q->start_tag == tag;
  *pending = live_p && p->pending;
  if (p && q && live_p == live_q) return live_p;
  if (live_p || live_q || ch[s].start_tag == tag) *ambiguous = 1;
  return 0;
}

static int rule_entry(int entries, int tag) {
  int occupied0 = (entries >> 4) & 1, occupied1 = (entries >> 9) & 1;
  return (occupied0 && (entries & 15) == tag) || (occupied1 && ((entries >> 5) & 15) == tag);
}

void model_code(int address, int word) {
  if (address >= 0 && address < CODE_WORDS) code_memory[address] = (uint32_t)word;
}

/* Called after model_sample(index), so a command changes the pending state from sample
 * index + 1 on for every channel. entries is the channel's {occupied, tag} pair of both
 * dm_trk entries as trk_slot_tags shows it in the arrival cycle, and since the cycles from
 * the last running cycle that ch_state showed to the arrival cycle. The result holds the tag
 * N that a START or STOP would take and the DECIDE_* bits. */
int model_command(int op, int channel, int64_t index, int64_t start_index, int second, int epoch,
                  int chip, int frac, int carr, int code_rate, int carr_rate, int64_t slew,
                  int64_t mode_word, int entries, int64_t since) {
  struct channel *c = &ch[channel & 7];
  struct mode m = decode_mode((uint64_t)mode_word);
  int decision = 0;
  if (op == OP_START || op == OP_STOP) {
    int tag = (c->issue + 1) & 15, ambiguous = 0, pending = 0, mismatch = 0;
    int running = rule_running(channel & 7, index, tag, since, &ambiguous, &mismatch);
    int holding = rule_holding(channel & 7, index, tag, &ambiguous, &pending);
    int entry = rule_entry(entries, tag);
    decision = tag | (running ? DECIDE_RUNNING : 0) | (pending ? DECIDE_PENDING : 0) |
               (holding && !pending ? DECIDE_WAITING : 0) | (entry ? DECIDE_ENTRY : 0) |
               (mismatch ? DECIDE_MISMATCH : 0);
    if (op == OP_START && start_index < index + START_LEAD) {
      push_event(channel, 0x14, index);
      late_pulses[late_tail++ % QUEUE] = channel;
      return decision | DECIDE_LATE;
    }
    if (running || holding || entry) {
      push_event(channel, 0x16, index);
      return decision | DECIDE_REFUSED;
    }
    if (ambiguous) decision |= DECIDE_AMBIGUOUS;
    decision |= DECIDE_ACCEPTED;
  }
  switch (op) {
    case OP_START:
      c->start_tag = issue_tag(channel, c);
      c->start_pend = 1;
      c->waiting = 0;
      c->start_thresh = index + CMD_LEAD;
      c->start_index = start_index;
      c->start_phi_digits[0] = (uint32_t)second & 0xffff;
      c->start_phi_digits[1] = (uint32_t)epoch;
      c->start_phi_digits[2] = (uint32_t)chip;
      c->start_phi_digits[3] = (uint32_t)frac;
      c->start_carr = (uint32_t)carr;
      c->start_code_rate = (uint32_t)code_rate;
      c->start_carr_rate = (uint32_t)carr_rate;
      c->start_mode = m;
      c->stop_old = c->mode_old = c->slew_old = 1;
      break;
    case OP_STOP:
      issue_tag(channel, c);
      c->stop_pend = 1;
      c->stop_old = 0;
      c->stop_thresh = index + CMD_LEAD;
      break;
    case OP_MODE: {
      struct mode reference = (c->start_pend || c->waiting) ? c->start_mode : c->mode;
      /* a slot change written in an earlier sample is replaced: its swap set is fetched again */
      if (c->mode_pend && c->mode_slot && c->mode_index < index && c->slew_pend &&
          c->slew_thresh < index + SLEW_LEAD)
        c->slew_thresh = index + SLEW_LEAD;
      c->mode_index = index;
      c->mode_pend = 1;
      c->mode_old = 0;
      c->mode_slot =
          m.pilot_slot != reference.pilot_slot || m.data_slot != reference.data_slot;
      c->mode_thresh = index + (c->mode_slot ? SLEW_LEAD : CMD_LEAD);
      c->mode_value = m;
      break;
    }
    case OP_SLEW:
      c->slew_pend = 1;
      c->slew_old = 0;
      c->slew_thresh = index + SLEW_LEAD;
      c->slew_value = slew;
      break;
    default: break;
  }
  return decision;
}

void model_update(int channel, int code_rate, int carr_rate, int jump, int64_t not_before,
                  int64_t visible_from) {
  struct channel *c = &ch[channel & 7];
  c->upd_pend = 1;
  c->upd_code_rate = (uint32_t)code_rate;
  c->upd_carr_rate = (uint32_t)carr_rate;
  c->upd_jump = jump;
  c->upd_not_before = not_before;
  c->upd_visible = visible_from;
}

void model_sample(int64_t n, int sample_i, int sample_q, int latch) {
  int s;
  if (first_sample < 0) first_sample = n;
  take_snapshots(before[n % HISTORY], n);
  for (s = 0; s < CHANNELS; s++) {
    struct channel *c = &ch[s];
    int effect = 0, stop_live, boundary = 0, cap_only = 0, start_go = 0, restart = 0;
    int mode_applied = 0, jumped = 0, slewed = 0, late = 0, partial = 0;

    if (c->start_pend && n >= c->start_thresh) {
      effect = 1;
      c->running = 0;
      c->start_pend = 0;
      c->waiting = 1;
      if (c->mode_old) c->mode_pend = 0;
      if (c->slew_old) c->slew_pend = 0;
      if (c->stop_old) c->stop_pend = 0;
      c->upd_pend = 0;
      c->jump_pend = 0;
    }
    (void)effect;

    stop_live = c->stop_pend && n >= c->stop_thresh;
    if (c->running) {
      int cap = c->length == LENGTH_MAX;
      boundary = c->crossed || cap;
      cap_only = cap && !c->crossed;
      if (stop_live && boundary) {
        emit_dump(s, c, cap_only);
        c->running = 0;
        c->stop_pend = 0;
        if (c->start_pend) {
          /* the run ends before a pending START takes effect: a MODE or SLEW written after
           * that START stays pending for its run */
          if (c->mode_old) c->mode_pend = 0;
          if (c->slew_old) c->slew_pend = 0;
          c->upd_pend = 0;
          c->jump_pend = 0;
        } else {
          clear_for_stop(c);
        }
        if (latch) {
          struct latch_record *r = &latches[latch_tail++ % QUEUE];
          memset(r, 0, sizeof *r);
          r->channel = s;
          r->index = n;
        }
        continue;
      }
    } else if (stop_live) {
      if (!c->stop_old) {
        c->start_pend = 0;
        c->waiting = 0;
        clear_for_stop(c);
      }
      c->stop_pend = 0;
    }

    if (c->waiting && n >= c->start_index) {
      start_go = 1;
      c->waiting = 0;
      c->running = 1;
      c->long_code = c->start_mode.pilot_slot >= 100;
      c->phi = (((c->start_phi_digits[0] * secondary_length(c->long_code) +
                  c->start_phi_digits[1]) * code_length(c->long_code) +
                 c->start_phi_digits[2])
                << 32) + c->start_phi_digits[3];
      c->carr = c->start_carr;
      c->code_rate = c->start_code_rate;
      c->carr_rate = c->start_carr_rate;
      c->mode = c->start_mode;
      c->run_tag = c->start_tag;
      c->jumps = c->slews = c->late_count = 0;
      partial = 1;
    }

    if (c->running && boundary) {
      int usable_mode = c->mode_pend && (!c->start_pend || c->mode_old);
      int usable_slew = c->slew_pend && (!c->start_pend || c->slew_old);
      int full = !(c->flags & F_PARTIAL) && !cap_only;
      int slot_waiting = usable_mode && c->mode_slot;
      int slot_ready = slot_waiting && n >= c->mode_thresh;
      int slew_ready = usable_slew && n >= c->slew_thresh;
      s128 move = 0;
      int moved = 0;

      emit_dump(s, c, cap_only);
      restart = 1;

      if (usable_mode && !c->mode_slot && n >= c->mode_thresh) {
        c->mode = c->mode_value;
        c->mode_pend = 0;
        mode_applied = 1;
      }
      if (c->upd_pend && n >= c->upd_visible && n >= c->upd_not_before) {
        late = c->first >= c->upd_not_before;
        c->code_rate = c->upd_code_rate;
        c->carr_rate = c->upd_carr_rate;
        if (c->upd_jump) c->jump_pend = c->upd_jump;
        c->upd_pend = 0;
        if (late) {
          c->late_count = (c->late_count + 1) & 255;
          push_event(s, 0x15, n);
        }
      }
      if (full) {
        if (c->jump_pend) {
          move += c->jump_pend == 1 ? ((s128)1 << 31) : -((s128)1 << 31);
          c->jump_pend = 0;
          c->jumps = (c->jumps + 1) & 255;
          jumped = moved = 1;
        }
        if (slot_ready && (!usable_slew || slew_ready)) {
          c->mode = c->mode_value;
          c->mode_pend = 0;
          mode_applied = 1;
        }
        if (slew_ready && (!slot_waiting || slot_ready)) {
          move += c->slew_value;
          c->slew_pend = 0;
          c->slews = (c->slews + 1) & 255;
          slewed = moved = 1;
        }
      }
      if (moved) {
        s128 period = (s128)code_length(c->long_code) << 32;
        s128 rest = move % period;
        if (rest != 0) partial = 1;
        c->phi = add_move(c, c->phi, move);
      }
    } else if (start_go) {
      int usable_mode = c->mode_pend && !c->start_pend;
      restart = 1;
      if (usable_mode && !c->mode_slot && n >= c->mode_thresh) {
        c->mode = c->mode_value;
        c->mode_pend = 0;
        mode_applied = 1;
      }
    }

    if (!c->running) {
      if (latch) {
        struct latch_record *r = &latches[latch_tail++ % QUEUE];
        memset(r, 0, sizeof *r);
        r->channel = s;
        r->index = n;
      }
      continue;
    }

    if (restart) {
      c->first = n;
      c->length = 0;
      c->first_phi = c->phi;
      c->first_jumps = c->jumps;
      c->first_slews = c->slews;
      c->first_code_rate = c->code_rate;
      c->first_carr_rate = c->carr_rate;
      c->flags = (partial ? F_PARTIAL : 0) | (start_go ? F_START : 0) | (mode_applied ? F_MODE : 0) |
                 (late ? F_LATE : 0) | (jumped ? F_JUMPED : 0) | (slewed ? F_SLEWED : 0) |
                 (c->long_code ? F_GPS : 0);
    }
    integrate(s, c, n, sample_i, sample_q, latch, restart);
  }
  take_snapshots(after[n % HISTORY], n);
}

int model_dump(int *channel, int64_t *first, int *length, int64_t *phase, int *epoch, int *second,
               int *jumps, int *slews, int *code_rate, int *carr_rate, int *flags, int *run,
               int *sums) {
  struct dump_record *d;
  if (dump_head == dump_tail) return 0;
  d = &dumps[dump_head++ % QUEUE];
  *channel = d->channel;
  *first = d->first;
  *length = d->length;
  *phase = d->phase;
  *epoch = d->epoch;
  *second = d->second;
  *jumps = d->jumps;
  *slews = d->slews;
  *code_rate = (int)d->code_rate;
  *carr_rate = (int)d->carr_rate;
  *flags = d->flags;
  *run = d->run;
  memcpy(sums, d->sums, sizeof d->sums);
  return 1;
}

int model_latch(int *channel, int64_t *index, int *words) {
  struct latch_record *r;
  if (latch_head == latch_tail) return 0;
  r = &latches[latch_head++ % QUEUE];
  *channel = r->channel;
  *index = r->index;
  memcpy(words, r->words, sizeof r->words);
  return 1;
}

int model_event(int *channel, int *code, int64_t *index) {
  struct event_record *e;
  if (event_head == event_tail) return 0;
  e = &events[event_head++ % QUEUE];
  *channel = e->channel;
  *code = e->code;
  *index = e->index;
  return 1;
}

int model_run(int *channel, int *tag) {
  struct run_record *r;
  if (run_head == run_tail) return 0;
  r = &runs[run_head++ % QUEUE];
  *channel = r->channel;
  *tag = r->tag;
  return 1;
}

int model_late_count(int channel) { return ch[channel & 7].late_count; }

/* a START refused as late pulses start_late_valid */
int model_late_pulse(int *channel) {
  if (late_head == late_tail) return 0;
  *channel = late_pulses[late_head++ % QUEUE];
  return 1;
}

/* stimulus aids: the issue count and the run tag of a channel */
int model_issue(int channel) { return ch[channel & 7].issue; }
int model_run_tag(int channel) { return ch[channel & 7].run_tag; }

/* the status bits of a channel: MODE pending, SLEW pending, START pending or waiting, running */
int model_status(int channel) {
  const struct channel *c = &ch[channel & 7];
  return (c->mode_pend << 3) | (c->slew_pend << 2) | ((c->start_pend || c->waiting) << 1) |
         c->running;
}

/* Stimulus aid, read after model_sample(n): the next boundary of a running channel
 * (a crossing at the rate in force, or the length cap) or the start sample of a
 * pending or waiting START, and whether the integration now running is full. */
int model_next_boundary(int channel, int64_t n, int64_t *boundary, int *full) {
  struct channel *c = &ch[channel & 7];
  if (c->running) {
    uint32_t f;
    int chip, k, m;
    int64_t at;
    u128 span, position;
    digits(c, c->phi, &f, &chip, &k, &m);
    span = (u128)code_length(c->long_code) << 32;
    position = ((u128)chip << 32) + f;
    if (c->crossed) {
      at = n + 1;
    } else if (c->code_rate == 0) {
      at = INT64_MAX;
    } else {
      at = n + 1 + (int64_t)((span - position + c->code_rate - 1) / c->code_rate);
    }
    if (c->first + LENGTH_MAX < at) at = c->first + LENGTH_MAX;
    *boundary = at;
    *full = !(c->flags & F_PARTIAL);
    return 1;
  }
  if (c->start_pend || c->waiting) {
    *boundary = c->start_index;
    *full = 0;
    return 2;
  }
  return 0;
}

#ifdef __cplusplus
}
#endif
