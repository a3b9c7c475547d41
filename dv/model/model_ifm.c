#include "model_ifm.h"

#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define LINE 2048
#define SETS 16
#define CFG_BITS 207
#define CFG_WORDS 7
#define STATUS_BITS 166
#define STATUS_WORDS 6
#define EVENT_LIST 4096
#define EVENT_QUEUE 4
#define RECORD_LIST 256
#define KINDS 6
#define WARM_LIMIT (1 << 17)

/* stages, counted as steps after the one that loads the input register */
#define TAP_STAGE 1025
#define SECTION1_STAGE 1025
#define SECTION2_STAGE 1027
#define GAIN_STAGE 1031

typedef struct {
  int blank_mode, notch_mode, gain_mode, record, events;
  int threshold, mult, mean_shift, pre, post;
  int ovl_set, ovl_clear, ovl_hold;
  int gain_manual, gain_threshold, gain_window;
  int64_t gain_target, gain_hyst;
  int pole, pole_acq, avg, step_acq, step_trk, notch_hold;
  int notch_set, notch_clear;
} cfg_t;

typedef struct {
  int valid;
  int set;
  int64_t fe_index;
  int yi, yq;
  int h, ovl;
  /* blank stage */
  int blanked, bi, bq;
  /* sections: output, detect, frequency, ratio */
  int s1i, s1q, d1, f1, r1;
  int s2i, s2q, d2, f2, r2;
  /* select and gain */
  int src, ins1, ins2;
  int zi, zq, gain, sat;
} entry_t;

typedef struct {
  uint32_t theta;
  uint32_t history[3];
  int qi, qq;
  int wai, waq, wbi, wbq;
  uint32_t pin, pout;
  int rho, detect;
  int clear_count;
  int warm_count;
  /* latest output, for the status */
  int out_freq, out_ratio;
  /* entry of the sample taken last, whose outputs a restart replaces */
  long long last_position;
  int has_last;
  int64_t last_g, last_delta;
  int last_shift;
} section_t;

typedef struct {
  int valid;
  int64_t index;
  int zi, zq;
  int ovl, d1, ins1, d2, ins2, src, gain, blanked, sat;
  int f1, r1, f2, r2;
  int record, events;
} bus_t;

typedef struct {
  int64_t word[IFMM_EVENT_WORDS];
} event_t;

typedef struct {
  int flags;
  int64_t word[IFMM_RECORD_WORDS];
} record_t;

typedef struct {
  /* inputs of the current period */
  int window_event, window;
  int agc_gain, agc_count, dc_i, dc_q;
  long long epoch_index;
  int epoch_armed;
  int armed_slots;
  int slot;
  uint32_t pending[CFG_WORDS];
  int pending_valid;
  int registers;

  /* settings */
  cfg_t sets[SETS];
  int set_count;
  int input_set;
  int in_flight;
  long long in_flight_position;
  int seen;

  /* pipeline, by position since the last alignment */
  entry_t line[LINE];
  long long step;

  /* input stage */
  uint32_t mean;
  int post_count, overload_count, clear_run;
  int64_t window_blanked;
  int64_t last_window_blanked;
  int overload;

  /* blank stage */
  int window_count;

  section_t section[IFMM_SECTIONS];

  /* gain */
  int gain_auto;
  int64_t gain_samples, gain_sum;
  /* automatic windows whose bounds pass 2^22 or fall below 0, by step + 1,
     counted while a step down could still show */
  int64_t gain_wide[3];

  /* bus, and the bus sample before it */
  bus_t bus;
  bus_t before;
  bus_t shown;

  /* counts of the interval */
  int64_t count_ovl_start, count_ovl_end, count_blanked, count_windows;
  int64_t count_detect[2], count_clear[2], count_ins[2], count_sat;
  uint32_t total_blanked, total_sat;

  /* events */
  bus_t candidate;
  int candidate_kind[KINDS];
  int candidate_count;
  int sent[KINDS];
  int left_out[KINDS];
  int queue_fill;
  int lost_count;
  int lost_flag;
  event_t events[EVENT_LIST];
  int event_head, event_count;
  record_t records[RECORD_LIST];
  int record_head, record_count;

  /* outputs of the last step */
  int exclude;
  int cfg_taken;
  int irq_pulses;

  /* registers */
  uint32_t shadow[9];
  int restart_request;
} model_t;

static model_t m;

static void queue_events(void);
static void take_idle(void);

/* arithmetic */

static int64_t floor_shift(int64_t value, int shift) {
  if (shift <= 0) return value;
  if (shift >= 63) return value < 0 ? -1 : 0;
  return value >> shift;
}

static int clamp_int(int64_t value, int64_t low, int64_t high) {
  if (value < low) return (int)low;
  if (value > high) return (int)high;
  return (int)value;
}

static int sat16(int64_t value) { return clamp_int(value, -32768, 32767); }

static int rnd(int64_t value) { return sat16(floor_shift(value + 16384, 15)); }

static int sign_extend(uint32_t value, int bits) {
  uint32_t mask = 1u << (bits - 1);
  value &= (bits == 32) ? 0xffffffffu : ((1u << bits) - 1);
  return (int)((value ^ mask) - mask);
}

static int lambda(uint32_t power) {
  int exponent = 31;
  uint32_t fraction;
  if (power == 0) return 0;
  while (!((power >> exponent) & 1u)) exponent--;
  if (exponent >= 8)
    fraction = (power >> (exponent - 8)) & 0xffu;
  else
    fraction = (power << (8 - exponent)) & 0xffu;
  return 256 * exponent + (int)fraction;
}

