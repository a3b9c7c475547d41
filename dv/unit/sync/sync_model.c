#include "sync_model.h"

#include <string.h>

#define ALTERNATE 0x0aaaaaau
#define MASK25 0x1ffffffu

static int popcount25(uint32_t value) { return __builtin_popcount(value & MASK25); }

static int next_epoch(int epoch) { return epoch == SYNC_CHIPS - 1 ? 0 : epoch + 1; }

static uint32_t rotate(uint32_t code, int r) {
  uint32_t out = 0;
  for (int j = 0; j < SYNC_CHIPS; j++)
    if ((code >> ((r + j) % SYNC_CHIPS)) & 1) out |= 1u << j;
  return out;
}

static void push_record(sync_model_t *model, const uint64_t *words) {
  int tail;
  if (model->record_count >= SYNC_QUEUE_LIMIT) return;
  tail = (model->record_head + model->record_count) % SYNC_QUEUE_LIMIT;
  memcpy(model->records[tail].words, words, sizeof(model->records[tail].words));
  model->records[tail].starts = model->channels[(words[0] >> 24) & 0xff].starts;
  model->records[tail].closed_by_run = 0;
  model->record_count++;
}

static void push_symbols(sync_model_t *model, int c, int count, uint64_t index, uint32_t number, int epoch, int pol,
                         const uint8_t *syms) {
  sync_channel_model_t *ch = &model->channels[c];
  uint64_t words[SYNC_RECORD_WORDS] = {0};
  words[0] = 5u | (uint64_t)pol << 9 | (uint64_t)ch->lost_pending << 10 | (uint64_t)count << 16 | (uint64_t)c << 24;
  words[1] = index;
  words[2] = number | (uint64_t)epoch << 32;
  for (int i = 0; i < SYNC_SYMBOLS; i++)
    if (i < count) words[3 + i / 8] |= (uint64_t)syms[i] << (8 * (i % 8));
  push_record(model, words);
  ch->lost_pending = 0;
}

static void push_event(sync_model_t *model, int c, int code, uint64_t index, uint64_t word2, uint64_t word3) {
  uint64_t words[SYNC_RECORD_WORDS] = {0};
  words[0] = 4u | (uint64_t)code << 16 | (uint64_t)c << 24;
  words[1] = index;
  words[2] = word2;
  words[3] = word3;
  push_record(model, words);
}

static void push_step(sync_model_t *model, int c, int dir) {
  if (model->step_count < 64) {
    model->steps[(model->step_head + model->step_count) % 64] = (sync_step_t){c, dir};
    model->step_count++;
  }
}

static void load_slew(sync_model_t *model, int c, int d) {
  int ds = d <= 12 ? d : d - 25;
  model->slew_valid = 1;
  model->slew.channel = c;
  model->slew.chips = ds * 4092;
  if (model->slew_count < 64) {
    model->slews[(model->slew_head + model->slew_count) % 64] = model->slew;
    model->slew_count++;
  }
}

void sync_model_reset(sync_model_t *model) { memset(model, 0, sizeof(*model)); }

/* an accepted START or STOP closes the open record and leaves the rest of the channel as it is */
void sync_model_run(sync_model_t *model, int c) {
  sync_channel_model_t *ch = &model->channels[c];
  if (ch->sym_count == 0) return;
  push_symbols(model, c, ch->sym_count, ch->rec_index, ch->rec_number, ch->rec_epoch, ch->rec_pol, ch->syms);
  model->records[(model->record_head + model->record_count - 1) % SYNC_QUEUE_LIMIT].closed_by_run = 1;
  ch->sym_count = 0;
  model->closes++;
}

void sync_model_slew_fire(sync_model_t *model) {
  if (!model->slew_valid) return;
  model->slew_valid = 0;
  model->channels[model->slew.channel].slew_sent = 1;
}

