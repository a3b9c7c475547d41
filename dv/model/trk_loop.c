#include "trk_loop.h"

#include <string.h>

#define MASK48 0xffffffffffffull
#define CARRIER_STEP 625499948ll
#define AID_RATIO 43577
#define CN0_SCALE 12330
#define CN0_MAX 1023

static const int32_t atan_table[16] = {131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304,
                                       652,    326,   163,   81,    41,    20,   10,   5};
static const int32_t log_table[16] = {3, 9, 14, 17, 20, 21, 22, 22, 21, 20, 18, 16, 13, 10, 6, 2};

static int64_t wrap(int64_t value, int bits) {
  uint64_t mask = (1ull << bits) - 1;
  uint64_t field = (uint64_t)value & mask;
  if (field >> (bits - 1)) field |= ~mask;
  return (int64_t)field;
}

static int64_t w48(int64_t value) { return wrap(value, 48); }

static int64_t shift_right(int64_t value, int amount) {
  if (amount <= 0) return value;
  if (value >= 0) return value >> amount;
  return -((-value + ((1ll << amount) - 1)) >> amount);
}

static int msb(uint64_t value) {
  int index = 0;
  while (value >>= 1) index++;
  return index;
}

static int count16(uint32_t field) { return field ? (int)field : 16; }

/* cordic */

int32_t trk_cordic_angle(int32_t xin, int32_t yin, int32_t *magnitude) {
  int64_t x = (int64_t)xin * 4;
  int64_t y = (int64_t)yin * 4;
  int64_t z = 0;

  if (x < 0) {
    z = y >= 0 ? (1 << 19) : -(1 << 19);
    x = -x;
    y = -y;
  }

  for (int i = 0; i < 16; i++) {
    int64_t xs = shift_right(x, i);
    int64_t ys = shift_right(y, i);
    if (y >= 0) {
      x = x + ys;
      y = y - xs;
      z = z + atan_table[i];
    } else {
      x = x - ys;
      y = y + xs;
      z = z - atan_table[i];
    }
    x = wrap(x, 20);
    y = wrap(y, 20);
    z = wrap(z, 24);
  }

  if (magnitude) *magnitude = (int32_t)shift_right(x, 2);
  return (int32_t)wrap(shift_right(z, 4), 16);
}

int32_t trk_cordic_divide(int32_t xin, int32_t yin) {
  int64_t x = (int64_t)xin * 4;
  int64_t y = (int64_t)yin * 4;
  int64_t z = 0;

  for (int i = 0; i < 16; i++) {
    int64_t xs = shift_right(x, i);
    if (y >= 0) {
      y = y - xs;
      z = z + (1 << (15 - i));
    } else {
      y = y + xs;
      z = z - (1 << (15 - i));
    }
    y = wrap(y, 20);
    z = wrap(z, 24);
  }
  return (int32_t)z;
}

int32_t trk_ndiff(uint64_t a, uint64_t b) {
  uint64_t sum = a + b;
  int64_t difference = (int64_t)a - (int64_t)b;
  int64_t scaled_sum;
  int64_t scaled_difference;
  int32_t quotient;
  int p;

  if (sum == 0) return 0;
  p = msb(sum);
  if (p <= 15) {
    scaled_sum = (int64_t)(sum << (15 - p));
    scaled_difference = difference * (1ll << (15 - p));
  } else {
    scaled_sum = (int64_t)(sum >> (p - 15));
    scaled_difference = shift_right(difference, p - 15);
  }

  quotient = trk_cordic_divide((int32_t)scaled_sum, (int32_t)scaled_difference);
  if (quotient > 32767) quotient = 32767;
  if (quotient < -32767) quotient = -32767;
  return quotient;
}