static const int32_t cordic_angle[16] = {2097152, 1238021, 654136, 332050, 166669, 83416,
                                         41718,   20860,   10430,  5215,   2608,   1304,
                                         652,     326,     163,    81};

static void coefficient(uint32_t theta, int *qi, int *qq) {
  const int64_t start = 159188;
  int64_t x, y, z;
  int64_t t = sign_extend(theta >> 8, 24);
  switch (theta >> 30) {
  case 1:
    x = 0;
    y = start;
    z = t - (1 << 22);
    break;
  case 2:
    x = 0;
    y = -start;
    z = t + (1 << 22);
    break;
  default:
    x = start;
    y = 0;
    z = t;
    break;
  }
  for (int i = 0; i < 16; i++) {
    int64_t next_x, next_y;
    if (z >= 0) {
      next_x = x - floor_shift(y, i);
      next_y = y + floor_shift(x, i);
      z -= cordic_angle[i];
    } else {
      next_x = x + floor_shift(y, i);
      next_y = y - floor_shift(x, i);
      z += cordic_angle[i];
    }
    x = next_x;
    y = next_y;
  }
  *qi = clamp_int(floor_shift(x + 4, 3), -32767, 32767);
  *qq = clamp_int(floor_shift(y + 4, 3), -32767, 32767);
}

/* settings */

static uint32_t cfg_bits(const uint32_t *words, int low, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; b++) {
    int bit = low + b;
    value |= (uint64_t)((words[bit / 32] >> (bit % 32)) & 1u) << b;
  }
  return (uint32_t)value;
}

static void decode(const uint32_t *words, cfg_t *c) {
  uint32_t notch_a = cfg_bits(words, 143, 32);
  uint32_t notch_b = cfg_bits(words, 175, 32);
  c->blank_mode = (int)cfg_bits(words, 0, 2);
  c->notch_mode = (int)cfg_bits(words, 2, 2);
  c->gain_mode = (int)cfg_bits(words, 4, 2);
  c->record = (int)cfg_bits(words, 6, 1);
  c->events = (int)cfg_bits(words, 7, 1);
  c->threshold = (int)cfg_bits(words, 8, 12);
  c->mult = (int)cfg_bits(words, 20, 8);
  c->mean_shift = (int)cfg_bits(words, 28, 4);
  c->pre = (int)cfg_bits(words, 32, 10);
  c->post = (int)cfg_bits(words, 42, 10);
  c->ovl_set = (int)cfg_bits(words, 52, 8);
  c->ovl_clear = (int)cfg_bits(words, 60, 8);
  c->ovl_hold = (int)cfg_bits(words, 68, 8);
  c->gain_manual = (int)cfg_bits(words, 76, 12);
  c->gain_threshold = (int)cfg_bits(words, 88, 6);
  c->gain_window = (int)cfg_bits(words, 94, 5);
  c->gain_target = cfg_bits(words, 99, 22);
  c->gain_hyst = cfg_bits(words, 121, 22);
  c->pole = (int)(notch_a & 15u);
  if (c->pole == 15) c->pole = 14;
  c->pole_acq = (int)((notch_a >> 13) & 7u);
  c->avg = (int)((notch_a >> 4) & 15u);
  c->step_acq = (int)((notch_a >> 8) & 31u);
  c->step_trk = (int)((notch_a >> 16) & 31u);
  c->notch_hold = (int)(notch_a >> 24);
  c->notch_set = sign_extend(notch_b, 16);
  c->notch_clear = sign_extend(notch_b >> 16, 16);
}

static void put_bits(uint32_t *words, int low, int width, uint32_t value) {
  for (int b = 0; b < width; b++) {
    int bit = low + b;
    words[bit / 32] &= ~(1u << (bit % 32));
    words[bit / 32] |= ((value >> b) & 1u) << (bit % 32);
  }
}

/* shadow registers in address order */
enum { REG_MODE, REG_BLANK, REG_WINDOW, REG_OVERLOAD, REG_NOTCH_A, REG_NOTCH_B, REG_GAIN, REG_TARGET, REG_HYST };

static void shadow_to_words(uint32_t *words) {
  memset(words, 0, sizeof(uint32_t) * CFG_WORDS);
  put_bits(words, 0, 8, m.shadow[REG_MODE]);
  put_bits(words, 8, 12, m.shadow[REG_BLANK]);
  put_bits(words, 20, 8, m.shadow[REG_BLANK] >> 20);
  put_bits(words, 28, 4, m.shadow[REG_BLANK] >> 28);
  put_bits(words, 32, 10, m.shadow[REG_WINDOW]);
  put_bits(words, 42, 10, m.shadow[REG_WINDOW] >> 16);
  put_bits(words, 52, 8, m.shadow[REG_OVERLOAD]);
  put_bits(words, 60, 8, m.shadow[REG_OVERLOAD] >> 8);
  put_bits(words, 68, 8, m.shadow[REG_OVERLOAD] >> 16);
  put_bits(words, 76, 12, m.shadow[REG_GAIN]);
  put_bits(words, 88, 6, m.shadow[REG_GAIN] >> 16);
  put_bits(words, 94, 5, m.shadow[REG_GAIN] >> 24);
  put_bits(words, 99, 22, m.shadow[REG_TARGET]);
  put_bits(words, 121, 22, m.shadow[REG_HYST]);
  put_bits(words, 143, 32, m.shadow[REG_NOTCH_A]);
  put_bits(words, 175, 32, m.shadow[REG_NOTCH_B]);
}

