#include <stdlib.h>
#include <string.h>

#include "dm_dpi.h"
#include "dm_model.h"

typedef struct {
  record_t *items;
  int *matched;
  int count;
  int capacity;
} record_list_t;

/* the bump-jump and sync models are linked only into the tests that list them */
extern void chan_reset(void) __attribute__((weak));
extern void chan_dump_record(record_t *record) __attribute__((weak));
extern void chan_update(update_t *update) __attribute__((weak));
extern void chan_event(int channel, int code, uint64_t *words) __attribute__((weak));
extern void chan_mode_applied(int channel, const loop_set_t *set) __attribute__((weak));
extern void chan_run(int channel) __attribute__((weak));

static record_list_t expected[MODEL_RINGS];
static latch_t *latches;
static int latch_count;
static int latch_capacity;

static void push_record(record_list_t *list, const record_t *record) {
  if (list->count == list->capacity) {
    list->capacity = list->capacity ? 2 * list->capacity : 256;
    list->items = (record_t *)realloc(list->items, (size_t)list->capacity * sizeof(record_t));
    list->matched = (int *)realloc(list->matched, (size_t)list->capacity * sizeof(int));
  }
  list->items[list->count] = *record;
  list->matched[list->count] = 0;
  list->count++;
}

void model_emit_dump_record(const record_t *record) {
  record_t copy = *record;
  if (chan_dump_record) chan_dump_record(&copy);
  push_record(&expected[RING_DUMP], &copy);
}

void model_emit_stale_dump_record(const record_t *record) { push_record(&expected[RING_DUMP], record); }

/* records of the bump-jump and sync units on the event ring */
void model_emit_chan_record(const record_t *record) { push_record(&expected[RING_EVENT], record); }

void model_emit_meas_record(const record_t *record) { push_record(&expected[RING_MEAS], record); }

/* a whole event record of dm_time, LOST flag and lost count included */
void model_emit_event_record(const record_t *record) { push_record(&expected[RING_EVENT], record); }

void model_emit_event(int channel, int code, uint64_t index, const uint64_t *words) {
  record_t record;
  int k;
  memset(&record, 0, sizeof(record));
  record.ring = RING_EVENT;
  record.words = 8;
  record.word[0] = REC_EVENT | ((uint64_t)(code & 0xff) << 16) | ((uint64_t)(channel & 0xff) << 24);
  record.word[1] = index;
  if (words) {
    for (k = 0; k < 6; k++) record.word[2 + k] = words[k];
  }
  if (chan_event) chan_event(channel, code, &record.word[2]);
  push_record(&expected[RING_EVENT], &record);
}

/* the loop processor finishes far inside UPDATE_LEAD, so every update is at its engine in time */
void model_emit_update(const update_t *update) {
  update_t copy = *update;
  if (chan_update) chan_update(&copy);
  engine_update(&copy);
}

void model_emit_latch(const latch_t *latch) {
  if (latch_count == latch_capacity) {
    latch_capacity = latch_capacity ? 2 * latch_capacity : 256;
    latches = (latch_t *)realloc(latches, (size_t)latch_capacity * sizeof(latch_t));
  }
  latches[latch_count++] = *latch;
  time_latch(latch);
}

/* the run pulse of an accepted START or STOP */
void model_emit_run(int channel, uint32_t tag) {
  trk_restart(channel, tag);
  if (chan_run) chan_run(channel);
}

void model_emit_mode_applied(int channel, const loop_set_t *set) {
  if (regs_mode_applied(channel, set) && chan_mode_applied) chan_mode_applied(channel, set);
}

void model_reset(void) {
  int ring;
  for (ring = 0; ring < MODEL_RINGS; ring++) expected[ring].count = 0;
  latch_count = 0;
  model_fe_reset();
  time_reset(MODEL_CHANNELS);
  engine_reset();
  trk_reset();
  if (chan_reset) chan_reset();
}

void model_code_write(int word, int value) { model_code_store(word, (uint32_t)value); }

void model_sample(long long index, int sample_i, int sample_q, int latch_now) {
  engine_sample((uint64_t)index, sample_i, sample_q, latch_now);
}

