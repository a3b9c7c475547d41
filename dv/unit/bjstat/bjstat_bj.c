#include "bjstat_bj.h"

#include <string.h>

#define WINDOW_MAX 8191u

void bj_reset(bj_state_t *state) {
  memset(state, 0, sizeof(*state));
  state->verify = BJ_VERIFY;
}

void bj_powers(const int32_t sums[12], bj_powers_t *powers) {
  static const int index[6] = {0, 1, 4, 5, 8, 9};
  int32_t scaled[6];
  uint32_t any = 0;
  int top = 0;

  for (int i = 0; i < 6; i++) {
    int32_t x = sums[index[i]];
    any |= (uint32_t)(x ^ (x >> 31));
  }
  for (int bit = 31; bit > 0; bit--)
    if ((any >> bit) & 1) {
      top = bit;
      break;
    }
  powers->shift = top > 14 ? top - 14 : 0;
  for (int i = 0; i < 6; i++) scaled[i] = sums[index[i]] >> powers->shift;
  powers->ve2 = (uint32_t)(scaled[0] * scaled[0]) + (uint32_t)(scaled[1] * scaled[1]);
  powers->p2 = (uint32_t)(scaled[2] * scaled[2]) + (uint32_t)(scaled[3] * scaled[3]);
  powers->vl2 = (uint32_t)(scaled[4] * scaled[4]) + (uint32_t)(scaled[5] * scaled[5]);
}

uint16_t bj_status_word(const bj_state_t *state) {
  return (uint16_t)((state->verify == BJ_PASSED) | (state->verify == BJ_FAILED) << 1 | state->frozen << 2 |
                    state->timeout << 3 | (state->direction & 3) << 4 | (state->requests & 0xff) << 8);
}

int bj_verified(const bj_state_t *state, int enable) { return state->verify == BJ_PASSED || !enable; }

static void clear_counts(bj_state_t *state) {
  state->early = 0;
  state->late = 0;
  state->run = 0;
}

void bj_feed(bj_state_t *state, const bjs_dump_t *dump, int channel, uint32_t cfg, int enable, int replica,
             uint16_t trk_status, uint32_t lost, bj_result_t *result) {
  uint32_t threshold = (cfg & 0x1f) ? (cfg & 0x1f) : 32;
  uint32_t pass = ((cfg >> 5) & 0xf) ? ((cfg >> 5) & 0xf) : 16;
  uint32_t window = 32u << ((cfg >> 9) & 7);
  uint32_t floor = 320 + 32 * ((cfg >> 12) & 0xf);
  uint32_t early = 0, late = 0;
  int frozen_before;
  int early_win, late_win;

  memset(result, 0, sizeof(*result));
  bj_powers(dump->sums, &result->powers);

  /* start */
  if (dump->flags & BJS_FLAG_START) bj_reset(state);
  frozen_before = state->frozen;

  /* jump seen */
  if (state->frozen) {
    if ((dump->jumps & 0xff) != state->stored_jumps) {
      state->frozen = 0;
      clear_counts(state);
    } else if (++state->age >= 8) {
      state->frozen = 0;
      state->timeout = 1;
      clear_counts(state);
    }
  } else if (dump->flags & BJS_FLAG_JUMPED) {
    clear_counts(state);
  }

  /* mode change and slew */
  if (dump->flags & (BJS_FLAG_MODE_APPLIED | BJS_FLAG_SLEWED)) clear_counts(state);

  if (frozen_before || (dump->flags & BJS_FLAG_PARTIAL)) return;
  if (!enable) {
    clear_counts(state);
    return;
  }

  /* decision */
  result->decision = 1;
  if (replica != 0) {
    const bj_powers_t *p = &result->powers;
    early_win = p->ve2 > p->p2 && p->ve2 > p->vl2;
    late_win = p->vl2 > p->p2 && p->vl2 > p->ve2;
    if (early_win)
      early = state->early + 1;
    else
      early = state->early == 0 ? 0 : (state->early - 1 < threshold - 1 ? state->early - 1 : threshold - 1);
    if (late_win)
      late = state->late + 1;
    else
      late = state->late == 0 ? 0 : (state->late - 1 < threshold - 1 ? state->late - 1 : threshold - 1);
    if (early_win && early >= threshold) result->request = BJS_JUMP_LATE;
    if (late_win && late >= threshold) result->request = BJS_JUMP_EARLY;
  }
  result->early = early;
  result->late = late;
  if (result->request) {
    state->frozen = 1;
    state->stored_jumps = dump->jumps & 0xff;
    state->age = 0;
    clear_counts(state);
    state->requests = (state->requests + 1) & 0xff;
    state->direction = result->request;
    result->event = BJ_EVT_JUMP;
  } else {
    state->early = early;
    state->late = late;
  }

  /* handoff verification */
  if (state->verify == BJ_VERIFY) {
    const bj_powers_t *p = &result->powers;
    int qualifies = p->p2 > p->ve2 && p->p2 > p->vl2 && (trk_status & 0x3ff) >= floor;
    if (state->window < WINDOW_MAX) state->window++;
    state->run = qualifies ? state->run + 1 : 0;
    if (state->run >= pass) {
      state->verify = BJ_PASSED;
      result->event = BJ_EVT_PASSED;
    } else if (state->window >= window && !result->request) {
      state->verify = BJ_FAILED;
      result->irq_fail = 1;
      result->event = BJ_EVT_FAILED;
    }
  }

  if (result->event) {
    uint64_t *w = result->words;
    const bj_powers_t *p = &result->powers;
    w[0] = 4 | (uint64_t)(lost ? 1 : 0) << 9 | (uint64_t)result->event << 16 | (uint64_t)(channel & 0xff) << 24;
    w[1] = dump->first_index + dump->length;
    w[2] = (uint64_t)(result->event == BJ_EVT_JUMP ? result->request : 0) | (uint64_t)(dump->jumps & 0xff) << 8 |
           (uint64_t)(dump->slews & 0xff) << 16 | (uint64_t)(early & 0x3f) << 24 | (uint64_t)(late & 0x3f) << 32 |
           (uint64_t)bj_status_word(state) << 48;
    w[3] = p->ve2 | (uint64_t)p->p2 << 32;
    w[4] = p->vl2 | (uint64_t)(p->shift & 0x1f) << 32 | (uint64_t)trk_status << 48;
    w[5] = (cfg & 0xffff) | (uint64_t)(replica & 3) << 16 | (uint64_t)(state->run & 0x1f) << 20 |
           (uint64_t)(state->window & 0x1fff) << 32 | (uint64_t)(dump->length & 0x3ffff) << 46;
    w[6] = 0;
    w[7] = lost & 0xffff;
  }
}