static void shadow_reset(void) {
  memset(m.shadow, 0, sizeof(m.shadow));
  m.shadow[REG_BLANK] = 0xC7800180u;
  m.shadow[REG_WINDOW] = 0x00100008u;
  m.shadow[REG_OVERLOAD] = 0x00045060u;
  m.shadow[REG_NOTCH_A] = 0x370F67A8u;
  m.shadow[REG_NOTCH_B] = 0x00280050u;
  m.shadow[REG_GAIN] = 0x0C0C0100u;
  m.shadow[REG_TARGET] = 0x100u;
  m.shadow[REG_HYST] = 0x20u;
}

static int new_set(const uint32_t *words) {
  int id = (m.set_count + 1) % SETS;
  m.set_count = id;
  decode(words, &m.sets[id]);
  return id;
}

static entry_t *at(long long position) { return &m.line[(position % LINE + LINE) % LINE]; }

static const cfg_t *cfg_of(long long position) { return &m.sets[at(position)->set]; }

/* every stage copy takes the set at once */
static void complete_set(int id) {
  m.input_set = id;
  m.in_flight = 0;
  for (int p = 0; p < LINE; p++)
    if (!m.line[p].valid) m.line[p].set = id;
}

/* sections */

static void section_clear(section_t *s) {
  memset(s, 0, sizeof(*s));
  coefficient(0, &s->qi, &s->qq);
}

static void section_restart(section_t *s, entry_t *previous, int which) {
  int freq = s->out_freq, ratio = s->out_ratio;
  long long last = s->last_position;
  int has_last = s->has_last;
  section_clear(s);
  s->out_freq = freq;
  s->out_ratio = ratio;
  s->last_position = last;
  s->has_last = has_last;
  if (previous) {
    if (which == 0) {
      previous->d1 = 0;
      previous->f1 = 0;
      previous->r1 = 0;
    } else {
      previous->d2 = 0;
      previous->f2 = 0;
      previous->r2 = 0;
    }
  }
}

static int predict_i(int qi, int qq, int wi, int wq) { return rnd((int64_t)qi * wi - (int64_t)qq * wq); }

static int predict_q(int qi, int qq, int wi, int wq) { return rnd((int64_t)qi * wq + (int64_t)qq * wi); }

static void section_sample(section_t *s, const cfg_t *c, int xi, int xq, int blank, int *yi_out,
                           int *yq_out, int *detect, int *freq, int *ratio) {
  int qi, qq, pai, paq, pbi, pbq, yai, yaq, ybi, ybq, eai, eaq, ebi, ebq;
  int detect_before = s->detect;
  coefficient(s->history[2], &qi, &qq);
  s->qi = qi;
  s->qq = qq;

  /* output filter (a) and acquisition filter (b) */
  pai = predict_i(qi, qq, s->wai, s->waq);
  paq = predict_q(qi, qq, s->wai, s->waq);
  pbi = predict_i(qi, qq, s->wbi, s->wbq);
  pbq = predict_q(qi, qq, s->wbi, s->wbq);
  if (!blank) {
    yai = sat16((int64_t)xi - pai);
    yaq = sat16((int64_t)xq - paq);
    ybi = sat16((int64_t)xi - pbi);
    ybq = sat16((int64_t)xq - pbq);
    eai = ebi = xi;
    eaq = ebq = xq;
  } else {
    yai = yaq = ybi = ybq = 0;
    eai = pai;
    eaq = paq;
    ebi = pbi;
    ebq = pbq;
  }
  s->wai = sat16((int64_t)eai - yai + floor_shift(yai, c->pole));
  s->waq = sat16((int64_t)eaq - yaq + floor_shift(yaq, c->pole));
  s->wbi = sat16((int64_t)ebi - ybi + floor_shift(ybi, c->pole_acq));
  s->wbq = sat16((int64_t)ebq - ybq + floor_shift(ybq, c->pole_acq));

  if (!blank) {
    uint32_t sx = (uint32_t)((int64_t)xi * xi + (int64_t)xq * xq);
    uint32_t sy = (uint32_t)((int64_t)ybi * ybi + (int64_t)ybq * ybq);
    int64_t g, delta;
    int shift;
    s->pin = (uint32_t)((int64_t)s->pin + floor_shift((int64_t)sx - (int64_t)s->pin, c->avg));
    s->pout = (uint32_t)((int64_t)s->pout + floor_shift((int64_t)sy - (int64_t)s->pout, c->avg));
    s->rho = lambda(s->pin) - lambda(s->pout);
    if (!s->detect) {
      if (s->rho >= c->notch_set && s->warm_count >= (1 << (c->avg + 2))) {
        s->detect = 1;
        s->clear_count = 0;
      }
    } else if (s->rho < c->notch_clear) {
      if (s->clear_count >= c->notch_hold * 1024) {
        s->detect = 0;
        s->clear_count = 0;
      } else {
        s->clear_count++;
      }
    } else {
      s->clear_count = 0;
    }
    if (s->warm_count < WARM_LIMIT) s->warm_count++;

    /* the narrow filter adapts once a tone is detected, the wide one before */
    if (detect_before) {
      g = (int64_t)yaq * pai - (int64_t)yai * paq;
      shift = (lambda(s->pin) >> 8) + c->step_trk;
    } else {
      g = (int64_t)ybq * pbi - (int64_t)ybi * pbq;
      shift = (lambda(s->pin) >> 8) + c->step_acq;
    }
    delta = floor_shift(g * ((int64_t)1 << 30), shift);
    if (delta < -(1 << 24)) delta = -(1 << 24);
    if (delta > (1 << 24) - 1) delta = (1 << 24) - 1;
    s->theta = (uint32_t)(s->theta + (uint32_t)(int32_t)delta);
    s->last_g = g;
    s->last_delta = delta;
    s->last_shift = shift;
  }
  s->history[2] = s->history[1];
  s->history[1] = s->history[0];
  s->history[0] = s->theta;

  *yi_out = yai;
  *yq_out = yaq;
  *detect = s->detect;
  *freq = sign_extend(s->theta >> 16, 16);
  *ratio = s->rho;
}