uint16_t sync_model_status(const sync_model_t *model, int c) {
  const sync_channel_model_t *ch = &model->channels[c];
  return (uint16_t)(ch->state | ch->done << 3 | ch->polarity << 4 | ch->data_pol << 5 | ch->gps << 6 |
                    ch->lost_sticky << 7 | ch->fill << 8 | (ch->steps & 7) << 13);
}

typedef struct {
  int unique;
  int r;
  int half;
  int pol;
  int d;
} match_t;

static match_t evaluate(uint32_t hist, uint32_t code, int max_errors, int step_off, int epoch) {
  match_t match = {0, 0, 0, 0, 0};
  int matches = 0;
  for (int h = 0; h < 2 * SYNC_CHIPS; h++) {
    int half = h >= SYNC_CHIPS;
    int r = h % SYNC_CHIPS;
    int n;
    if (half && step_off) continue;
    n = popcount25(hist ^ rotate(code, r) ^ (half ? ALTERNATE : 0));
    for (int pol = 0; pol < 2; pol++) {
      int hit = pol ? n >= SYNC_CHIPS - max_errors : n <= max_errors;
      if (hit) {
        matches++;
        match.r = r;
        match.half = half;
        match.pol = pol;
      }
    }
  }
  match.unique = matches == 1;
  match.d = ((match.r - epoch - 1) % SYNC_CHIPS + SYNC_CHIPS) % SYNC_CHIPS;
  return match;
}

static uint32_t magnitude_shifted(int32_t x) {
  uint32_t value = x < 0 ? (uint32_t)0 - (uint32_t)x : (uint32_t)x;
  return value >> 4;
}

static uint8_t soft_symbol(int32_t data, int data_pol, int shift) {
  int64_t value = data_pol ? -(int64_t)data : (int64_t)data;
  value >>= shift;
  if (value > 127) value = 127;
  if (value < -127) value = -127;
  return (uint8_t)(int8_t)value;
}

static void enter_synced(sync_model_t *model, int c, const sync_beat_t *beat, int data_invert) {
  sync_channel_model_t *ch = &model->channels[c];
  int ds = ch->d <= 12 ? ch->d : ch->d - 25;
  uint32_t chips = (uint32_t)(ds * 4092);
  ch->state = SYNC_SYNCED;
  ch->data_pol = ch->pol ^ data_invert;
  ch->sym_count = 0;
  ch->done = 1;
  ch->polarity = ch->pol;
  push_event(model, c, 0x40, beat->first_index,
             (uint64_t)ch->d | (uint64_t)ch->pol << 8 | (uint64_t)ch->data_pol << 9 | (uint64_t)chips << 32, 0);
  push_event(model, c, 0x43, beat->first_index, (uint64_t)ch->data_pol | (uint64_t)ch->pol << 1, 0);
  model->irq_count++;
  model->gained++;
}