void trk_normalize(const int32_t *in, int count, int32_t *out) {
  uint32_t bits = 0;
  int p;

  for (int i = 0; i < count; i++) bits |= (uint32_t)(in[i] ^ (in[i] >> 31));
  p = bits ? msb(bits) : 0;
  for (int i = 0; i < count; i++) {
    if (p <= 14)
      out[i] = (int32_t)((int64_t)in[i] * (1ll << (14 - p)));
    else
      out[i] = (int32_t)shift_right(in[i], p - 14);
  }
}

/* filter arithmetic */

int64_t trk_term(uint32_t coefficient, int32_t x) {
  int64_t product = (int64_t)x * (int64_t)(coefficient & 0xffff);
  int exponent = (coefficient >> 16) & 0x1f;

  if (exponent >= 16) return w48((int64_t)((uint64_t)product << (exponent - 16)));
  return w48(shift_right(product, 16 - exponent));
}

int64_t trk_aid(int64_t vel) {
  int64_t high = wrap(vel >> 32, 16);
  int64_t low = (vel >> 16) & 0xffff;
  int64_t value = (int64_t)((uint64_t)(high * AID_RATIO) << 6) + shift_right(low * AID_RATIO, 10);
  return w48(value);
}

uint32_t trk_cn0(uint32_t r, int gps) {
  int q;
  int32_t g;
  int32_t level;
  int32_t x;
  uint32_t value;

  if (r == 0) return CN0_MAX;
  q = msb(r);
  g = (int32_t)(((r << (23 - q)) >> 15) & 0xff);
  level = 256 * q + g + log_table[g >> 4];
  x = 5888 - level;
  if (x < 0) x = 0;
  value = (uint32_t)(((int64_t)x * CN0_SCALE) >> 16) + (gps ? 384 : 336);
  return value > CN0_MAX ? CN0_MAX : value;
}

/* channel state */

void trk_loop_reset(trk_loop_t *loop) { memset(loop, 0, sizeof(*loop)); }

void trk_loop_bump(trk_loop_t *loop, int dir) { loop->jump_pending = dir & 3; }

void trk_loop_step(trk_loop_t *loop, int dir) {
  loop->step_pending = 1;
  loop->step_dir = dir & 1;
}

/* a START or STOP sent for the channel drops the requests of the old run */
void trk_loop_restart(trk_loop_t *loop) {
  loop->jump_pending = 0;
  loop->step_pending = 0;
}

void trk_loop_overrun(trk_loop_t *loop) { loop->break_flag = 1; }

void trk_loop_verify(trk_loop_t *loop, int verified) { loop->unverified = !verified; }

uint16_t trk_loop_status(const trk_loop_t *loop) { return loop->status; }

void trk_loop_partial(trk_loop_t *loop, const trk_dump_t *dump) {
  loop->break_flag = 1;
  if (dump->flags & TRK_FLAG_START) {
    loop->initialized = 0;
    loop->status = 0;
  }
}

static void init_filters(trk_loop_t *loop, const trk_dump_t *dump) {
  loop->vel = w48((int64_t)(int32_t)dump->carr_rate * 65536);
  loop->acc = 0;
  loop->code_res = 0;
  loop->carr_res = 0;
  loop->phi_last = 0;
  loop->e_last = 0;
  loop->code_int = w48(((int64_t)dump->code_rate << 16) - trk_aid(loop->vel));
}

static int32_t negate32(int32_t value) { return (int32_t)(0u - (uint32_t)value); }

static uint32_t rate_out(int64_t rate48, uint32_t *residue) {
  int64_t sum = w48(rate48 + (int64_t)*residue);
  *residue = (uint32_t)(sum & 0xffff);
  return (uint32_t)(((uint64_t)sum >> 16) & 0xffffffffu);
}

