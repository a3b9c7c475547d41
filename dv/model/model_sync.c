#include <string.h>

#include "dm_model.h"

#define SECONDARY_CHIPS 25
#define E1_CHIPS 4092
#define SYMBOLS_PER_RECORD 16
#define STEP_DWELL 8
#define STEP_SETTLE_DUMPS 2
#define SLEW_WAIT 8
#define LOSS_DEFAULT 8
#define REC_SYMBOL 5
#define QUEUE_RECORDS 64
#define SYMBOL_LOSS (1ull << 10)
#define CHECK_SHORT 65536u

/* a sync slew reaches dm_regs a few samples after the dump's end; any point
   before SLEW_LEAD expires gives the same boundary, unless firmware commands
   meet it there, and then the testbench gives the sample of its arrival */
#define SLEW_DELAY 16
#define NO_SAMPLE UINT64_MAX
#define EXAMINE_LAG 32

#define EVT_SYNC_GAINED 0x40
#define EVT_SYNC_LOST 0x41
#define EVT_CARRIER_STEP 0x42
#define EVT_POLARITY 0x43

enum {
  SYNC_SEARCH,
  SYNC_CONFIRM,
  SYNC_SLEW,
  SYNC_SYNCED,
  SYNC_STEP_MEASURE,
  SYNC_STEP_SETTLE,
  SYNC_STEP_AFTER,
  SYNC_STEP_BACK
};

typedef struct {
  int count;
  uint64_t first_index;
  uint32_t first_number;
  uint32_t first_epoch;
  int polarity;
  int8_t symbols[SYMBOLS_PER_RECORD];
} symbol_record_t;

typedef struct {
  int state;
  uint32_t history;
  int fill;
  int last_valid;
  uint32_t last_epoch;
  uint32_t last_slews;
  int offset;
  int half;
  int polarity;
  int count;
  uint32_t before;
  uint32_t acc;
  int data_polarity;
  int steps;
  int slew_sent;
  int32_t slew_chips;
  symbol_record_t open;
  uint32_t number;
  int done;
  int gps;
  int lost;
  int loss_pending;
} sync_channel_t;

typedef struct {
  int found;
  int rotation;
  int half;
  int polarity;
} match_t;

/* the one request register between dm_sync and dm_regs */
typedef struct {
  int valid;
  int channel;
  int32_t chips;
  uint32_t run;
  uint64_t arrival;
  uint64_t next;
} slew_request_t;

static sync_channel_t state[MODEL_CHANNELS];
static int slews_sent;
static int queued;
static slew_request_t request;
static int arrival_given;
static uint64_t command_sample;
static uint64_t firmware_slew_sample[MODEL_CHANNELS];
static int sync_slew_in_engine[MODEL_CHANNELS];
static slew_request_t waiting[MODEL_CHANNELS];

void sync_reset(void) {
  int channel;
  memset(state, 0, sizeof(state));
  slews_sent = 0;
  queued = 0;
  memset(&request, 0, sizeof(request));
  arrival_given = 0;
  command_sample = NO_SAMPLE;
  for (channel = 0; channel < MODEL_CHANNELS; channel++) firmware_slew_sample[channel] = NO_SAMPLE;
  memset(sync_slew_in_engine, 0, sizeof(sync_slew_in_engine));
  memset(waiting, 0, sizeof(waiting));
}

/* from now on every request waits for the sample of its arrival from the testbench */
void sync_slew_arrival(uint64_t index) {
  arrival_given = 1;
  if (request.valid && request.arrival == NO_SAMPLE) request.arrival = index;
}

/*
 * The request is examined sample by sample. A void request is dropped in any
 * sample, a free one is sent in a sample without a firmware command, and a
 * request whose channel has a firmware SLEW that has not applied waits for it.
 * Firmware writes reach the model after their response, so a sample is
 * examined EXAMINE_LAG samples late, or at once when a later command arrives.
 */
static int examine(uint64_t c) {
  int channel = request.channel;
  int firmware_pending;
  code_phase_t none;
  if (engine_run_issued(channel) != request.run) {
    request.valid = 0;
    return 1;
  }
  firmware_pending = (engine_slew_pending(channel) && !sync_slew_in_engine[channel]) ||
                     (firmware_slew_sample[channel] != NO_SAMPLE && firmware_slew_sample[channel] + 1 == c);
  if (firmware_pending || command_sample == c) return 0;
  memset(&none, 0, sizeof(none));
  engine_command(OP_SLEW, channel, c, 0, none, 0, 0, 0, 0, (int64_t)request.chips * ((int64_t)1 << 32), NULL);
  sync_slew_in_engine[channel] = 1;
  state[channel].slew_sent = 1;
  slews_sent++;
  request.valid = 0;
  return 1;
}

