#include <string.h>

#include "dm_model.h"

#define MASK48 0xffffffffffffull
#define UPDATE_LEAD 16384
#define STEP_125HZ 625499948ll

enum { PULL_IN, LOCKED, LOST };
enum { MODE_FLL, MODE_FLL_PLL, MODE_PLL };

typedef struct {
  int initialized;
  int break_flag;
  uint32_t status;
  int64_t vel;
  int64_t acc;
  int64_t code_int;
  uint32_t code_res;
  uint32_t carr_res;
  int phi_last;
  int e_last;
  int code_state;
  int code_counter;
  int phase_lock;
  int phase_counter;
  int carrier_mode;
  int fll_counter;
  int load_averages;
  int coherent_count;
  int coherent_length;
  int32_t coherent[6];
  int theta_prev;
  int theta_valid;
  int theta_wiped;
  int32_t prev_prompt[2];
  int prev_prompt_valid;
  uint32_t r;
  int32_t lm;
  int step_pending;
  int step_dir;
  int jump_pending;
  int override_prev;
} loop_t;

static loop_t loops[MODEL_CHANNELS];
static uint32_t config[MODEL_CHANNELS][10];
static int sync_done[MODEL_CHANNELS];
static int sync_polarity[MODEL_CHANNELS];
static uint32_t secondary_codes[4];
static int secondary_select[MODEL_CHANNELS];

static const int atan_table[16] = {131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304,
                                   652,    326,   163,   81,    41,    20,   10,   5};
static const int log_table[16] = {3, 9, 14, 17, 20, 21, 22, 22, 21, 20, 18, 16, 13, 10, 6, 2};

static int64_t sext48(int64_t value) {
  value &= (int64_t)MASK48;
  if (value & ((int64_t)1 << 47)) value -= (int64_t)1 << 48;
  return value;
}

static int64_t wrap48(int64_t value) { return sext48(value); }

static int msb_index(uint64_t value) {
  int index = 0;
  while (value >>= 1) index++;
  return index;
}

/* shift left for positive amounts, arithmetic right (floor) for negative */
static int64_t scale(int64_t value, int amount) {
  if (amount >= 0) return value * ((int64_t)1 << amount);
  return value >> (-amount);
}

static void normalize(const int32_t *in, int32_t *out, int count) {
  uint32_t merged = 0;
  int p;
  int k;
  for (k = 0; k < count; k++) merged |= (uint32_t)(in[k] ^ (in[k] >> 31));
  p = merged ? msb_index(merged) : 0;
  for (k = 0; k < count; k++) out[k] = (int32_t)scale(in[k], 14 - p);
}

static void vectoring(int x_in, int y_in, int *angle, int64_t *magnitude) {
  int64_t x = (int64_t)x_in * 4;
  int64_t y = (int64_t)y_in * 4;
  int64_t z = 0;
  int i;
  if (x < 0) {
    z = y >= 0 ? (1 << 19) : -(1 << 19);
    x = -x;
    y = -y;
  }
  for (i = 0; i < 16; i++) {
    int64_t x_shift = x >> i;
    int64_t y_shift = y >> i;
    if (y >= 0) {
      x += y_shift;
      y -= x_shift;
      z += atan_table[i];
    } else {
      x -= y_shift;
      y += x_shift;
      z -= atan_table[i];
    }
  }
  *angle = (int16_t)(uint16_t)((z >> 4) & 0xffff);
  *magnitude = x >> 2;
}

static int linear_quotient(int64_t numerator, int64_t denominator) {
  int64_t x = denominator * 4;
  int64_t y = numerator * 4;
  int64_t z = 0;
  int i;
  for (i = 0; i < 16; i++) {
    if (y >= 0) {
      y -= x >> i;
      z += (int64_t)1 << (15 - i);
    } else {
      y += x >> i;
      z -= (int64_t)1 << (15 - i);
    }
  }
  return (int)z;
}