/* reset and realign */

static void clear_alignment(void) {
  int id = m.input_set;
  for (int p = 0; p < LINE; p++) {
    memset(&m.line[p], 0, sizeof(entry_t));
    m.line[p].set = id;
  }
  complete_set(id);
  m.step = 0;
  m.seen = 0;
  m.post_count = 0;
  m.overload_count = 0;
  m.window_blanked = 0;
  m.clear_run = 0;
  m.overload = 0;
  m.window_count = 0;
  for (int k = 0; k < IFMM_SECTIONS; k++) section_clear(&m.section[k]);
  m.gain_samples = 0;
  m.gain_sum = 0;
  memset(&m.bus, 0, sizeof(m.bus));
  m.bus.gain = 256;
  memset(&m.before, 0, sizeof(m.before));
  m.shown = m.bus;
  m.exclude = 0;
}

void ifmm_reset(void) {
  uint32_t words[CFG_WORDS];
  int registers = m.registers;
  memset(&m, 0, sizeof(m));
  m.registers = registers;
  shadow_reset();
  shadow_to_words(words);
  m.set_count = 0;
  decode(words, &m.sets[0]);
  m.input_set = 0;
  m.gain_auto = 256;
  clear_alignment();
}

void ifmm_realign(void) {
  m.irq_pulses = 0;
  m.cfg_taken = 0;
  queue_events();
  clear_alignment();
  /* dm_fe shows no sample for over 2,000 cycles after a realign, so a pending set
     is taken at once */
  if (m.registers) take_idle();
}

void ifmm_fe_window(int window_event, int window) {
  m.window_event = window_event != 0;
  m.window = window;
}

void ifmm_fe_state(int agc_gain, int agc_count, int dc_i, int dc_q) {
  m.agc_gain = agc_gain;
  m.agc_count = agc_count;
  m.dc_i = dc_i;
  m.dc_q = dc_q;
}

void ifmm_epoch(long long epoch_index, int epoch_armed) {
  m.epoch_index = epoch_index;
  m.armed_slots = epoch_armed ? 0xff : 0;
}

void ifmm_epoch_slots(long long epoch_index, int armed_slots) {
  m.epoch_index = epoch_index;
  m.armed_slots = armed_slots & 0xff;
}

void ifmm_pending_word(int word, int value) {
  if (word >= 0 && word < CFG_WORDS) m.pending[word] = (uint32_t)value;
}

/* while no sample was seen, a valid set is taken at once */
static void take_idle(void) {
  if (!m.seen && m.pending_valid) {
    complete_set(new_set(m.pending));
    m.cfg_taken = 1;
    if (m.registers) m.pending_valid = 0;
  }
}

void ifmm_pending_valid(int valid) {
  m.cfg_taken = 0;
  m.pending_valid = valid != 0;
  take_idle();
}

int ifmm_cfg_width(void) { return CFG_BITS; }

int ifmm_pending_get(int word) { return (word >= 0 && word < CFG_WORDS) ? (int)m.pending[word] : 0; }

void ifmm_use_registers(int on) { m.registers = on != 0; }

/* events */

static void push_event(int kind, int code, int channel, const entry_t *e, const bus_t *b) {
  event_t *event;
  if (m.sent[kind]) {
    if (m.left_out[kind] < 65535) m.left_out[kind]++;
    return;
  }
  if (m.queue_fill >= EVENT_QUEUE) {
    if (m.lost_count < 65535) m.lost_count++;
    m.lost_flag = 1;
    return;
  }
  (void)e;
  m.queue_fill++;
  m.irq_pulses++;
  if (m.epoch_armed) m.sent[kind] = 1;
  if (m.event_count >= EVENT_LIST) return;
  event = &m.events[(m.event_head + m.event_count) % EVENT_LIST];
  m.event_count++;
  memset(event, 0, sizeof(*event));
  event->word[0] = 4 | ((int64_t)m.lost_flag << 9) | ((int64_t)code << 16) | ((int64_t)channel << 24);
  event->word[1] = b->index;
  if (channel == 1)
    event->word[2] = (b->f1 & 0xffff) | ((int64_t)(b->r1 & 0xffff) << 16);
  else if (channel == 2)
    event->word[2] = (b->f2 & 0xffff) | ((int64_t)(b->r2 & 0xffff) << 16);
  event->word[3] = m.left_out[kind];
  event->word[7] = m.lost_count;
  m.left_out[kind] = 0;
  m.lost_flag = 0;
}

/* transitions of the sample that enters the bus register; the unit queues them
   late in the next period, after a latch in that period has cleared the sent flags */
static void raise_events(const bus_t *now, const bus_t *before) {
  m.candidate_count = 0;
  if (!now->events) return;
  m.candidate = *now;
  if (now->d1 && !before->d1) m.candidate_kind[m.candidate_count++] = 0;
  if (!now->d1 && before->d1) m.candidate_kind[m.candidate_count++] = 1;
  if (now->d2 && !before->d2) m.candidate_kind[m.candidate_count++] = 2;
  if (!now->d2 && before->d2) m.candidate_kind[m.candidate_count++] = 3;
  if (now->ovl && !before->ovl) m.candidate_kind[m.candidate_count++] = 4;
  if (!now->ovl && before->ovl) m.candidate_kind[m.candidate_count++] = 5;
}

static void clear_counts(void);

/* the cycles of the period before a slot; the unit sees epoch_armed low at the edge that ends a cycle and holds
   the counts and the sent flags at 0 from the next */