/*
 * The model feeds a dump when it ends, but dm_trk feeds dumps that end close
 * together one full loop run apart, and a run takes hundreds of cycles. A
 * request taken in the first sample in which it is examined, or before the
 * arrival of a waiting one, has therefore left by the waiting channel's
 * beat, so that channel loads its own there. Otherwise the beats are not
 * timed here, and the waiting channels retry at their next full dump.
 */
static void load_waiting(uint64_t c, int at_once) {
  int channel;
  for (channel = 0; channel < MODEL_CHANNELS; channel++) {
    slew_request_t *next = &waiting[channel];
    if (!next->valid) continue;
    next->valid = 0;
    if (!at_once && c >= next->arrival) continue;
    request = *next;
    request.valid = 1;
    if (request.arrival <= c) request.arrival = c + 1;
    return;
  }
}

static void examine_until(uint64_t last) {
  uint64_t c;
  if (!request.valid || request.arrival == NO_SAMPLE) return;
  for (c = request.next > request.arrival ? request.next : request.arrival; c <= last; c++) {
    if (examine(c)) {
      load_waiting(c, c == request.arrival);
      return;
    }
    request.next = c + 1;
  }
}

/* a CH_CMD write that sends a command, before the engine takes it */
void sync_firmware_command(int channel, int op, uint64_t index) {
  if (index > 0) examine_until(index - 1);
  command_sample = index;
  if (channel < 0 || channel >= MODEL_CHANNELS) return;
  if (op == OP_SLEW) firmware_slew_sample[channel] = index;
  if (op == OP_SLEW || op == OP_START || op == OP_STOP) sync_slew_in_engine[channel] = 0;
}

void sync_slew_sample(uint64_t index) {
  if (index >= EXAMINE_LAG) examine_until(index - EXAMINE_LAG);
}

/*
 * The record queue empties onto dm_rec_mux, whose output dm_dma always takes.
 * A beat queues at most three records and beats are at least 16 cycles
 * apart, behind a loop run of the previous dump, so at the top level the
 * queue is empty by the next beat. A harness that stalls the port drains it
 * at its own pace instead.
 */
void sync_queue_drain(void) { queued = 0; }

int sync_slews_sent(void) { return slews_sent; }

/* the channel of a loaded request whose arrival the testbench has not reported yet, or -1 */
int sync_request_unseen(void) { return request.valid && request.arrival == NO_SAMPLE ? request.channel : -1; }

uint32_t sync_status(int channel) {
  const sync_channel_t *ch = &state[channel];
  return (uint32_t)(ch->state & 7) | (uint32_t)ch->done << 3 | (uint32_t)(ch->done && ch->polarity) << 4 |
         (uint32_t)(ch->done && ch->data_polarity) << 5 | (uint32_t)ch->gps << 6 | (uint32_t)ch->lost << 7 |
         (uint32_t)(ch->fill & 0x1f) << 8 | (uint32_t)(ch->steps & 7) << 13;
}

static int popcount25(uint32_t value) { return __builtin_popcount(value & 0x1ffffff); }

static uint32_t rotation(uint32_t code, int r) {
  uint32_t word = 0;
  int j;
  for (j = 0; j < SECONDARY_CHIPS; j++) word |= ((code >> ((r + j) % SECONDARY_CHIPS)) & 1u) << j;
  return word;
}

static uint32_t alternating(void) {
  uint32_t word = 0;
  int j;
  for (j = 1; j < SECONDARY_CHIPS; j += 2) word |= 1u << j;
  return word;
}

/* exactly one of the 100 hypothesis and polarity pairs must match */
static match_t evaluate(uint32_t history, uint32_t code, int max_errors, int step_off) {
  match_t match;
  int matches = 0;
  int r;
  int half;
  memset(&match, 0, sizeof(match));
  for (half = 0; half < 2; half++) {
    if (half && step_off) continue;
    for (r = 0; r < SECONDARY_CHIPS; r++) {
      uint32_t replica = rotation(code, r) ^ (half ? alternating() : 0);
      int errors = popcount25(history ^ replica);
      int polarity;
      for (polarity = 0; polarity < 2; polarity++) {
        int hit = polarity ? errors >= SECONDARY_CHIPS - max_errors : errors <= max_errors;
        if (!hit) continue;
        matches++;
        match.rotation = r;
        match.half = half;
        match.polarity = polarity;
      }
    }
  }
  match.found = matches == 1;
  return match;
}

