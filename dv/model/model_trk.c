#include <string.h>

#include "dm_model.h"
#include "trk_loop.h"

static trk_loop_t loops[MODEL_CHANNELS];
static uint32_t config[MODEL_CHANNELS][TRK_CFG_WORDS];
static int sync_done[MODEL_CHANNELS];
static int sync_polarity[MODEL_CHANNELS];
static uint32_t secondary_codes[4];
static int secondary_select[MODEL_CHANNELS];
static int stale[MODEL_CHANNELS];
static uint32_t run_tag[MODEL_CHANNELS];

void trk_reset(void) {
  int channel;
  for (channel = 0; channel < MODEL_CHANNELS; channel++) trk_loop_reset(&loops[channel]);
  memset(sync_done, 0, sizeof(sync_done));
  memset(sync_polarity, 0, sizeof(sync_polarity));
  memset(stale, 0, sizeof(stale));
  memset(run_tag, 0, sizeof(run_tag));
}

void trk_set_verified(int channel, int verified) {
  if (channel >= 0 && channel < MODEL_CHANNELS) trk_loop_verify(&loops[channel], verified);
}

void trk_set_step(int channel, int dir) {
  if (channel >= 0 && channel < MODEL_CHANNELS) trk_loop_step(&loops[channel], dir);
}

/* an accepted START or STOP keeps every older run away from the loops until the START dump of its own run */
void trk_restart(int channel, uint32_t run) {
  if (channel < 0 || channel >= MODEL_CHANNELS) return;
  stale[channel] = 1;
  run_tag[channel] = run;
  trk_loop_restart(&loops[channel]);
}

void trk_config(int channel, int word, uint32_t value) {
  if (channel >= 0 && channel < MODEL_CHANNELS && word >= 0 && word < TRK_CFG_WORDS) config[channel][word] = value;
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

uint32_t trk_status(int channel) { return trk_loop_status(&loops[channel]); }

static void convert(const dump_t *dump, trk_dump_t *out) {
  memset(out, 0, sizeof(*out));
  out->channel = dump->channel;
  memcpy(out->sums, dump->sums, sizeof(out->sums));
  out->first_index = dump->first_index;
  out->length = dump->length;
  out->code_phase = ((uint64_t)(dump->phase.chip & 0xfff) << 32) | dump->phase.fraction;
  out->epoch = dump->phase.code_count;
  out->second = dump->phase.second & 0xffff;
  out->jumps = dump->jumps;
  out->slews = dump->slews;
  out->code_rate = dump->code_rate;
  out->carr_rate = (uint32_t)dump->carr_rate;
  out->flags = dump->flags;
}

static void emit_record(const uint64_t *words, int count, int ring) {
  record_t record;
  memset(&record, 0, sizeof(record));
  record.ring = ring;
  record.words = count;
  memcpy(record.word, words, sizeof(uint64_t) * (size_t)count);
  if (ring == RING_DUMP) {
    model_emit_dump_record(&record);
  } else {
    model_emit_event((int)((words[0] >> 24) & 0xff), (int)((words[0] >> 16) & 0xff), words[1], &words[2]);
  }
}

/* a stale dump is recorded but never reaches the bump-jump and sync units */
static void emit_record_unfed(const uint64_t *words) {
  record_t record;
  memset(&record, 0, sizeof(record));
  record.ring = RING_DUMP;
  record.words = TRK_RECORD_WORDS;
  memcpy(record.word, words, sizeof(uint64_t) * TRK_RECORD_WORDS);
  model_emit_stale_dump_record(&record);
}

/* the loop arithmetic is the loop processor's own model */
void trk_dump(const dump_t *dump) {
  int channel = dump->channel;
  trk_loop_t *loop = &loops[channel];
  trk_dump_t in;
  trk_result_t result;
  trk_sync_t sync;
  uint64_t record[TRK_RECORD_WORDS];
  uint64_t event[TRK_EVENT_WORDS];
  update_t update;
  int k;

  convert(dump, &in);
  if (dump->run != run_tag[channel]) {
    stale[channel] = 1;
  } else if (dump->flags & DUMP_START) {
    stale[channel] = 0;
  }
  if (dump->run != run_tag[channel] || stale[channel]) {
    trk_loop_partial(loop, &in);
    trk_dump_record(&in, NULL, record);
    emit_record_unfed(record);
    model_status_changed(channel, dump->first_index + dump->length, trk_loop_status(loop));
    return;
  }
  if (dump->flags & DUMP_PARTIAL) {
    trk_loop_partial(loop, &in);
    trk_dump_record(&in, NULL, record);
    emit_record(record, TRK_RECORD_WORDS, RING_DUMP);
    model_status_changed(channel, dump->first_index + dump->length, trk_loop_status(loop));
    return;
  }

  sync.done = sync_done[channel];
  sync.polarity = sync_polarity[channel];
  sync.sec_code = secondary_codes[secondary_select[channel]];
  trk_loop_run(loop, &in, config[channel], &sync, &result);
  trk_dump_record(&in, &result, record);
  emit_record(record, TRK_RECORD_WORDS, RING_DUMP);
  model_status_changed(channel, dump->first_index + dump->length, trk_loop_status(loop));

  update.channel = channel;
  update.code_rate = result.update.code_rate;
  update.carr_rate = (int32_t)result.update.carr_rate;
  update.jump = result.update.jump;
  update.not_before = result.update.not_before;
  model_emit_update(&update);

  for (k = 0; k < result.events; k++) {
    trk_event_record(&in, &result, result.event_code[k], event);
    emit_record(event, TRK_EVENT_WORDS, RING_EVENT);
  }
}