static int normalized_difference(uint64_t a, uint64_t b) {
  uint64_t sum = a + b;
  int64_t difference = (int64_t)a - (int64_t)b;
  int p;
  int result;
  if (sum == 0) return 0;
  p = msb_index(sum);
  result = linear_quotient(scale(difference, 15 - p), scale((int64_t)sum, 15 - p));
  if (result > 32767) result = 32767;
  if (result < -32767) result = -32767;
  return result;
}

static int64_t term(uint32_t coefficient, int x) {
  int64_t mantissa = coefficient & 0xffff;
  int exponent = (int)((coefficient >> 16) & 0x1f);
  int64_t product = (int64_t)x * mantissa;
  if (exponent >= 16) return wrap48(sext48(product) * ((int64_t)1 << (exponent - 16)));
  return sext48(product >> (16 - exponent));
}

static int64_t aid(int64_t vel) {
  int64_t high = (int64_t)(int16_t)(uint16_t)((vel >> 32) & 0xffff);
  int64_t low = (vel >> 16) & 0xffff;
  return wrap48(high * 43577 * 64 + ((low * 43577) >> 10));
}

static int count_field(uint32_t value) { return value ? (int)value : 16; }

void trk_reset(void) {
  memset(loops, 0, sizeof(loops));
  memset(sync_done, 0, sizeof(sync_done));
  memset(sync_polarity, 0, sizeof(sync_polarity));
}

void trk_config(int channel, int word, uint32_t value) {
  if (channel >= 0 && channel < MODEL_CHANNELS && word >= 0 && word < 10) config[channel][word] = value;
}

void trk_set_sync(int channel, int done, int polarity) {
  sync_done[channel] = done;
  sync_polarity[channel] = polarity;
}

void trk_set_secondary_code(int index, uint32_t code) {
  if (index >= 0 && index < 4) secondary_codes[index] = code & 0x1ffffff;
}

void trk_set_secondary_select(int channel, int index) {
  if (channel >= 0 && channel < MODEL_CHANNELS) secondary_select[channel] = index & 3;
}

uint32_t trk_status(int channel) { return loops[channel].status; }

static uint64_t dump_header(const dump_t *dump, int override) {
  uint64_t word = REC_DUMP;
  word |= (uint64_t)(dump->flags & 0x3f) << 9;
  if (override) word |= (uint64_t)1 << 15;
  word |= (uint64_t)(dump->channel & 0xff) << 16;
  if (dump->flags & DUMP_GPS) word |= (uint64_t)1 << 30;
  return word;
}

static void fill_dump_words(const dump_t *dump, record_t *record, int override) {
  int k;
  memset(record, 0, sizeof(*record));
  record->ring = RING_DUMP;
  record->words = 16;
  record->word[0] = dump_header(dump, override);
  record->word[1] = dump->first_index;
  record->word[2] = (uint64_t)(dump->length & 0x3ffff) | ((uint64_t)(dump->jumps & 0xff) << 24) |
                    ((uint64_t)(dump->slews & 0xff) << 32) | ((uint64_t)(dump->phase.code_count & 0x1f) << 40) |
                    ((uint64_t)(dump->phase.second & 0xffff) << 48);
  record->word[3] = (uint64_t)dump->code_rate | ((uint64_t)(uint32_t)dump->carr_rate << 32);
  record->word[4] = (uint64_t)dump->phase.fraction | ((uint64_t)(dump->phase.chip & 0xfff) << 32);
  for (k = 0; k < 6; k++) {
    record->word[5 + k] = (uint64_t)(uint32_t)dump->sums[2 * k] | ((uint64_t)(uint32_t)dump->sums[2 * k + 1] << 32);
  }
}

static void lock_event(int channel, int code, const dump_t *dump, const record_t *record) {
  uint64_t words[6];
  words[0] = record->word[14];
  words[1] = record->word[13];
  words[2] = record->word[12];
  words[3] = dump->first_index;
  words[4] = 0;
  words[5] = 0;
  model_emit_event(channel, code, dump->first_index + dump->length, words);
}