static int mod25(int value) { return ((value % SECONDARY_CHIPS) + SECONDARY_CHIPS) % SECONDARY_CHIPS; }

/* a record that finds the queue full is lost and flags the channel's next symbol record */
static void queue(const record_t *record) {
  int channel = (int)((record->word[0] >> 24) & 0xff);
  sync_channel_t *ch = &state[channel];
  record_t copy = *record;
  if (queued == QUEUE_RECORDS) {
    ch->lost = 1;
    ch->loss_pending = 1;
    return;
  }
  if ((copy.word[0] & 0xf) == REC_SYMBOL) {
    if (ch->loss_pending) copy.word[0] |= SYMBOL_LOSS;
    ch->loss_pending = 0;
  }
  queued++;
  model_emit_chan_record(&copy);
}

static void event(int channel, int code, uint64_t index, uint64_t word2, uint64_t word3) {
  record_t record;
  memset(&record, 0, sizeof(record));
  record.ring = RING_EVENT;
  record.words = 8;
  record.word[0] = REC_EVENT | (uint64_t)code << 16 | (uint64_t)(channel & 0xff) << 24;
  record.word[1] = index;
  record.word[2] = word2;
  record.word[3] = word3;
  queue(&record);
}

static void close_symbols(int channel) {
  sync_channel_t *ch = &state[channel];
  record_t record;
  int k;
  if (ch->open.count == 0) return;
  memset(&record, 0, sizeof(record));
  record.ring = RING_EVENT;
  record.words = 8;
  record.word[0] = REC_SYMBOL | (uint64_t)(ch->open.polarity & 1) << 9 | (uint64_t)(ch->open.count & 0x1f) << 16 |
                   (uint64_t)(channel & 0xff) << 24;
  record.word[1] = ch->open.first_index;
  record.word[2] = (uint64_t)ch->open.first_number | (uint64_t)(ch->open.first_epoch & 0x1f) << 32;
  for (k = 0; k < ch->open.count; k++) record.word[3 + k / 8] |= (uint64_t)(uint8_t)ch->open.symbols[k] << (8 * (k % 8));
  queue(&record);
  memset(&ch->open, 0, sizeof(ch->open));
}

/*
 * The run pulse of an accepted START or STOP closes the open record. Every
 * dump that the loop processor took before the pulse has been fed by then,
 * and every later dump of the old run is stale, so no symbol follows. STATE,
 * the history and the loop processor's sync inputs stay as they are.
 */
void sync_run(int channel) { close_symbols(channel); }

int sync_open_symbols(int channel) { return state[channel].open.count; }

uint32_t sync_next_number(int channel) { return state[channel].number; }

static void add_symbol(int channel, const dump_t *dump, int cont, int shift) {
  sync_channel_t *ch = &state[channel];
  int64_t value = ch->data_polarity ? -(int64_t)dump->sums[10] : (int64_t)dump->sums[10];
  value >>= shift;
  if (value > 127) value = 127;
  if (value < -127) value = -127;

  if (ch->open.count != 0 && !cont) close_symbols(channel);
  if (ch->open.count == 0) {
    ch->open.first_index = dump->first_index;
    ch->open.first_number = ch->number;
    ch->open.first_epoch = dump->phase.code_count;
    ch->open.polarity = ch->data_polarity;
  }
  ch->open.symbols[ch->open.count++] = (int8_t)value;
  ch->number++;
}

static uint32_t magnitude(int32_t value) { return value < 0 ? 0u - (uint32_t)value : (uint32_t)value; }

static uint32_t prompt_power(const dump_t *dump) {
  return (magnitude(dump->sums[4]) >> 4) + (magnitude(dump->sums[5]) >> 4);
}

static void push_history(sync_channel_t *ch, int sign, int cont, int phase_lock) {
  if (!phase_lock) {
    ch->fill = 0;
    return;
  }
  ch->history = (ch->history >> 1) | (uint32_t)sign << 24;
  ch->fill = cont ? (ch->fill + 1 > SECONDARY_CHIPS ? SECONDARY_CHIPS : ch->fill + 1) : 1;
}