static void advance_to(int slot) {
  for (; m.slot < slot; m.slot++) {
    if (!((m.armed_slots >> m.slot) & 1)) {
      memset(m.sent, 0, sizeof(m.sent));
      clear_counts();
    }
  }
  if (slot < 8) m.epoch_armed = (m.armed_slots >> slot) & 1;
}

static void queue_events(void) {
  static const int code[KINDS] = {IFMM_EVT_TONE_DETECTED, IFMM_EVT_TONE_CLEARED, IFMM_EVT_TONE_DETECTED,
                                  IFMM_EVT_TONE_CLEARED,  IFMM_EVT_OVERLOAD_START, IFMM_EVT_OVERLOAD_END};
  static const int channel[KINDS] = {1, 1, 2, 2, 0, 0};
  for (int c = 0; c < m.candidate_count; c++) {
    int kind = m.candidate_kind[c];
    advance_to(kind + 1);
    push_event(kind, code[kind], channel[kind], 0, &m.candidate);
  }
  m.candidate_count = 0;
}

static int64_t add_saturated(int64_t count, int bits) {
  int64_t top = ((int64_t)1 << bits) - 1;
  return count < top ? count + 1 : top;
}

/* counts of the bus sample that a step replaces */
static void count_bus_sample(const bus_t *b, const bus_t *before) {
  if (b->blanked && m.total_blanked != 0xffffffffu) m.total_blanked++;
  if (b->sat && m.total_sat != 0xffffffffu) m.total_sat++;
  if (!m.epoch_armed) return;
  if (b->ovl && !before->ovl) m.count_ovl_start = add_saturated(m.count_ovl_start, 8);
  if (!b->ovl && before->ovl) m.count_ovl_end = add_saturated(m.count_ovl_end, 8);
  if (b->blanked) m.count_blanked = add_saturated(m.count_blanked, 32);
  if (b->blanked && !before->blanked) m.count_windows = add_saturated(m.count_windows, 32);
  if (b->d1 && !before->d1) m.count_detect[0] = add_saturated(m.count_detect[0], 16);
  if (!b->d1 && before->d1) m.count_clear[0] = add_saturated(m.count_clear[0], 16);
  if (b->d2 && !before->d2) m.count_detect[1] = add_saturated(m.count_detect[1], 16);
  if (!b->d2 && before->d2) m.count_clear[1] = add_saturated(m.count_clear[1], 16);
  if (b->ins1) m.count_ins[0] = add_saturated(m.count_ins[0], 32);
  if (b->ins2) m.count_ins[1] = add_saturated(m.count_ins[1], 32);
  if (b->sat) m.count_sat = add_saturated(m.count_sat, 32);
}

static void clear_counts(void) {
  m.count_ovl_start = m.count_ovl_end = m.count_blanked = m.count_windows = 0;
  m.count_detect[0] = m.count_detect[1] = m.count_clear[0] = m.count_clear[1] = 0;
  m.count_ins[0] = m.count_ins[1] = m.count_sat = 0;
}

static void latch_record(void) {
  record_t *r;
  const bus_t *b = &m.bus;
  if (m.record_count < RECORD_LIST) {
    r = &m.records[(m.record_head + m.record_count) % RECORD_LIST];
    m.record_count++;
    memset(r, 0, sizeof(*r));
    r->flags = b->ovl | (b->d1 << 1) | (b->ins1 << 2) | (b->d2 << 3) | (b->ins2 << 4) | (b->src << 5);
    r->word[0] = ((int64_t)b->ovl << 10) | ((int64_t)b->d1 << 11) | ((int64_t)b->ins1 << 12) |
                 ((int64_t)b->d2 << 13) | ((int64_t)b->ins2 << 14) | ((int64_t)b->src << 16) | 6;
    r->word[1] = b->index;
    r->word[2] = (int64_t)(m.agc_gain & 63) | ((int64_t)(m.agc_count & 0x3fffff) << 8) |
                 ((int64_t)(m.dc_i & 63) << 32) | ((int64_t)(m.dc_q & 63) << 40) |
                 (m.count_ovl_start << 48) | (m.count_ovl_end << 56);
    r->word[3] = m.count_blanked | (m.count_windows << 32);
    r->word[4] = (int64_t)(b->f1 & 0xffff) | ((int64_t)(b->r1 & 0xffff) << 16) |
                 (m.count_detect[0] << 32) | (m.count_clear[0] << 48);
    r->word[5] = (int64_t)(b->f2 & 0xffff) | ((int64_t)(b->r2 & 0xffff) << 16) |
                 (m.count_detect[1] << 32) | (m.count_clear[1] << 48);
    r->word[6] = m.count_ins[0] | (m.count_ins[1] << 32);
    r->word[7] = (int64_t)(b->gain & 0xfff) | (m.count_sat << 32);
  }
  clear_counts();
  memset(m.sent, 0, sizeof(m.sent));
}

/* stages */