void trk_loop_run(trk_loop_t *loop, const trk_dump_t *dump, const uint32_t cfg[TRK_CFG_WORDS],
                  const trk_sync_t *sync, trk_result_t *result) {
  uint32_t ctrl = cfg[TRK_CFG_CTRL];
  uint32_t lock_cfg = cfg[TRK_CFG_LOCK];
  int dll_second = ctrl & 1;
  int pll_third = (ctrl >> 1) & 1;
  int coh_select = (ctrl >> 2) & 3;
  int override = (ctrl >> 4) & 1;
  int coast_enable = (ctrl >> 5) & 1;
  int pll_only = (ctrl >> 6) & 1;
  int avg = (ctrl >> 8) & 7;
  int fll_threshold = ((ctrl >> 16) & 0xff) << 4;
  int fll_count = count16((ctrl >> 24) & 0xf);
  int code_threshold = 4 * (int)(lock_cfg & 0xff);
  int code_on = count16((lock_cfg >> 8) & 0xf);
  int code_off = count16((lock_cfg >> 12) & 0xf);
  int64_t phase_threshold = (int64_t)((lock_cfg >> 16) & 0xff) << 15;
  int phase_on = count16((lock_cfg >> 24) & 0xf);
  int phase_off = count16((lock_cfg >> 28) & 0xf);
  int gps = (dump->flags & TRK_FLAG_GPS) != 0;

  int initializing;
  int breaking;
  int step_applied = 0;
  int wiped;
  int length;
  int complete = 0;
  int f_valid = 0;
  int32_t phi = 0;
  int32_t f = 0;
  int32_t e = 0;
  int32_t m;
  int32_t current[6];
  int32_t companion[4];
  int32_t companion_norm[4];
  int32_t magnitude_pilot;
  int32_t magnitude_other;
  int32_t u;
  int32_t v;
  int start_code_state;
  int start_mode;
  int coast;
  int code_gained = 0;
  int code_lost = 0;
  int phase_gained = 0;
  int phase_lost = 0;
  uint32_t cn0;
  int64_t carr48;
  int64_t code48;

  memset(result, 0, sizeof(*result));

  /* initialization and break */
  initializing = !loop->initialized || (dump->flags & TRK_FLAG_START);
  if (initializing) {
    init_filters(loop, dump);
    loop->code_state = TRK_PULL_IN;
    loop->code_counter = 0;
    loop->phase_lock = 0;
    loop->phase_counter = 0;
    loop->mode = TRK_MODE_FLL;
    loop->fll_counter = 0;
    loop->initialized = 1;
  } else if (((loop->status >> 14) & 1) && !override) {
    init_filters(loop, dump);
  }

  breaking = loop->break_flag || (dump->flags & (TRK_FLAG_START | TRK_FLAG_JUMPED | TRK_FLAG_SLEWED)) ||
             initializing;
  if (breaking) {
    loop->coh_count = 0;
    loop->theta_valid = 0;
    loop->prev_prompt_valid = 0;
  }
  loop->break_flag = 0;

  /* carrier step */
  if (loop->step_pending) {
    loop->vel = w48(loop->vel + (loop->step_dir ? -CARRIER_STEP : CARRIER_STEP));
    loop->step_pending = 0;
    step_applied = 1;
  }

  /* secondary-code wipe and coherent sum */
  wiped = sync->done && !gps;
  for (int i = 0; i < 6; i++) current[i] = dump->sums[2 + i];
  if (wiped && ((((sync->sec_code >> (dump->epoch % 25)) & 1) ^ (sync->polarity & 1)) != 0))
    for (int i = 0; i < 6; i++) current[i] = negate32(current[i]);

  length = !wiped ? 1 : coh_select == 0 ? 1 : coh_select == 1 ? 5 : 25;
  if (length == 1) {
    memcpy(loop->coh_sum, current, sizeof(current));
    loop->coh_count = 0;
    complete = 1;
  } else {
    int k = (int)(dump->epoch % (uint32_t)length);
    int32_t shifted[6];
    for (int i = 0; i < 6; i++) shifted[i] = current[i] >> 5;
    if (k == 0) {
      memcpy(loop->coh_sum, shifted, sizeof(shifted));
      loop->coh_count = 1;
    } else if (loop->coh_count == k && loop->coh_length == length) {
      for (int i = 0; i < 6; i++) loop->coh_sum[i] = (int32_t)((uint32_t)loop->coh_sum[i] + (uint32_t)shifted[i]);
      loop->coh_count++;
    } else {
      loop->coh_count = 0;
    }
    if (loop->coh_count == length) {
      complete = 1;
      loop->coh_count = 0;
    }
  }
  loop->coh_length = length;

  /* c/n0 group */
  companion[0] = dump->sums[4];
  companion[1] = dump->sums[5];
  if (!gps) {
    companion[2] = dump->sums[10];
    companion[3] = dump->sums[11];
  } else if (loop->prev_prompt_valid) {
    companion[2] = loop->prev_prompt[0];
    companion[3] = loop->prev_prompt[1];
  } else {
    companion[2] = 0;
    companion[3] = 0;
  }
  trk_normalize(companion, 4, companion_norm);

  /* discriminators */
  if (complete) {
    int32_t loop_norm[6];
    int32_t prompt_i;
    int32_t prompt_q;
    int32_t difference;
    uint64_t early;
    uint64_t late;

    trk_normalize(loop->coh_sum, 6, loop_norm);

    prompt_i = loop_norm[2];
    prompt_q = loop_norm[3];
    if (!wiped && prompt_i < 0) {
      prompt_i = -prompt_i;
      prompt_q = -prompt_q;
    }
    phi = trk_cordic_angle(prompt_i, prompt_q, NULL);

    difference = (int32_t)wrap(phi - loop->theta_prev, 16);
    f = wiped ? difference : (int32_t)wrap(difference, 15);
    f_valid = loop->theta_valid && loop->theta_wiped == wiped;
    if (!f_valid) f = 0;
    loop->theta_prev = phi;
    loop->theta_valid = 1;
    loop->theta_wiped = wiped;

    early = (uint64_t)((int64_t)loop_norm[0] * loop_norm[0]) + (uint64_t)((int64_t)loop_norm[1] * loop_norm[1]);
    late = (uint64_t)((int64_t)loop_norm[4] * loop_norm[4]) + (uint64_t)((int64_t)loop_norm[5] * loop_norm[5]);
    e = trk_ndiff(early, late);
  }

  /* c/n0 statistic */
  trk_cordic_angle(companion_norm[0], companion_norm[1], &magnitude_pilot);
  trk_cordic_angle(companion_norm[2], companion_norm[3], &magnitude_other);
  u = trk_ndiff((uint64_t)magnitude_pilot, (uint64_t)magnitude_other);
  v = (int32_t)(((int64_t)u * u) >> 7);
  if (gps && !loop->prev_prompt_valid) {
    if (initializing) loop->r = 1u << 23;
  } else if (initializing) {
    loop->r = (uint32_t)v;
  } else {
    int64_t delta = shift_right((int64_t)v - (int64_t)loop->r, avg);
    loop->r = (uint32_t)wrap((int64_t)loop->r + delta, 25) & 0xffffff;
  }
  loop->prev_prompt[0] = dump->sums[4];
  loop->prev_prompt[1] = dump->sums[5];
  loop->prev_prompt_valid = 1;

  /* phase-lock statistic */
  m = trk_ndiff((uint64_t)((int64_t)companion_norm[0] * companion_norm[0]),
                (uint64_t)((int64_t)companion_norm[1] * companion_norm[1]));
  if (initializing)
    loop->lm = m * 256;
  else
    loop->lm = (int32_t)wrap(loop->lm + shift_right((int64_t)m * 256 - loop->lm, avg), 25);
  cn0 = trk_cn0(loop->r, gps);

  /* lock detectors */
  start_code_state = loop->code_state;
  start_mode = loop->mode;
  if (loop->code_state != TRK_LOCKED) {
    if ((int)cn0 < code_threshold) {
      loop->code_counter = 0;
    } else if (loop->code_counter + 1 < code_on) {
      loop->code_counter++;
    } else if (!loop->unverified) {
      loop->code_state = TRK_LOCKED;
      loop->code_counter = 0;
      code_gained = 1;
    }
  } else {
    loop->code_counter = (int)cn0 < code_threshold ? loop->code_counter + 1 : 0;
    if (loop->code_counter >= code_off) {
      loop->code_state = TRK_LOST;
      loop->code_counter = 0;
      code_lost = 1;
    }
  }

  if (code_lost) {
    if (loop->phase_lock) phase_lost = 1;
    loop->phase_lock = 0;
    loop->phase_counter = 0;
  } else if (loop->code_state == TRK_LOCKED && start_mode != TRK_MODE_FLL) {
    int above = loop->lm >= phase_threshold;
    if (!loop->phase_lock) {
      loop->phase_counter = above ? loop->phase_counter + 1 : 0;
      if (loop->phase_counter >= phase_on) {
        loop->phase_lock = 1;
        loop->phase_counter = 0;
        phase_gained = 1;
      }
    } else {
      loop->phase_counter = above ? 0 : loop->phase_counter + 1;
      if (loop->phase_counter >= phase_off) {
        loop->phase_lock = 0;
        loop->phase_counter = 0;
        phase_lost = 1;
      }
    }
  }

  if (phase_lost) result->event_code[result->events++] = TRK_EVT_PHASE_UNLOCK;
  if (code_lost) result->event_code[result->events++] = TRK_EVT_CODE_UNLOCK;
  if (code_gained) result->event_code[result->events++] = TRK_EVT_CODE_LOCK;
  if (phase_gained) result->event_code[result->events++] = TRK_EVT_PHASE_LOCK;

  /* carrier mode */
  if (loop->mode == TRK_MODE_FLL && complete) {
    int magnitude = f < 0 ? -f : f;
    loop->fll_counter = (f_valid && magnitude <= fll_threshold) ? loop->fll_counter + 1 : 0;
    if (loop->fll_counter >= fll_count) {
      loop->mode = TRK_MODE_FLL_PLL;
      loop->fll_counter = 0;
    }
  }
  if (start_mode == TRK_MODE_FLL_PLL && loop->phase_lock && pll_only) loop->mode = TRK_MODE_PLL;
  if (start_mode == TRK_MODE_PLL && !loop->phase_lock) loop->mode = TRK_MODE_FLL_PLL;
  if (code_lost) {
    loop->mode = TRK_MODE_FLL;
    loop->fll_counter = 0;
  }

  /* loop filters */
  coast = start_code_state == TRK_LOST && coast_enable;
  if (complete) {
    int pll_on = start_mode != TRK_MODE_FLL;
    int fll_on = start_mode != TRK_MODE_PLL;
    int32_t phi_e = (pll_on && !coast) ? phi : 0;
    int32_t f_e = (fll_on && !coast) ? f : 0;
    int32_t e_e = coast ? 0 : e;
    int32_t phi_a = start_mode == TRK_MODE_PLL ? phi_e : 0;

    if (start_mode != TRK_MODE_PLL) loop->acc = 0;
    if (pll_third) loop->acc = w48(loop->acc + trk_term(cfg[TRK_CFG_PLL_K3], phi_a));
    loop->vel = w48(loop->vel + (pll_third ? loop->acc : 0));
    loop->vel = w48(loop->vel + trk_term(cfg[TRK_CFG_PLL_K2], phi_e));
    loop->vel = w48(loop->vel + trk_term(cfg[TRK_CFG_FLL_K1], f_e));
    if (dll_second) loop->code_int = w48(loop->code_int + trk_term(cfg[TRK_CFG_DLL_K2], e_e));
    loop->phi_last = phi_e;
    loop->e_last = e_e;
  }

  /* rate outputs */
  carr48 = w48(loop->vel + trk_term(cfg[TRK_CFG_PLL_K1], loop->phi_last));
  code48 = w48(w48(loop->code_int + trk_aid(loop->vel)) + trk_term(cfg[TRK_CFG_DLL_K1], loop->e_last));
  result->loop_carr_rate = rate_out(carr48, &loop->carr_res);
  result->loop_code_rate = rate_out(code48, &loop->code_res);

  /* update */
  result->override = override;
  result->update.code_rate = override ? cfg[TRK_CFG_OVR_CODE] : result->loop_code_rate;
  result->update.carr_rate = override ? cfg[TRK_CFG_OVR_CARR] : result->loop_carr_rate;
  result->update.jump = loop->jump_pending;
  result->update.not_before = dump->first_index + dump->length + TRK_UPDATE_LEAD;
  loop->jump_pending = 0;

  /* status */
  loop->status = (uint16_t)(cn0 | (loop->code_state == TRK_LOCKED) << 10 | loop->phase_lock << 11 |
                            loop->mode << 12 | override << 14 | 1 << 15);
  result->status = loop->status;

  /* record words 11 to 15 */
  result->words[0] = (complete ? ((uint64_t)(e & 0xffff) | (uint64_t)(phi & 0xffff) << 16) : 0) |
                     (uint64_t)(f & 0xffff) << 32 | (uint64_t)(m & 0xffff) << 48;
  result->words[1] = (uint64_t)result->loop_code_rate | (uint64_t)result->loop_carr_rate << 32;
  result->words[2] = (uint64_t)loop->r | (uint64_t)(loop->lm & 0x1ffffff) << 32;
  result->words[3] = (uint64_t)loop->status | (uint64_t)(loop->code_counter & 0xff) << 16 |
                     (uint64_t)(loop->phase_counter & 0xff) << 24 | (uint64_t)(loop->fll_counter & 0xff) << 32 |
                     (uint64_t)(loop->coh_count & 0x1f) << 40 | (uint64_t)complete << 45 |
                     (uint64_t)f_valid << 46 | (uint64_t)wiped << 47 | (uint64_t)initializing << 48 |
                     (uint64_t)coast << 49 | (uint64_t)step_applied << 50 |
                     (uint64_t)(result->update.jump & 3) << 51 | (uint64_t)override << 53;
  result->words[4] = result->update.not_before;
}

