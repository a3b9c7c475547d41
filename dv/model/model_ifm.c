#include "model_ifm.h"

#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define EVENT_QUEUE 4096
#define RECORD_QUEUE 256
#define CFG_WORDS 16
#define STATUS_WORDS 16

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
  uint32_t pending[CFG_WORDS];
  int pending_valid;
  int registers;

  /* delay line of input samples since the last alignment */
  int line_i[IFMM_LATENCY], line_q[IFMM_LATENCY];
  long long taken;

  /* outputs of the last step */
  int out_valid, out_i, out_q;
  long long out_index;
  int exclude;
  int cfg_taken;
  int irq_pulses;
  uint32_t status[STATUS_WORDS];

  /* queues */
  event_t events[EVENT_QUEUE];
  int event_head, event_count;
  record_t records[RECORD_QUEUE];
  int record_head, record_count;
} model_t;

static model_t m;

void ifmm_reset(void) {
  memset(&m, 0, sizeof(m));
}

void ifmm_realign(void) {
  m.taken = 0;
  memset(m.line_i, 0, sizeof(m.line_i));
  memset(m.line_q, 0, sizeof(m.line_q));
}

void ifmm_fe_window(int window_event, int window) {
  m.window_event = window_event;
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
  m.epoch_armed = epoch_armed;
}

void ifmm_pending_word(int word, int value) {
  if (word >= 0 && word < CFG_WORDS) m.pending[word] = (uint32_t)value;
}

void ifmm_pending_valid(int valid) { m.pending_valid = valid != 0; }

void ifmm_use_registers(int on) { m.registers = on != 0; }

/* one capture sample */
int ifmm_step(long long index, int sample_i, int sample_q, int restart, int latch) {
  int slot = (int)(m.taken % IFMM_LATENCY);
  (void)index;
  (void)restart;
  (void)latch;
  m.cfg_taken = 0;
  m.irq_pulses = 0;

  m.out_valid = m.taken >= IFMM_LATENCY;
  m.out_index = m.out_valid ? m.taken - IFMM_LATENCY : 0;
  m.out_i = m.line_i[slot];
  m.out_q = m.line_q[slot];
  m.line_i[slot] = sample_i;
  m.line_q[slot] = sample_q;
  m.taken++;
  return m.out_valid;
}

int ifmm_out_valid(void) { return m.out_valid; }
int ifmm_out_i(void) { return m.out_i; }
int ifmm_out_q(void) { return m.out_q; }
long long ifmm_out_index(void) { return m.out_index; }
int ifmm_exclude(void) { return m.exclude; }
int ifmm_cfg_taken(void) { return m.cfg_taken; }
int ifmm_irq_pulses(void) { return m.irq_pulses; }

int ifmm_status_word(int word) {
  return (word >= 0 && word < STATUS_WORDS) ? (int)m.status[word] : 0;
}

int ifmm_event_count(void) { return m.event_count; }

long long ifmm_event_word(int event, int word) {
  if (event < 0 || event >= m.event_count || word < 0 || word >= IFMM_EVENT_WORDS) return 0;
  return m.events[(m.event_head + event) % EVENT_QUEUE].word[word];
}

void ifmm_event_pop(void) {
  if (m.event_count == 0) return;
  m.event_head = (m.event_head + 1) % EVENT_QUEUE;
  m.event_count--;
}

int ifmm_record_count(void) { return m.record_count; }

int ifmm_record_flags(int record) {
  if (record < 0 || record >= m.record_count) return 0;
  return m.records[(m.record_head + record) % RECORD_QUEUE].flags;
}

long long ifmm_record_word(int record, int word) {
  if (record < 0 || record >= m.record_count || word < 0 || word >= IFMM_RECORD_WORDS) return 0;
  return m.records[(m.record_head + record) % RECORD_QUEUE].word[word];
}

void ifmm_record_pop(void) {
  if (m.record_count == 0) return;
  m.record_head = (m.record_head + 1) % RECORD_QUEUE;
  m.record_count--;
}

long long ifmm_probe(int what) {
  (void)what;
  return 0;
}

#ifdef __cplusplus
}
#endif