static void input_stage(long long position, long long index, int yi, int yq) {
  const cfg_t *c = &m.sets[m.input_set];
  entry_t *e = at(position);
  int power = yi * yi + yq * yq;
  int threshold = c->threshold;
  int hot, h, excluded, would_blank;

  if (c->blank_mode == 2) {
    int relative = (int)(((int64_t)(m.mean >> 12) * c->mult) >> 8);
    if (relative > threshold) threshold = relative;
  }
  hot = (c->blank_mode == 1 || c->blank_mode == 2) && power >= threshold;
  h = hot && !m.overload;
  excluded = m.post_count > 0;

  memset(e, 0, sizeof(*e));
  e->valid = 1;
  e->set = m.input_set;
  e->fe_index = index;
  e->yi = yi;
  e->yq = yq;
  e->h = h;
  e->ovl = m.overload;

  if (!excluded && !h)
    m.mean = (uint32_t)((int64_t)m.mean + floor_shift((int64_t)power * 65536 - (int64_t)m.mean, c->mean_shift));
  m.post_count = h ? c->post : (m.post_count > 0 ? m.post_count - 1 : 0);
  m.exclude = m.post_count > 0;

  would_blank = hot || m.overload_count > 0;
  m.overload_count = hot ? c->pre + c->post : (m.overload_count > 0 ? m.overload_count - 1 : 0);
  m.window_blanked += would_blank;

  if (m.window_event) {
    int w = m.window < 4 ? 4 : (m.window > 20 ? 20 : m.window);
    int64_t scaled = m.window_blanked * 256;
    if (!m.overload) {
      if (c->ovl_set != 0 && scaled > ((int64_t)c->ovl_set << w)) {
        m.overload = 1;
        m.clear_run = 0;
      }
    } else {
      int hold = c->ovl_hold > 1 ? c->ovl_hold : 1;
      m.clear_run = scaled < ((int64_t)c->ovl_clear << w) ? m.clear_run + 1 : 0;
      if (m.clear_run >= hold || c->ovl_set == 0) {
        m.overload = 0;
        m.clear_run = 0;
      }
    }
    m.last_window_blanked = m.window_blanked;
    m.window_blanked = 0;
  }
}

static void blank_stage(long long position) {
  entry_t *e = at(position);
  const cfg_t *c = cfg_of(position);
  entry_t *tap = at(position + c->pre);
  int hot_tap = tap->valid && tap->h;
  int blanked;

  /* the window runs before the first valid sample too */
  blanked = hot_tap || m.window_count > 0;
  m.window_count = hot_tap ? c->pre + c->post : (m.window_count > 0 ? m.window_count - 1 : 0);
  if (!e->valid) return;
  e->blanked = blanked;
  e->bi = blanked ? 0 : e->yi;
  e->bq = blanked ? 0 : e->yq;
}

static void section1_stage(long long position, int restart) {
  section_t *s = &m.section[0];
  entry_t *e = at(position);
  if (restart) section_restart(s, s->has_last && s->last_position == position - 1 ? at(position - 1) : 0, 0);
  if (!e->valid) return;
  section_sample(s, cfg_of(position), e->bi * 256, e->bq * 256, e->blanked, &e->s1i, &e->s1q, &e->d1, &e->f1,
                 &e->r1);
  s->last_position = position;
  s->has_last = 1;
}

static void section2_stage(long long position, int restart) {
  section_t *s = &m.section[1];
  entry_t *e = at(position);
  if (restart) section_restart(s, s->has_last && s->last_position == position - 1 ? at(position - 1) : 0, 1);
  if (!e->valid) return;
  section_sample(s, cfg_of(position), e->s1i, e->s1q, e->blanked, &e->s2i, &e->s2q, &e->d2, &e->f2, &e->r2);
  s->last_position = position;
  s->has_last = 1;
}

static void select_gain_stage(long long position) {
  entry_t *e = at(position);
  const cfg_t *c = cfg_of(position);
  int vi, vq, gain, zi, zq;
  if (!e->valid) return;
  switch (c->notch_mode) {
  case 0: e->src = 0; break;
  case 1: e->src = 1; break;
  case 2: e->src = 2; break;
  default: e->src = e->d2 ? 2 : e->d1; break;
  }
  e->ins1 = e->src >= 1;
  e->ins2 = e->src >= 2;
  if (e->src == 0) {
    vi = e->bi * 256;
    vq = e->bq * 256;
  } else if (e->src == 1) {
    vi = e->s1i;
    vq = e->s1q;
  } else {
    vi = e->s2i;
    vq = e->s2q;
  }

  gain = c->gain_mode == 1 ? c->gain_manual : (c->gain_mode == 2 ? m.gain_auto : 256);
  zi = (int)floor_shift((int64_t)vi * gain + 32768, 16);
  zq = (int)floor_shift((int64_t)vq * gain + 32768, 16);
  e->sat = zi < -32 || zi > 31 || zq < -32 || zq > 31;
  e->zi = clamp_int(zi, -32, 31);
  e->zq = clamp_int(zq, -32, 31);
  e->gain = gain;

  if (!e->blanked) {
    int w = c->gain_window < 4 ? 4 : (c->gain_window > 20 ? 20 : c->gain_window);
    int gt = c->gain_threshold;
    int magnitude_i = e->zi < 0 ? -e->zi : e->zi;
    int magnitude_q = e->zq < 0 ? -e->zq : e->zq;
    int closes = m.gain_samples >= ((int64_t)1 << w) - 1;
    m.gain_sum += (magnitude_i >= gt) + (magnitude_q >= gt);
    m.gain_samples++;
    if (closes) {
      int64_t n = m.gain_sum;
      int step = 0;
      if (n < c->gain_target - c->gain_hyst) step = 1;
      if (n > c->gain_target + c->gain_hyst) step = -1;
      if (c->gain_mode == 2 && m.gain_auto > 1 &&
          (c->gain_target + c->gain_hyst >= (1 << 22) || c->gain_target - c->gain_hyst < 0))
        m.gain_wide[step + 1]++;
      if (c->gain_mode == 2 && step != 0) {
        int q = m.gain_auto >> 4;
        if (q < 1) q = 1;
        if (step > 0)
          m.gain_auto = m.gain_auto + q > 4095 ? 4095 : m.gain_auto + q;
        else
          m.gain_auto = m.gain_auto - q < 1 ? 1 : m.gain_auto - q;
      }
      m.gain_samples = 0;
      m.gain_sum = 0;
    }
  }
  if (c->gain_mode != 2) m.gain_auto = gain;
}