void sync_model_beat(sync_model_t *model, const sync_beat_t *beat, const sync_inputs_t *in) {
  int c = beat->channel;
  sync_channel_model_t *ch = &model->channels[c];
  int step_off = in->cfg & 1;
  int max_errors = (in->cfg >> 1) & 7;
  int loss_limit = (in->cfg >> 4) & 15 ? (int)((in->cfg >> 4) & 15) : 8;
  int data_invert = (in->cfg >> 8) & 1;
  int shift = (in->cfg >> 16) & 31;
  uint32_t code = in->sec_code[(in->sec_sel >> (2 * c)) & 3] & MASK25;
  int phase_lock = (in->phase_lock >> c) & 1;
  int slew_free = !model->slew_valid;
  int slew_sent = ch->slew_sent;
  int sign = beat->pilot_i < 0;
  int epoch = (int)beat->epoch;
  int cont, slewed, keep;
  uint32_t hist_new;
  int fill_new;
  uint32_t power, acc_new;
  match_t match;
  int errors;

  /* a restart clears LOST before it queues the record it closes; the pending LOSS flag stays */
  if (beat->flags & (SYNC_FLAG_START | SYNC_FLAG_GPS)) {
    uint32_t number = ch->number;
    int starts = ch->starts + 1;
    int lost_pending, sym_count = ch->sym_count;
    ch->starts = starts;
    ch->lost_sticky = 0;
    if (sym_count)
      push_symbols(model, c, ch->sym_count, ch->rec_index, ch->rec_number, ch->rec_epoch, ch->rec_pol, ch->syms);
    lost_pending = ch->lost_pending;
    memset(ch, 0, sizeof(*ch));
    ch->number = number;
    ch->lost_pending = lost_pending;
    ch->starts = starts;
    ch->gps = (beat->flags & SYNC_FLAG_GPS) != 0;
    return;
  }
  ch->gps = 0;

  /* the first dump that shows a sent slew is checked even when a jump made it partial */
  if (beat->flags & SYNC_FLAG_PARTIAL) {
    int short_jump = (beat->flags & SYNC_FLAG_JUMPED) && beat->length < 65536;
    int expected;
    if (ch->state != SYNC_SLEW || !slew_sent || !ch->last_valid || beat->slews == ch->last_slews) return;
    expected = (ch->last_epoch + 1 + ch->d - short_jump + SYNC_CHIPS) % SYNC_CHIPS;
    if (epoch == expected) {
      enter_synced(model, c, beat, data_invert);
      ch->fill = 0;
    } else {
      ch->state = SYNC_SEARCH;
      ch->fill = 0;
    }
    ch->last_epoch = epoch;
    ch->last_valid = 1;
    ch->last_slews = beat->slews;
    return;
  }

  cont = ch->last_valid && epoch == next_epoch(ch->last_epoch);
  slewed = ch->last_valid && beat->slews != ch->last_slews;
  keep = phase_lock && cont;
  if (!phase_lock) {
    hist_new = ch->hist;
    fill_new = 0;
  } else {
    hist_new = ((ch->hist >> 1) | (uint32_t)sign << 24) & MASK25;
    fill_new = cont ? (ch->fill == SYNC_CHIPS ? SYNC_CHIPS : ch->fill + 1) : 1;
  }
  power = magnitude_shifted(beat->pilot_i) + magnitude_shifted(beat->pilot_q);
  acc_new = ch->acc + power;
  match = evaluate(hist_new, code, max_errors, step_off, epoch);
  {
    int n0 = popcount25(hist_new ^ rotate(code, next_epoch(epoch)));
    errors = ch->pol ? SYNC_CHIPS - n0 : n0;
  }

  switch (ch->state) {
    case SYNC_SEARCH:
    case SYNC_CONFIRM:
      ch->hist = hist_new;
      ch->fill = fill_new;
      if (!keep) {
        ch->state = SYNC_SEARCH;
      } else if (fill_new == SYNC_CHIPS) {
        int confirms = match.unique && match.d == ch->d && match.half == ch->half && (ch->half || match.pol == ch->pol);
        if (ch->state == SYNC_CONFIRM && ch->count + 1 != 25) {
          ch->count++;
        } else if (ch->state == SYNC_CONFIRM && confirms) {
          ch->count = 0;
          ch->acc = 0;
          if (ch->half) {
            ch->state = SYNC_STEP_MEASURE;
          } else {
            ch->state = SYNC_SLEW;
            ch->slew_sent = 0;
            if (slew_free) load_slew(model, c, ch->d);
          }
        } else if (match.unique) {
          ch->state = SYNC_CONFIRM;
          ch->d = match.d;
          ch->half = match.half;
          ch->pol = match.pol;
          ch->count = 0;
          model->candidates++;
        } else {
          ch->state = SYNC_SEARCH;
        }
      }
      break;

    case SYNC_SLEW:
      if (!slew_sent) {
        if (slew_free) load_slew(model, c, ch->d);
      } else if (slewed) {
        int expected = (ch->last_epoch + 1 + ch->d) % SYNC_CHIPS;
        if (ch->last_valid && epoch == expected) {
          enter_synced(model, c, beat, data_invert);
          ch->hist = ((ch->hist >> 1) | (uint32_t)sign << 24) & MASK25;
          ch->fill = 1;
        } else {
          ch->state = SYNC_SEARCH;
          ch->fill = 0;
        }
      } else if (ch->count + 1 == 8) {
        ch->state = SYNC_SEARCH;
        ch->fill = 0;
        ch->count = 0;
      } else {
        ch->count++;
      }
      break;

    case SYNC_SYNCED: {
      int index;
      int lost = 0;
      int reason = 0;
      int lost_errors = 0;
      if (ch->sym_count && !cont) {
        push_symbols(model, c, ch->sym_count, ch->rec_index, ch->rec_number, ch->rec_epoch, ch->rec_pol, ch->syms);
        ch->sym_count = 0;
      }
      index = ch->sym_count;
      if (index == 0) {
        memset(ch->syms, 0, sizeof(ch->syms));
        ch->rec_index = beat->first_index;
        ch->rec_number = ch->number;
        ch->rec_epoch = epoch;
        ch->rec_pol = ch->data_pol;
      }
      ch->syms[index] = soft_symbol(beat->data_i, ch->data_pol, shift);
      ch->sym_count = index + 1;
      ch->number++;
      ch->hist = hist_new;
      ch->fill = fill_new;
      if (!phase_lock) {
        lost = 1;
        reason = 2;
      } else if (slewed && !cont) {
        lost = 1;
        reason = 3;
      } else if (fill_new == SYNC_CHIPS && errors >= loss_limit) {
        lost = 1;
        reason = 1;
        lost_errors = errors;
      }
      if (lost || ch->sym_count == SYNC_SYMBOLS) {
        push_symbols(model, c, ch->sym_count, ch->rec_index, ch->rec_number, ch->rec_epoch, ch->rec_pol, ch->syms);
        ch->sym_count = 0;
      }
      if (lost) {
        ch->state = SYNC_SEARCH;
        ch->data_pol = 0;
        ch->done = 0;
        ch->polarity = 0;
        push_event(model, c, 0x41, beat->first_index, (uint64_t)reason | (uint64_t)lost_errors << 8, 0);
        model->irq_count++;
        model->lost++;
      }
      break;
    }

    case SYNC_STEP_MEASURE:
      ch->acc = acc_new;
      if (ch->count + 1 == 8) {
        ch->before = acc_new;
        ch->state = SYNC_STEP_SETTLE;
        ch->count = 0;
        ch->steps = (ch->steps + 1) & 7;
        push_step(model, c, 0);
        push_event(model, c, 0x42, beat->first_index, 0, (uint64_t)ch->before);
        model->irq_count++;
      } else {
        ch->count++;
      }
      break;

    case SYNC_STEP_SETTLE:
      if (ch->count + 1 == 2) {
        ch->state = SYNC_STEP_AFTER;
        ch->count = 0;
        ch->acc = 0;
      } else {
        ch->count++;
      }
      break;

    case SYNC_STEP_AFTER:
      ch->acc = acc_new;
      if (ch->count + 1 == 8) {
        uint64_t scaled = (uint64_t)acc_new + (acc_new >> 1);
        ch->count = 0;
        if (scaled < ch->before) {
          ch->state = SYNC_STEP_BACK;
          ch->steps = (ch->steps + 1) & 7;
          push_step(model, c, 1);
          push_event(model, c, 0x42, beat->first_index, 1 | 2, (uint64_t)ch->before | (uint64_t)acc_new << 32);
          model->irq_count++;
        } else {
          ch->state = SYNC_SEARCH;
          ch->fill = 0;
        }
      } else {
        ch->count++;
      }
      break;

    default:
      ch->state = SYNC_SEARCH;
      ch->fill = 0;
      ch->steps = (ch->steps + 1) & 7;
      push_step(model, c, 1);
      push_event(model, c, 0x42, beat->first_index, 1 | 2, (uint64_t)ch->before | (uint64_t)ch->acc << 32);
      model->irq_count++;
      break;
  }

  ch->last_epoch = epoch;
  ch->last_valid = 1;
  ch->last_slews = beat->slews;
}
