#ifndef BJSTAT_BJ_H
#define BJSTAT_BJ_H

#include <stdint.h>

#include "bjstat_signal.h"

#ifdef __cplusplus
extern "C" {
#endif

#define BJ_EVENT_WORDS 8
#define BJ_EVT_JUMP 0x30
#define BJ_EVT_PASSED 0x31
#define BJ_EVT_FAILED 0x32

enum { BJ_VERIFY, BJ_PASSED, BJ_FAILED };

typedef struct {
  uint32_t early;
  uint32_t late;
  int frozen;
  int age;
  uint32_t stored_jumps;
  int verify;
  uint32_t run;
  uint32_t window;
  uint32_t requests;
  int direction;
  int timeout;
} bj_state_t;

typedef struct {
  uint32_t ve2;
  uint32_t p2;
  uint32_t vl2;
  int shift;
} bj_powers_t;

typedef struct {
  int decision;
  int request;
  int irq_fail;
  int event;
  uint32_t early;
  uint32_t late;
  uint64_t words[BJ_EVENT_WORDS];
  bj_powers_t powers;
} bj_result_t;

void bj_reset(bj_state_t *state);
void bj_powers(const int32_t sums[12], bj_powers_t *powers);
uint16_t bj_status_word(const bj_state_t *state);
int bj_verified(const bj_state_t *state, int enable);

/* one feed beat; cfg is CH_BJ, replica PILOT_REPLICA, trk_status the loop status word of the beat */
void bj_feed(bj_state_t *state, const bjs_dump_t *dump, int channel, uint32_t cfg, int enable, int replica,
             uint16_t trk_status, uint32_t lost, bj_result_t *result);

#ifdef __cplusplus
}
#endif

#endif