static void request_step(int channel, int dir, int back, uint64_t index) {
  sync_channel_t *ch = &state[channel];
  chan_set_step(channel, dir);
  event(channel, EVT_CARRIER_STEP, index, (uint64_t)dir | (uint64_t)back << 1,
        (uint64_t)ch->before | (back ? (uint64_t)ch->acc << 32 : 0));
  ch->steps = (ch->steps + 1) & 7;
}

/* the request is loaded only into a free register; one of this channel that is still held counts as loaded */
static void send_slew(int channel, const dump_t *dump) {
  sync_channel_t *ch = &state[channel];
  int periods = ch->offset <= 12 ? ch->offset : ch->offset - SECONDARY_CHIPS;
  slew_request_t *load = &request;
  ch->slew_chips = periods * E1_CHIPS;
  if (request.valid) {
    /* a moved load could miss the arrival that the testbench gives, so in that mode it retries */
    if (request.channel == channel || arrival_given) return;
    load = &waiting[channel];
  }
  load->valid = 1;
  load->channel = channel;
  load->chips = ch->slew_chips;
  load->run = engine_run_issued(channel);
  load->arrival = arrival_given ? NO_SAMPLE : dump->first_index + dump->length + SLEW_DELAY;
  load->next = 0;
}

void sync_feed(const dump_t *dump, uint32_t trk_word) {
  int channel = dump->channel;
  sync_channel_t *ch;
  uint32_t config = regs_value(0x10034);
  int step_off = (int)(config & 1);
  int max_errors = (int)((config >> 1) & 7);
  int loss = ((config >> 4) & 0xf) ? (int)((config >> 4) & 0xf) : LOSS_DEFAULT;
  int data_invert = (int)((config >> 8) & 1);
  int shift = (int)((config >> 16) & 0x1f);
  uint32_t code;
  uint32_t epoch = dump->phase.code_count;
  int phase_lock = (int)((trk_word >> 11) & 1);
  int sign;
  int cont;
  int slewed;
  int partial;
  int lost_reason = 0;
  int lost_errors = 0;
  int gained = 0;
  int steps_before;
  match_t match;

  if (channel < 0 || channel >= MODEL_CHANNELS) return;
  ch = &state[channel];
  code = regs_value(0x10020 + 4 * (uint32_t)chan_secondary_select(channel)) & 0x1ffffff;

  /* start or GPS */
  if (dump->flags & (DUMP_START | DUMP_GPS)) {
    uint32_t number = ch->number;
    int lost;
    int loss_pending;
    ch->lost = 0;
    close_symbols(channel);
    lost = ch->lost;
    loss_pending = ch->loss_pending;
    memset(ch, 0, sizeof(*ch));
    ch->number = number;
    ch->lost = lost;
    ch->loss_pending = loss_pending;
    ch->gps = (dump->flags & DUMP_GPS) != 0;
    trk_set_sync(channel, 0, 0);
    return;
  }
  ch->gps = 0;
  sign = dump->sums[4] < 0;
  cont = ch->last_valid && epoch == (ch->last_epoch + 1) % SECONDARY_CHIPS;
  slewed = ch->last_valid && (dump->slews & 0xff) != ch->last_slews;
  partial = (dump->flags & DUMP_PARTIAL) != 0;

  /* a partial dump counts only as the check dump of a slew */
  if (partial && !(ch->state == SYNC_SLEW && ch->slew_sent && slewed)) return;

  steps_before = ch->steps;
  switch (ch->state) {
    case SYNC_SEARCH:
    case SYNC_CONFIRM: {
      int restarted = !phase_lock || !cont;
      push_history(ch, sign, cont, phase_lock);
      if (restarted) ch->state = SYNC_SEARCH;
      if (ch->state == SYNC_CONFIRM) ch->count++;
      if (ch->fill < SECONDARY_CHIPS) break;
      match = evaluate(ch->history, code, max_errors, step_off);
      if (ch->state == SYNC_SEARCH) {
        if (match.found) {
          ch->offset = mod25(match.rotation - (int)epoch - 1);
          ch->half = match.half;
          ch->polarity = match.polarity;
          ch->count = 0;
          ch->state = SYNC_CONFIRM;
        }
      } else if (ch->count >= SECONDARY_CHIPS) {
        int offset = mod25(match.rotation - (int)epoch - 1);
        if (match.found && offset == ch->offset && match.half == ch->half &&
            (ch->half || match.polarity == ch->polarity)) {
          ch->count = 0;
          ch->acc = 0;
          if (ch->half) {
            ch->state = SYNC_STEP_MEASURE;
          } else {
            ch->state = SYNC_SLEW;
            ch->slew_sent = 0;
            send_slew(channel, dump);
          }
        } else if (match.found) {
          ch->offset = offset;
          ch->half = match.half;
          ch->polarity = match.polarity;
          ch->count = 0;
        } else {
          ch->state = SYNC_SEARCH;
        }
      }
      break;
    }

    case SYNC_SLEW:
      if (!ch->slew_sent) {
        send_slew(channel, dump);
      } else if (slewed) {
        /* a -0.5 chip jump in the check dump takes its phase back into the previous code period */
        uint32_t back = (dump->flags & DUMP_JUMPED) && dump->length < CHECK_SHORT ? SECONDARY_CHIPS - 1 : 0;
        if (epoch == (ch->last_epoch + 1 + (uint32_t)ch->offset + back) % SECONDARY_CHIPS) {
          if (!partial) {
            ch->history = (ch->history >> 1) | (uint32_t)sign << 24;
            ch->fill = 1;
          } else {
            ch->fill = 0;
          }
          ch->data_polarity = ch->polarity ^ data_invert;
          ch->state = SYNC_SYNCED;
          gained = 1;
        } else {
          ch->state = SYNC_SEARCH;
          ch->fill = 0;
        }
      } else if (++ch->count >= SLEW_WAIT) {
        ch->state = SYNC_SEARCH;
        ch->fill = 0;
      }
      break;

    case SYNC_SYNCED: {
      int errors;
      add_symbol(channel, dump, cont, shift);
      push_history(ch, sign, cont, phase_lock);
      errors = popcount25(ch->history ^ rotation(code, (int)((epoch + 1) % SECONDARY_CHIPS)));
      if (ch->polarity) errors = SECONDARY_CHIPS - errors;
      if (!phase_lock) {
        lost_reason = 2;
      } else if (slewed && !cont) {
        lost_reason = 3;
      } else if (ch->fill == SECONDARY_CHIPS && errors >= loss) {
        lost_reason = 1;
        lost_errors = errors;
      }
      if (ch->open.count == SYMBOLS_PER_RECORD || lost_reason) close_symbols(channel);
      if (lost_reason) ch->state = SYNC_SEARCH;
      break;
    }

    case SYNC_STEP_MEASURE:
      ch->acc += prompt_power(dump);
      if (++ch->count >= STEP_DWELL) {
        ch->before = ch->acc;
        ch->count = 0;
        ch->state = SYNC_STEP_SETTLE;
        request_step(channel, 0, 0, dump->first_index);
      }
      break;

    case SYNC_STEP_SETTLE:
      if (++ch->count >= STEP_SETTLE_DUMPS) {
        ch->count = 0;
        ch->acc = 0;
        ch->state = SYNC_STEP_AFTER;
      }
      break;

    case SYNC_STEP_AFTER:
      ch->acc += prompt_power(dump);
      if (++ch->count >= STEP_DWELL) {
        if ((uint64_t)ch->acc + (ch->acc >> 1) < ch->before) {
          ch->state = SYNC_STEP_BACK;
          request_step(channel, 1, 1, dump->first_index);
        } else {
          ch->state = SYNC_SEARCH;
          ch->fill = 0;
        }
      }
      break;

    default:
      request_step(channel, 1, 1, dump->first_index);
      ch->state = SYNC_SEARCH;
      ch->fill = 0;
      break;
  }

  ch->last_valid = 1;
  ch->last_epoch = epoch;
  ch->last_slews = dump->slews & 0xff;

  if (lost_reason) {
    ch->done = 0;
    event(channel, EVT_SYNC_LOST, dump->first_index, (uint64_t)lost_reason | (uint64_t)(lost_errors & 0x1f) << 8, 0);
  }
  if (gained) {
    ch->done = 1;
    event(channel, EVT_SYNC_GAINED, dump->first_index,
          (uint64_t)ch->offset | (uint64_t)ch->polarity << 8 | (uint64_t)ch->data_polarity << 9 |
              (uint64_t)(uint32_t)ch->slew_chips << 32,
          0);
    event(channel, EVT_POLARITY, dump->first_index, (uint64_t)ch->data_polarity | (uint64_t)ch->polarity << 1, 0);
  }
  if (lost_reason || gained || ch->steps != steps_before) regs_irq_event(20, dump->first_index + dump->length);
  trk_set_sync(channel, ch->done, ch->done ? ch->polarity : 0);
}
