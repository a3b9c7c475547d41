#ifndef MODEL_IFM_H
#define MODEL_IFM_H

#ifdef __cplusplus
extern "C" {
#endif

#define IFMM_LATENCY 1032
#define IFMM_REG_BASE 0x10100
#define IFMM_REG_LAST 0x1017f
#define IFMM_RECORD_WORDS 8
#define IFMM_EVENT_WORDS 8
#define IFMM_SECTIONS 2

/* event codes */
#define IFMM_EVT_TONE_DETECTED 0x50
#define IFMM_EVT_TONE_CLEARED 0x51
#define IFMM_EVT_OVERLOAD_START 0x52
#define IFMM_EVT_OVERLOAD_END 0x53

/* rec_flags bits, as on the port */
#define IFMM_FLAG_OVERLOAD 0x01
#define IFMM_FLAG_DETECT1 0x02
#define IFMM_FLAG_INSERT1 0x04
#define IFMM_FLAG_DETECT2 0x08
#define IFMM_FLAG_INSERT2 0x10
#define IFMM_FLAG_SOURCE_SHIFT 5

/* bus sources */
#define IFMM_SOURCE_BLANKER 0
#define IFMM_SOURCE_SECTION1 1
#define IFMM_SOURCE_SECTION2 2

/* one call of ifmm_step per capture sample, after the setters of that sample
   period; the step gives the bus sample shown in the same period */

/* reset and realign */
void ifmm_reset(void);
void ifmm_realign(void);

/* front end: the AGC window pulse of this sample and the window setting */
void ifmm_fe_window(int window_event, int window);

/* front end: gain word, AGC count and DC estimates as seen by the latch */
void ifmm_fe_state(int agc_gain, int agc_count, int dc_i, int dc_q);

/* next measurement epoch on the bus timeline, and whether epochs run */
void ifmm_epoch(long long epoch_index, int epoch_armed);

/* the same with epoch_armed in each slot of the period, bit s for slot s */
void ifmm_epoch_slots(long long epoch_index, int armed_slots);

/* pending settings given as the cfg_pending vector, 32 bits per word, and its
   valid level; used while register mode is off (the unit bench) */
void ifmm_pending_word(int word, int value);
void ifmm_pending_valid(int valid);
int ifmm_cfg_width(void);
int ifmm_pending_get(int word);

/* register mode (the top-level model): the pending set, its valid level and the
   restart pulses come from ifmm_reg_write instead; returns 0, or 1 for SLVERR */
void ifmm_use_registers(int on);
int ifmm_reg_write(int address, int data, int strb, long long bus_index);
int ifmm_reg_read(int address, int *data);

/* one capture sample: index, value (signed, one fractional bit), notch restart
   pulses of this period (bit 0 section 1), latch_epoch of the bus sample shown
   in this period; returns the bus sample_valid */
int ifmm_step(long long index, int sample_i, int sample_q, int restart, int latch);

/* results of the last step */
int ifmm_out_valid(void);
int ifmm_out_i(void);
int ifmm_out_q(void);
long long ifmm_out_index(void);
int ifmm_exclude(void);
int ifmm_cfg_taken(void);
int ifmm_irq_pulses(void);

/* live state for the registers after the step, as the status vector shows it in
   slot 0 of the next period, 32 bits per word */
int ifmm_status_word(int word);
int ifmm_status_width(void);

/* event records in queue order: count, words 0 to 7 of the oldest, pop; the
   transitions of the sample that a step loads into the bus register are queued
   by the next step (the unit queues them in slots 1 to 7 of the next period) or
   by a realign */
int ifmm_event_count(void);
long long ifmm_event_word(int event, int word);
void ifmm_event_pop(void);

/* a record left the four-record queue of the unit (its beat 7 shown); the model
   loses records that find the queue full */
void ifmm_event_leave(void);

/* front-end records latched at latch_epoch: count, rec_flags, words 2 to 7 of
   record r (words 0 and 1 as the header and epoch index they belong with), pop */
int ifmm_record_count(void);
int ifmm_record_flags(int record);
long long ifmm_record_word(int record, int word);
void ifmm_record_pop(void);

/* internal state for debugging and coverage, unknown names return 0; the bus
   register after the last step is the sample that the next period shows */
#define IFMM_PROBE_BUS_VALID 20
#define IFMM_PROBE_BUS_I 21
#define IFMM_PROBE_BUS_Q 22
#define IFMM_PROBE_BUS_INDEX 23
long long ifmm_probe(int what);

#ifdef __cplusplus
}
#endif

#endif