void model_engine_command(int op, int channel, long long index, long long start_index, int fraction, int chip,
                          int code_count, int second, int carr_phase, int code_rate, int carr_rate, long long mode,
                          long long slew) {
  code_phase_t phase;
  phase.fraction = (uint32_t)fraction;
  phase.chip = (uint32_t)chip;
  phase.code_count = (uint32_t)code_count;
  phase.second = (uint32_t)second & 0xffff;
  engine_command(op, channel, (uint64_t)index, (uint64_t)start_index, phase, (uint32_t)carr_phase,
                 (uint32_t)code_rate, (int32_t)carr_rate, (uint64_t)mode, (int64_t)slew, NULL);
}

void model_trk_config(int channel, int word, int value) { trk_config(channel, word, (uint32_t)value); }

int model_trk_status(int channel) {
  if (channel < 0 || channel >= MODEL_CHANNELS) return 0;
  return (int)trk_status(channel);
}

int model_expected_count(int ring) {
  if (ring < 0 || ring >= MODEL_RINGS) return 0;
  return expected[ring].count;
}

long long model_expected_word(int ring, int record, int word) {
  if (ring < 0 || ring >= MODEL_RINGS || record < 0 || record >= expected[ring].count) return 0;
  if (word < 0 || word >= MODEL_RECORD_WORDS) return 0;
  return (long long)expected[ring].items[record].word[word];
}

int model_expected_words(int ring, int record) {
  if (ring < 0 || ring >= MODEL_RINGS || record < 0 || record >= expected[ring].count) return 0;
  return expected[ring].items[record].words;
}

/*
 * Records of different channels leave in an order the specification leaves
 * free, so a record is matched by its key: channel and first index for a
 * dump, code, channel and index for an event, and the epoch index for a
 * front-end record.
 */
int model_find_record(int ring, long long word0, long long word1) {
  const record_list_t *list;
  int k;
  uint64_t key_mask = ring == RING_EVENT ? 0xffff000full : 0x00ff000full;
  if (ring < 0 || ring >= MODEL_RINGS) return -1;
  /* a front-end record has no channel, and its flags are compared as data */
  if (((uint64_t)word0 & 0xf) == REC_FRONT_END) key_mask = 0xf;
  list = &expected[ring];
  for (k = 0; k < list->count; k++) {
    if (list->matched[k]) continue;
    if (((list->items[k].word[0] ^ (uint64_t)word0) & key_mask) == 0 && list->items[k].word[1] == (uint64_t)word1) {
      return k;
    }
  }
  return -1;
}

void model_mark_matched(int ring, int record) {
  if (ring < 0 || ring >= MODEL_RINGS || record < 0 || record >= expected[ring].count) return;
  expected[ring].matched[record] = 1;
}

int model_unmatched(int ring) {
  int k;
  int count = 0;
  if (ring < 0 || ring >= MODEL_RINGS) return 0;
  for (k = 0; k < expected[ring].count; k++) count += !expected[ring].matched[k];
  return count;
}

int model_expected_matched(int ring, int record) {
  if (ring < 0 || ring >= MODEL_RINGS || record < 0 || record >= expected[ring].count) return 0;
  return expected[ring].matched[record];
}

int model_latch_count(void) { return latch_count; }

int model_word_ok(int ring, int record, int word, long long value) {
  const record_t *r;
  int k;
  if (ring < 0 || ring >= MODEL_RINGS || record < 0 || record >= expected[ring].count) return 0;
  if (word < 0 || word >= MODEL_RECORD_WORDS) return 0;
  r = &expected[ring].items[record];
  if (r->word[word] == (uint64_t)value) return 1;
  if (word == 0 && ((r->word[0] ^ (uint64_t)value) & ~r->loose_word0) == 0) return 1;
  if (word != r->alternate_word) return 0;
  for (k = 0; k < r->alternates; k++) {
    if (r->alternate[k] == (uint64_t)value) return 1;
  }
  return 0;
}

/* records that the block must have published by the time the bus shows index */
int model_unmatched_before(int ring, long long index) {
  int k;
  int count = 0;
  if (ring < 0 || ring >= MODEL_RINGS) return 0;
  for (k = 0; k < expected[ring].count; k++) {
    const record_t *r = &expected[ring].items[k];
    uint64_t end = r->word[1] + (ring == RING_DUMP ? (r->word[2] & 0x3ffff) : 0);
    if (!expected[ring].matched[k] && end < (uint64_t)index) count++;
  }
  return count;
}