static void load_bus(long long position, long long fe_index) {
  entry_t *e = at(position);
  const cfg_t *c = cfg_of(position);
  bus_t next;
  if (!e->valid) return;
  memset(&next, 0, sizeof(next));
  next.valid = 1;
  next.index = fe_index - (IFMM_LATENCY - 1);
  next.zi = e->zi;
  next.zq = e->zq;
  next.ovl = e->ovl;
  next.d1 = e->d1;
  next.d2 = e->d2;
  next.ins1 = e->ins1;
  next.ins2 = e->ins2;
  next.src = e->src;
  next.gain = e->gain;
  next.blanked = e->blanked;
  next.sat = e->sat;
  next.f1 = e->f1;
  next.r1 = e->r1;
  next.f2 = e->f2;
  next.r2 = e->r2;
  next.record = c->record;
  next.events = c->events;
  raise_events(&next, &m.bus);
  m.before = m.bus;
  m.bus = next;
}

int ifmm_step(long long index, int sample_i, int sample_q, int restart, int latch) {
  long long k = m.step;
  m.cfg_taken = 0;
  m.irq_pulses = 0;
  m.seen = 1;
  m.shown = m.bus;

  if (m.registers) restart |= m.restart_request;
  m.restart_request = 0;
  /* a latch in a period that starts with epoch_armed low takes counts of 0; a start never lowers it in a latch cycle */
  m.slot = 0;
  advance_to(0);
  if (!m.epoch_armed) advance_to(1);
  if (latch) latch_record();
  queue_events();
  advance_to(7);

  input_stage(k, index, sample_i, sample_q);
  blank_stage(k - TAP_STAGE);
  section1_stage(k - SECTION1_STAGE, restart & 1);
  section2_stage(k - SECTION2_STAGE, (restart >> 1) & 1);
  select_gain_stage(k - GAIN_STAGE);

  /* the bus sample shown in this period is counted as the step replaces it */
  if (m.bus.valid) count_bus_sample(&m.bus, &m.before);
  load_bus(k - GAIN_STAGE, index);

  /* section outputs registered at this step */
  if (at(k - SECTION1_STAGE - 2)->valid) {
    m.section[0].out_freq = at(k - SECTION1_STAGE - 2)->f1;
    m.section[0].out_ratio = at(k - SECTION1_STAGE - 2)->r1;
  }
  if (at(k - SECTION2_STAGE - 2)->valid) {
    m.section[1].out_freq = at(k - SECTION2_STAGE - 2)->f2;
    m.section[1].out_ratio = at(k - SECTION2_STAGE - 2)->r2;
  }

  /* apply rule, in slot 7 */
  if (m.pending_valid && !m.in_flight && (!m.epoch_armed || m.epoch_index == index + 1)) {
    m.input_set = new_set(m.pending);
    m.in_flight = 1;
    m.in_flight_position = k + 1;
    m.cfg_taken = 1;
    if (m.registers) m.pending_valid = 0;
  }
  if (m.in_flight && m.in_flight_position == k - GAIN_STAGE) m.in_flight = 0;
  advance_to(8);

  m.step = k + 1;
  return m.shown.valid;
}

static void put_status(uint32_t *words, int low, int width, int64_t value) {
  for (int b = 0; b < width; b++) {
    int bit = low + b;
    if ((value >> b) & 1) words[bit / 32] |= 1u << (bit % 32);
  }
}

static void status_words(uint32_t *words) {
  const bus_t *b = &m.bus;
  memset(words, 0, sizeof(uint32_t) * STATUS_WORDS);
  put_status(words, 0, 1, m.overload);
  put_status(words, 1, 1, b->d1);
  put_status(words, 2, 1, b->ins1);
  put_status(words, 3, 1, b->d2);
  put_status(words, 4, 1, b->ins2);
  put_status(words, 5, 2, b->src);
  put_status(words, 7, 1, b->record);
  put_status(words, 8, 1, b->events);
  put_status(words, 9, 1, m.in_flight);
  put_status(words, 10, 12, b->gain);
  put_status(words, 22, 16, m.section[0].out_freq & 0xffff);
  put_status(words, 38, 16, m.section[1].out_freq & 0xffff);
  put_status(words, 54, 16, m.section[0].out_ratio & 0xffff);
  put_status(words, 70, 16, m.section[1].out_ratio & 0xffff);
  put_status(words, 86, 32, m.total_blanked);
  put_status(words, 118, 32, m.total_sat);
  put_status(words, 150, 16, m.lost_count);
}

int ifmm_status_word(int word) {
  uint32_t words[STATUS_WORDS];
  if (word < 0 || word >= STATUS_WORDS) return 0;
  status_words(words);
  return (int)words[word];
}

int ifmm_status_width(void) { return STATUS_BITS; }

static const struct {
  int address;
  int slot;
  uint32_t mask;
} shadow_map[] = {
    {0x10100, REG_MODE, 0x000000ffu},    {0x10104, REG_BLANK, 0xfff00fffu},  {0x10108, REG_WINDOW, 0x03ff03ffu},
    {0x1010c, REG_OVERLOAD, 0x00ffffffu}, {0x10110, REG_NOTCH_A, 0xff1fffffu}, {0x10114, REG_NOTCH_B, 0xffffffffu},
    {0x10120, REG_GAIN, 0x1f3f0fffu},    {0x10124, REG_TARGET, 0x003fffffu},  {0x10128, REG_HYST, 0x003fffffu},
};

static uint32_t merge_strobe(uint32_t old, uint32_t data, int strb, uint32_t mask) {
  uint32_t bytes = 0;
  for (int b = 0; b < 4; b++)
    if ((strb >> b) & 1) bytes |= 0xffu << (8 * b);
  return ((old & ~bytes) | (data & bytes)) & mask;
}