void trk_dump(const dump_t *dump) {
  int channel = dump->channel;
  loop_t *s = &loops[channel];
  const uint32_t *cfg = config[channel];
  record_t record;
  int gps = (dump->flags & DUMP_GPS) != 0;
  int override = (cfg[0] >> 4) & 1;
  int coast_enable = (cfg[0] >> 5) & 1;
  int pll_only = (cfg[0] >> 6) & 1;
  int dll_second = cfg[0] & 1;
  int pll_third = (cfg[0] >> 1) & 1;
  int coh = (cfg[0] >> 2) & 3;
  int average_shift = (int)((cfg[0] >> 8) & 7);
  int fll_threshold = (int)((cfg[0] >> 16) & 0xff);
  int fll_count = count_field((cfg[0] >> 24) & 0xf);
  int cn0_lock = (int)(cfg[7] & 0xff);
  int code_on = count_field((cfg[7] >> 8) & 0xf);
  int code_off = count_field((cfg[7] >> 12) & 0xf);
  int phase_threshold = (int)((cfg[7] >> 16) & 0xff);
  int phase_on = count_field((cfg[7] >> 24) & 0xf);
  int phase_off = count_field((cfg[7] >> 28) & 0xf);
  int initializing = 0;
  int is_break;
  int wiped;
  int length;
  int complete = 0;
  int step_applied = 0;
  int phi = 0;
  int f = 0;
  int f_valid = 0;
  int e = 0;
  int m;
  int cn0;
  int coast;
  int start_mode;
  int start_code_state;
  int events[4];
  int event_count = 0;
  int32_t loop_in[6];
  int32_t loop_norm[6];
  int32_t cn0_in[4];
  int32_t cn0_norm[4];
  int64_t magnitude_a;
  int64_t magnitude_b;
  int angle;
  int u;
  int64_t v;
  int64_t carr48;
  int64_t code48;
  int64_t sum;
  uint32_t loop_code_rate;
  uint32_t loop_carr_rate;
  update_t update;
  int k;

  fill_dump_words(dump, &record, 0);

  if (dump->flags & DUMP_PARTIAL) {
    s->break_flag = 1;
    if (dump->flags & DUMP_START) {
      s->initialized = 0;
      s->status = 0;
    }
    model_emit_dump_record(&record);
    return;
  }

  /* initialization and break */
  if (!s->initialized || (dump->flags & DUMP_START)) {
    initializing = 1;
    s->vel = sext48((int64_t)dump->carr_rate * 65536);
    s->acc = 0;
    s->code_res = 0;
    s->carr_res = 0;
    s->phi_last = 0;
    s->e_last = 0;
    s->code_int = wrap48(((int64_t)dump->code_rate << 16) - aid(s->vel));
    s->code_state = PULL_IN;
    s->code_counter = 0;
    s->phase_lock = 0;
    s->phase_counter = 0;
    s->carrier_mode = MODE_FLL;
    s->fll_counter = 0;
    s->load_averages = 1;
    s->initialized = 1;
  } else if (s->override_prev && !override) {
    s->vel = sext48((int64_t)dump->carr_rate * 65536);
    s->acc = 0;
    s->code_res = 0;
    s->carr_res = 0;
    s->phi_last = 0;
    s->e_last = 0;
    s->code_int = wrap48(((int64_t)dump->code_rate << 16) - aid(s->vel));
  }
  is_break = s->break_flag || (dump->flags & (DUMP_START | DUMP_JUMPED | DUMP_SLEWED)) || initializing;
  if (is_break) {
    s->coherent_count = 0;
    s->theta_valid = 0;
    s->prev_prompt_valid = 0;
  }
  s->break_flag = 0;

  /* carrier step */
  if (s->step_pending) {
    s->vel = wrap48(s->vel + (s->step_dir ? -STEP_125HZ : STEP_125HZ));
    s->step_pending = 0;
    step_applied = 1;
  }

  /* secondary-code wipe and coherent sum */
  wiped = sync_done[channel] && !gps;
  length = wiped ? (coh == 0 ? 1 : (coh == 1 ? 5 : 25)) : 1;
  {
    uint32_t secondary_code = secondary_codes[secondary_select[channel]];
    int negate = wiped && ((((secondary_code >> dump->phase.code_count) & 1) ^ sync_polarity[channel]) != 0);
    int32_t sums[6];
    for (k = 0; k < 6; k++) {
      int32_t value = dump->sums[2 + k];
      sums[k] = negate ? (int32_t)(0u - (uint32_t)value) : value;
    }
    if (length == 1) {
      for (k = 0; k < 6; k++) s->coherent[k] = sums[k];
      complete = 1;
      s->coherent_count = 0;
    } else {
      int position = (int)(dump->phase.code_count % (uint32_t)length);
      if (position == 0) {
        for (k = 0; k < 6; k++) s->coherent[k] = sums[k] >> 5;
        s->coherent_count = 1;
        s->coherent_length = length;
      } else if (s->coherent_count == position && s->coherent_length == length) {
        for (k = 0; k < 6; k++) s->coherent[k] = (int32_t)((uint32_t)s->coherent[k] + (uint32_t)(sums[k] >> 5));
        s->coherent_count++;
      } else {
        s->coherent_count = 0;
      }
      if (s->coherent_count == length) {
        complete = 1;
        s->coherent_count = 0;
      }
    }
  }

  /* block normalization */
  for (k = 0; k < 6; k++) loop_in[k] = s->coherent[k];
  normalize(loop_in, loop_norm, 6);
  cn0_in[0] = dump->sums[4];
  cn0_in[1] = dump->sums[5];
  if (gps) {
    cn0_in[2] = s->prev_prompt_valid ? s->prev_prompt[0] : 0;
    cn0_in[3] = s->prev_prompt_valid ? s->prev_prompt[1] : 0;
  } else {
    cn0_in[2] = dump->sums[10];
    cn0_in[3] = dump->sums[11];
  }
  normalize(cn0_in, cn0_norm, 4);

  /* discriminators */
  if (complete) {
    int x = loop_norm[2];
    int y = loop_norm[3];
    uint64_t early;
    uint64_t late;
    if (!wiped && x < 0) {
      x = -x;
      y = -y;
    }
    vectoring(x, y, &angle, &magnitude_a);
    phi = angle;
    if (s->theta_valid && s->theta_wiped == wiped) {
      int d = (int16_t)(uint16_t)((angle - s->theta_prev) & 0xffff);
      f = wiped ? d : (int16_t)(uint16_t)(((d & 0x7fff) ^ 0x4000) - 0x4000);
      f_valid = 1;
    }
    s->theta_prev = angle;
    s->theta_valid = 1;
    s->theta_wiped = wiped;
    early = (uint64_t)((int64_t)loop_norm[0] * loop_norm[0] + (int64_t)loop_norm[1] * loop_norm[1]);
    late = (uint64_t)((int64_t)loop_norm[4] * loop_norm[4] + (int64_t)loop_norm[5] * loop_norm[5]);
    e = normalized_difference(early, late);
  }

  /* C/N0 and phase-lock statistics */
  vectoring(cn0_norm[0], cn0_norm[1], &angle, &magnitude_a);
  vectoring(cn0_norm[2], cn0_norm[3], &angle, &magnitude_b);
  if (!gps || s->prev_prompt_valid) {
    u = normalized_difference((uint64_t)magnitude_a, (uint64_t)magnitude_b);
    v = ((int64_t)u * u) >> 7;
    if (s->load_averages) {
      s->r = (uint32_t)v;
    } else {
      int64_t delta = (v - (int64_t)s->r) >> average_shift;
      s->r = (uint32_t)(((int64_t)s->r + delta) & 0x1ffffff);
    }
  }
  if (gps) {
    s->prev_prompt[0] = dump->sums[4];
    s->prev_prompt[1] = dump->sums[5];
    s->prev_prompt_valid = 1;
  }
  m = normalized_difference((uint64_t)((int64_t)cn0_norm[0] * cn0_norm[0]),
                            (uint64_t)((int64_t)cn0_norm[1] * cn0_norm[1]));
  if (s->load_averages) {
    s->lm = m * 256;
  } else {
    int64_t delta = (((int64_t)m * 256) - s->lm) >> average_shift;
    int64_t value = s->lm + delta;
    value &= 0x1ffffff;
    if (value & 0x1000000) value -= 0x2000000;
    s->lm = (int32_t)value;
  }
  s->load_averages = 0;

  if (s->r == 0) {
    cn0 = 1023;
  } else {
    int q = msb_index(s->r);
    int g = (int)(((uint64_t)s->r << (23 - q)) >> 15) & 0xff;
    int l2 = 256 * q + g + log_table[g >> 4];
    int64_t x = 5888 - l2;
    cn0 = (int)(((x * 12330) >> 16) + (gps ? 384 : 336));
    if (cn0 > 1023) cn0 = 1023;
  }

  /* lock detectors, with the filters using the state at the start of the run */
  start_mode = s->carrier_mode;
  start_code_state = s->code_state;
  {
    int above = cn0 >= 4 * cn0_lock;
    int was_locked = s->code_state == LOCKED;
    if (s->code_state != LOCKED) {
      s->code_counter = above ? s->code_counter + 1 : 0;
      if (s->code_counter >= code_on) {
        s->code_state = LOCKED;
        s->code_counter = 0;
        events[event_count++] = EVT_CODE_LOCK;
      }
    } else {
      s->code_counter = above ? 0 : s->code_counter + 1;
      if (s->code_counter >= code_off) {
        s->code_state = LOST;
        s->code_counter = 0;
        if (s->phase_lock) {
          s->phase_lock = 0;
          events[event_count++] = EVT_PHASE_UNLOCK;
        }
        s->phase_counter = 0;
        events[event_count++] = EVT_CODE_UNLOCK;
      }
    }
    if (s->code_state == LOCKED) {
      int phase_above = (int64_t)s->lm >= ((int64_t)phase_threshold << 15);
      if (!s->phase_lock) {
        s->phase_counter = phase_above ? s->phase_counter + 1 : 0;
        if (s->phase_counter >= phase_on) {
          s->phase_lock = 1;
          s->phase_counter = 0;
          events[event_count++] = EVT_PHASE_LOCK;
        }
      } else {
        s->phase_counter = phase_above ? 0 : s->phase_counter + 1;
        if (s->phase_counter >= phase_off) {
          s->phase_lock = 0;
          s->phase_counter = 0;
          events[event_count++] = EVT_PHASE_UNLOCK;
        }
      }
    }

    /* loop filters */
    coast = start_code_state == LOST && coast_enable;
    if (complete) {
      int pll_on = start_mode != MODE_FLL;
      int fll_on = start_mode != MODE_PLL;
      int phi_e = (pll_on && !coast) ? phi : 0;
      int f_e = (fll_on && !coast) ? f : 0;
      int e_e = coast ? 0 : e;
      if (pll_third) s->acc = wrap48(s->acc + term(config[channel][5], phi_e));
      s->vel = wrap48(s->vel + (pll_third ? s->acc : 0));
      s->vel = wrap48(s->vel + term(config[channel][4], phi_e));
      s->vel = wrap48(s->vel + term(config[channel][6], f_e));
      if (dll_second) s->code_int = wrap48(s->code_int + term(config[channel][2], e_e));
      s->phi_last = phi_e;
      s->e_last = e_e;
    }

    /* carrier mode */
    if (s->carrier_mode == MODE_FLL) {
      int magnitude = f < 0 ? -f : f;
      if (complete && f_valid && magnitude <= (fll_threshold << 4)) {
        s->fll_counter++;
      } else {
        s->fll_counter = 0;
      }
      if (s->fll_counter >= fll_count) {
        s->carrier_mode = MODE_FLL_PLL;
        s->fll_counter = 0;
      }
    } else if (s->carrier_mode == MODE_FLL_PLL) {
      if (s->phase_lock && pll_only) s->carrier_mode = MODE_PLL;
    } else {
      if (!s->phase_lock) s->carrier_mode = MODE_FLL_PLL;
    }
    if (was_locked && s->code_state == LOST) {
      s->carrier_mode = MODE_FLL;
      s->fll_counter = 0;
    }
  }

  /* rate outputs */
  carr48 = wrap48(s->vel + term(config[channel][3], s->phi_last));
  code48 = wrap48(wrap48(s->code_int + aid(s->vel)) + term(config[channel][1], s->e_last));
  sum = wrap48(carr48 + s->carr_res);
  loop_carr_rate = (uint32_t)((sum >> 16) & 0xffffffff);
  s->carr_res = (uint32_t)(sum & 0xffff);
  sum = wrap48(code48 + s->code_res);
  loop_code_rate = (uint32_t)((sum >> 16) & 0xffffffff);
  s->code_res = (uint32_t)(sum & 0xffff);

  s->status = (uint32_t)(cn0 & 0x3ff) | ((uint32_t)(s->code_state == LOCKED) << 10) |
              ((uint32_t)s->phase_lock << 11) | ((uint32_t)s->carrier_mode << 12) | ((uint32_t)override << 14) |
              (1u << 15);
  s->override_prev = override;

  update.channel = channel;
  update.code_rate = override ? config[channel][8] : loop_code_rate;
  update.carr_rate = override ? (int32_t)config[channel][9] : (int32_t)loop_carr_rate;
  update.jump = s->jump_pending;
  update.not_before = dump->first_index + dump->length + UPDATE_LEAD;
  s->jump_pending = 0;

  record.word[0] = dump_header(dump, override);
  record.word[11] = (uint64_t)(uint16_t)e | ((uint64_t)(uint16_t)phi << 16) | ((uint64_t)(uint16_t)f << 32) |
                    ((uint64_t)(uint16_t)m << 48);
  record.word[12] = (uint64_t)loop_code_rate | ((uint64_t)loop_carr_rate << 32);
  record.word[13] = (uint64_t)(s->r & 0xffffff) | ((uint64_t)((uint32_t)s->lm & 0x1ffffff) << 32);
  record.word[14] = (uint64_t)s->status | ((uint64_t)(s->code_counter & 0xff) << 16) |
                    ((uint64_t)(s->phase_counter & 0xff) << 24) | ((uint64_t)(s->fll_counter & 0xff) << 32) |
                    ((uint64_t)(s->coherent_count & 0x1f) << 40) | ((uint64_t)complete << 45) |
                    ((uint64_t)f_valid << 46) | ((uint64_t)wiped << 47) | ((uint64_t)initializing << 48) |
                    ((uint64_t)coast << 49) | ((uint64_t)step_applied << 50) | ((uint64_t)(update.jump & 3) << 51) |
                    ((uint64_t)override << 53);
  record.word[15] = update.not_before;

  model_emit_dump_record(&record);
  model_emit_update(&update);

  /* events in the order 0x13, 0x11, 0x10, 0x12 */
  {
    static const int order[4] = {EVT_PHASE_UNLOCK, EVT_CODE_UNLOCK, EVT_CODE_LOCK, EVT_PHASE_LOCK};
    int o;
    for (o = 0; o < 4; o++) {
      for (k = 0; k < event_count; k++) {
        if (events[k] == order[o]) lock_event(channel, order[o], dump, &record);
      }
    }
  }
}