/* records */

void trk_dump_record(const trk_dump_t *dump, const trk_result_t *result, uint64_t record[TRK_RECORD_WORDS]) {
  memset(record, 0, sizeof(uint64_t) * TRK_RECORD_WORDS);
  record[0] = 2 | (uint64_t)(dump->flags & 0x3f) << 9 | (uint64_t)(result && result->override) << 15 |
              (uint64_t)(dump->channel & 0xff) << 16 | (uint64_t)((dump->flags >> 6) & 1) << 30;
  record[1] = dump->first_index;
  record[2] = (uint64_t)(dump->length & 0x3ffff) | (uint64_t)(dump->jumps & 0xff) << 24 |
              (uint64_t)(dump->slews & 0xff) << 32 | (uint64_t)(dump->epoch & 0x1f) << 40 |
              (uint64_t)(dump->second & 0xffff) << 48;
  record[3] = (uint64_t)dump->code_rate | (uint64_t)dump->carr_rate << 32;
  record[4] = dump->code_phase & 0xfffffffffffull;
  for (int i = 0; i < 6; i++)
    record[5 + i] = (uint64_t)(uint32_t)dump->sums[2 * i] | (uint64_t)(uint32_t)dump->sums[2 * i + 1] << 32;
  if (result)
    for (int i = 0; i < 5; i++) record[11 + i] = result->words[i];
}

void trk_event_record(const trk_dump_t *dump, const trk_result_t *result, int code,
                      uint64_t event[TRK_EVENT_WORDS]) {
  memset(event, 0, sizeof(uint64_t) * TRK_EVENT_WORDS);
  event[0] = 4 | (uint64_t)(code & 0xff) << 16 | (uint64_t)(dump->channel & 0xff) << 24;
  event[1] = dump->first_index + dump->length;
  event[2] = result->words[3];
  event[3] = result->words[2];
  event[4] = result->words[1];
  event[5] = dump->first_index;
}