int ifmm_reg_write(int address, int data, int strb, long long bus_index) {
  uint32_t value = (uint32_t)data;
  (void)bus_index;
  if (address < IFMM_REG_BASE || address > IFMM_REG_LAST) return 1;
  for (unsigned r = 0; r < sizeof(shadow_map) / sizeof(shadow_map[0]); r++)
    if (shadow_map[r].address == address) {
      m.shadow[shadow_map[r].slot] =
          merge_strobe(m.shadow[shadow_map[r].slot], value, strb, shadow_map[r].mask);
      return 0;
    }
  if (address == 0x10130 && (strb & 1)) {
    if (value & 1u) {
      shadow_to_words(m.pending);
      m.pending_valid = 1;
      take_idle();
    }
    m.restart_request |= (int)((value >> 1) & 3u);
  }
  return 0;
}

int ifmm_reg_read(int address, int *data) {
  uint32_t words[STATUS_WORDS];
  uint32_t value = 0;
  if (address < IFMM_REG_BASE || address > IFMM_REG_LAST) {
    *data = 0;
    return 1;
  }
  for (unsigned r = 0; r < sizeof(shadow_map) / sizeof(shadow_map[0]); r++)
    if (shadow_map[r].address == address) value = m.shadow[shadow_map[r].slot];
  status_words(words);
  switch (address) {
  case 0x10130: value = (uint32_t)m.pending_valid << 8; break;
  case 0x10140:
    value = (words[0] & 0x1fu) | (((words[0] >> 5) & 3u) << 8) | (((words[0] >> 7) & 1u) << 16) |
            (((words[0] >> 8) & 1u) << 17) | (((words[0] >> 9) & 1u) << 24);
    break;
  case 0x10144: value = (uint32_t)m.bus.gain; break;
  case 0x10148: value = (uint32_t)(m.section[0].out_freq & 0xffff) | ((uint32_t)(m.section[1].out_freq & 0xffff) << 16); break;
  case 0x1014c: value = (uint32_t)(m.section[0].out_ratio & 0xffff) | ((uint32_t)(m.section[1].out_ratio & 0xffff) << 16); break;
  case 0x10150: value = m.total_blanked; break;
  case 0x10154: value = m.total_sat; break;
  case 0x10158: value = (uint32_t)m.lost_count; break;
  default: break;
  }
  *data = (int)value;
  return 0;
}

/* a record left the four-record queue: its beat 7 is shown */
void ifmm_event_leave(void) {
  if (m.queue_fill > 0) m.queue_fill--;
}

long long ifmm_probe(int what) {
  switch (what) {
  case 0: return m.mean;
  case 1: return m.overload;
  case 2: return m.gain_auto;
  case 3: return m.section[0].theta;
  case 4: return m.section[1].theta;
  case 5: return m.section[0].detect;
  case 6: return m.section[1].detect;
  case 7: return m.queue_fill;
  case 8: return m.in_flight;
  case 9: return m.input_set;
  case 10: return m.window_count;
  case 11: return m.post_count;
  case 12: return m.section[0].rho;
  case 13: return m.section[1].rho;
  case 14: return m.last_window_blanked;
  case 15: return m.section[1].clear_count;
  case 16: return m.section[0].clear_count;
  case 30: return m.section[1].last_g;
  case 31: return m.section[1].last_delta;
  case 32: return m.section[1].last_shift;
  case 17: return m.section[1].pin;
  case 18: return m.section[1].pout;
  case 20: return m.bus.valid;
  case 21: return m.bus.zi;
  case 22: return m.bus.zq;
  case 23: return m.bus.valid ? m.bus.index : 0;
  case 24: return m.bus.blanked;
  case 25: return m.bus.ovl;
  case 26: return m.count_blanked;
  case 27: return m.gain_wide[0];
  case 28: return m.gain_wide[1];
  case 29: return m.gain_wide[2];
  default: return 0;
  }
}

int ifmm_out_valid(void) { return m.shown.valid; }
int ifmm_out_i(void) { return m.shown.zi; }
int ifmm_out_q(void) { return m.shown.zq; }
long long ifmm_out_index(void) { return m.shown.valid ? m.shown.index : 0; }
int ifmm_exclude(void) { return m.exclude; }
int ifmm_cfg_taken(void) { return m.cfg_taken; }
int ifmm_irq_pulses(void) { return m.irq_pulses; }

int ifmm_event_count(void) { return m.event_count; }

long long ifmm_event_word(int event, int word) {
  if (event < 0 || event >= m.event_count || word < 0 || word >= IFMM_EVENT_WORDS) return 0;
  return m.events[(m.event_head + event) % EVENT_LIST].word[word];
}

void ifmm_event_pop(void) {
  if (m.event_count == 0) return;
  m.event_head = (m.event_head + 1) % EVENT_LIST;
  m.event_count--;
}

int ifmm_record_count(void) { return m.record_count; }

int ifmm_record_flags(int record) {
  if (record < 0 || record >= m.record_count) return 0;
  return m.records[(m.record_head + record) % RECORD_LIST].flags;
}

long long ifmm_record_word(int record, int word) {
  if (record < 0 || record >= m.record_count || word < 0 || word >= IFMM_RECORD_WORDS) return 0;
  return m.records[(m.record_head + record) % RECORD_LIST].word[word];
}

void ifmm_record_pop(void) {
  if (m.record_count == 0) return;
  m.record_head = (m.record_head + 1) % RECORD_LIST;
  m.record_count--;
}

#ifdef __cplusplus
}
#endif
