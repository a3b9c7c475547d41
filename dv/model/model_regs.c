#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "dm_dpi.h"
#include "dm_model.h"
#include "model_ifm.h"


extern void sync_firmware_command(int channel, int op, uint64_t index) __attribute__((weak));

#define RESP_OKAY 0
#define RESP_SLVERR 2

#define CODE_WORDS 13824
#define CHANNELS 32

/* access flags of a register */
#define REG_RO 0x01
#define REG_WO 0x02
#define REG_COMMAND 0x04
#define REG_VOLATILE 0x08
#define REG_SIDE_EFFECT 0x10
#define REG_UNDEFINED 0x20

#define IRQ_BITS_MASK 0x7fffffu
#define IRQ_IFM 21

typedef struct {
  uint32_t address;
  uint32_t reset;
  uint32_t rw_mask;
  uint32_t w1c_mask;
  int flags;
  uint32_t value;
} reg_t;

/*
 * dm_bj and dm_sync update their status words and pulse IRQ_STATUS bits 18 to
 * 20 at the feed beat of a dump, which comes after the dump's end by the loop
 * processor's queueing, at most UPDATE_LEAD samples. The model takes each
 * beat at the dump's end, so a read within that lead may see either side.
 */
#define UPDATE_LEAD 16384
#define STATUS_HISTORY 16
#define STATUS_UNITS 2
#define IRQ_BJ_JUMP 18
#define IRQ_SYNC_CHANGE 20
#define IRQ_UNIT_BITS 3

typedef struct {
  uint64_t index;
  uint32_t value;
} status_change_t;

static status_change_t status_history[STATUS_UNITS][CHANNELS][STATUS_HISTORY];
static int status_changes[STATUS_UNITS][CHANNELS];
static uint64_t irq_settled[IRQ_UNIT_BITS];
static int irq_unknown[IRQ_UNIT_BITS];
static long long access_index = -1;

static reg_t *regs;
static int reg_count;
static int reg_capacity;
static int pending_valid[CHANNELS];
static uint32_t applies[CHANNELS];
static uint32_t discarded[CHANNELS];
static int start_refused[CHANNELS];
static int engines = 4;
static uint32_t code_window[CODE_WORDS];

static void add(uint32_t address, uint32_t reset, uint32_t rw_mask, uint32_t w1c_mask, int flags) {
  reg_t *r;
  if (reg_count == reg_capacity) {
    reg_capacity = reg_capacity ? 2 * reg_capacity : 512;
    regs = (reg_t *)realloc(regs, (size_t)reg_capacity * sizeof(reg_t));
  }
  r = &regs[reg_count++];
  r->address = address;
  r->reset = reset;
  r->rw_mask = rw_mask;
  r->w1c_mask = w1c_mask;
  r->flags = flags;
  r->value = reset;
}

static void build(void) {
  int ring;
  int channel;
  uint32_t caps = engines == 4 ? 0x00040E04u : 0x00010C01u;

  reg_count = 0;

  /* global */
  add(0x10000, 0x444D4731u, 0, 0, REG_RO);
  add(0x10004, 0x00010000u, 0, 0, REG_RO);
  add(0x10008, caps, 0, 0, REG_RO);
  add(0x1000C, 0, 0, 0, REG_UNDEFINED);
  add(0x10010, 0, 0, IRQ_BITS_MASK, 0);
  add(0x10014, 0, IRQ_BITS_MASK, 0, 0);
  add(0x10018, 0, 0, 0, REG_RO | REG_VOLATILE);
  add(0x1001C, 0, 0, 0, REG_RO);
  add(0x10020, 0, 0x1ffffff, 0, 0);
  add(0x10024, 0, 0x1ffffff, 0, 0);
  add(0x10028, 0, 0x1ffffff, 0, 0);
  add(0x1002C, 0, 0x1ffffff, 0, 0);
  add(0x10030, 0, 0, 0, REG_RO | REG_VOLATILE);
  add(0x10034, 0, 0xffffffffu, 0, 0);

  /* front end; the status, estimate, count and gain follow the signal */
  add(0x10040, 0x4, 0x7, 0, REG_SIDE_EFFECT);
  add(0x10044, 0, 0, 0x300, REG_VOLATILE);
  add(0x10048, 0x1001, 0x1f03, 0, 0);
  add(0x1004C, 0, 0, 0, REG_RO | REG_VOLATILE);
  add(0x10050, 0x2000060Cu, 0x3f030f1fu, 0, 0);
  add(0x10054, 0x100, 0x3fffff, 0, 0);
  add(0x10058, 0x20, 0x3fffff, 0, 0);
  add(0x1005C, 0x3F00, 0x3f3f, 0, 0);
  add(0x10060, 0, 0, 0, REG_RO | REG_VOLATILE);
  add(0x10064, 32, 0, 0, REG_RO | REG_VOLATILE);

  /* measurement, PPS and time mark */
  add(0x10200, 0, 0, 0, REG_WO | REG_COMMAND);
  add(0x10204, 0, 0xffffffffu, 0, 0);
  add(0x10208, 0, 0xffffffffu, 0, 0);
  add(0x1020C, 0x035A4E90u, 0xffffffffu, 0, 0);
  add(0x10210, 0, 0, 0x700, 0);
  add(0x10214, 0, 0, 0, REG_RO);
  add(0x10218, 0, 0, 0, REG_RO);
  add(0x10220, 0, 0x3, 0, 0);
  add(0x10224, 0, 0xffffffffu, 0, 0);
  add(0x10228, 0, 0xffffffffu, 0, 0);
  add(0x1022C, 0, 0xffffffffu, 0, REG_SIDE_EFFECT);
  add(0x10230, 0, 0xffffffffu, 0, 0);
  add(0x10234, 0, 0xffffffffu, 0, 0);
  add(0x10238, 0, 0, 0x300, 0);
  add(0x1023C, 0, 0, 0, REG_RO);
  add(0x10240, 0, 0, 0x300, 0);
  add(0x10244, 0, 0, 0, REG_RO);
  add(0x10248, 0, 0, 0, REG_RO);
  add(0x1024C, 0, 0, 0, REG_RO);
  add(0x10250, 0, 0xffffffffu, 0, 0);

  /* acquisition; TWIDDLE_READY rises once the tables are filled after reset */
  add(0x10400, 0, 0, 0, REG_WO | REG_COMMAND);
  add(0x10404, 0, 0, 0xf00, REG_VOLATILE);
  add(0x10408, 0, 0xffffffffu, 0, 0);
  add(0x1040C, 0, 0xffffffffu, 0, 0);
  add(0x10410, 1, 0x7, 0, 0);
  add(0x10414, 0, 0x7ffff, 0, 0);
  add(0x10418, 0, 0xffffffffu, 0, 0);
  add(0x1041C, 0, 0x3f, 0, 0);
  add(0x10420, 1, 0x7, 0, 0);

  for (ring = 0; ring < 4; ring++) {
    uint32_t base = 0x10600 + 0x40 * (uint32_t)ring;
    add(base + 0x00, 0, 0xfffff000u, 0, 0);
    add(base + 0x04, 0, 0xff, 0, 0);
    add(base + 0x08, 0, 0x1f, 0, 0);
    add(base + 0x0C, 0, 0x1, 0, REG_SIDE_EFFECT);
    add(base + 0x10, 0, 0xffffffffu, 0, 0);
    add(base + 0x14, 0, 0, 0, REG_RO);
    add(base + 0x18, 0, 0, 0, REG_RO);
    add(base + 0x1C, 0, 0, 0, REG_RO);
    add(base + 0x20, 0x2, 0, 0, REG_RO);
    add(base + 0x24, 0, 0, 0, REG_RO);
    add(base + 0x28, 0, 0xffff, 0, 0);
    add(base + 0x2C, 0, 0xffffffffu, 0, 0);
  }

  for (channel = 0; channel < CHANNELS; channel++) {
    uint32_t base = 0x11000 + 0x80 * (uint32_t)channel;
    int absent = channel >= 8 * engines;
    uint32_t keep = absent ? 0 : 0xffffffffu;
    int flags = absent ? REG_RO : 0;
    add(base + 0x00, 0, 0, 0, REG_WO | REG_COMMAND);
    add(base + 0x04, 0, 0, absent ? 0 : 0x700, 0);
    add(base + 0x08, 0, keep & 0x13fffff, 0, flags);
    add(base + 0x0C, 0, keep, 0, flags);
    add(base + 0x10, 0, keep & 0xffff, 0, flags);
    add(base + 0x14, 0, keep & 0x0fff077f, 0, flags);
    add(base + 0x18, 0, keep & 0x1fffff, 0, flags);
    add(base + 0x1C, 0, keep & 0x1fffff, 0, flags);
    add(base + 0x20, 0, keep & 0x1fffff, 0, flags);
    add(base + 0x24, 0, keep & 0x1fffff, 0, flags);
    add(base + 0x28, 0, keep & 0x1fffff, 0, flags);
    add(base + 0x2C, 0, keep & 0x1fffff, 0, flags);
    add(base + 0x30, 0, keep, 0, flags);
    add(base + 0x34, 0, keep, 0, flags);
    add(base + 0x38, 0, keep, 0, flags);
    add(base + 0x3C, 0, keep, 0, flags);
    add(base + 0x40, 0, keep, 0, flags);
    add(base + 0x44, 0, keep, 0, flags);
    add(base + 0x48, 0, keep & 0x1ffff, 0, flags);
    add(base + 0x4C, 0, keep & 0xffff, 0, flags);
    add(base + 0x50, 0, keep, 0, flags);
    add(base + 0x54, 0, keep, 0, flags);
    add(base + 0x58, 0, keep, 0, flags);
    add(base + 0x5C, 0, keep, 0, flags);
    add(base + 0x60, 0, keep, 0, flags);
    add(base + 0x64, 0, 0, 0, REG_RO);
    add(base + 0x68, 0, 0, 0, REG_RO);
    add(base + 0x6C, 0, 0, 0, REG_RO);
    add(base + 0x70, 0, 0, 0, REG_RO);
    add(base + 0x74, 0, 0, 0, REG_RO);
  }
}

static reg_t *find(uint32_t address) {
  int k;
  address &= ~3u;
  for (k = 0; k < reg_count; k++) {
    if (regs[k].address == address) return &regs[k];
  }
  return NULL;
}

static int in_code_window(uint32_t address) { return address < 0x10000; }

/* the mitigation block keeps its registers in the unit's model */
static int in_ifm_block(uint32_t address) { return address >= IFMM_REG_BASE && address <= IFMM_REG_LAST; }

static uint32_t value_at(uint32_t address);

/* the front end reads its configuration from the registers in every sample */
static void fe_refresh(void) {
  uint32_t dc = value_at(0x10048);
  uint32_t agc = value_at(0x10050);
  uint32_t limits = value_at(0x1005C);
  model_fe_config((int)(dc & 1), (int)((dc >> 1) & 1), (int)((dc >> 8) & 0x1f), (int)(agc & 0x1f),
                  (int)((agc >> 8) & 0xf), (int)value_at(0x10054), (int)value_at(0x10058), (int)(limits & 0x3f),
                  (int)((limits >> 8) & 0x3f));
}

static uint32_t command_bits(uint32_t address) {
  if (address == 0x10200) return 0x7;
  if (address == 0x10400) return 0x3;
  return 0xf;
}

void model_regs_reset(int build_engines) {
  engines = build_engines;
  memset(pending_valid, 0, sizeof(pending_valid));
  memset(applies, 0, sizeof(applies));
  memset(discarded, 0, sizeof(discarded));
  memset(start_refused, 0, sizeof(start_refused));
  memset(status_history, 0, sizeof(status_history));
  memset(status_changes, 0, sizeof(status_changes));
  memset(irq_settled, 0, sizeof(irq_settled));
  memset(irq_unknown, 0, sizeof(irq_unknown));
  build();
}

static uint32_t status_now(int unit, int channel) {
  int count = status_changes[unit][channel];
  if (count == 0) return 0;
  return status_history[unit][channel][(count - 1) % STATUS_HISTORY].value;
}

/* a status word of dm_bj (unit 0) or dm_sync (unit 1) after the beat of a dump ending at index */
void regs_chan_status(int unit, int channel, uint64_t index, uint32_t value) {
  int count;
  if (unit < 0 || unit >= STATUS_UNITS || channel < 0 || channel >= CHANNELS) return;
  value &= 0xffff;
  if (channel >= 8 * engines || value == status_now(unit, channel)) return;
  count = status_changes[unit][channel]++;
  status_history[unit][channel][count % STATUS_HISTORY].index = index;
  status_history[unit][channel][count % STATUS_HISTORY].value = value;
}

/* a status word read at sample index may hold any value in force within UPDATE_LEAD before it */
static int status_read_ok(int unit, int channel, uint64_t index, uint32_t seen) {
  int count = status_changes[unit][channel];
  int oldest = count > STATUS_HISTORY ? count - STATUS_HISTORY : 0;
  uint64_t from = index > UPDATE_LEAD ? index - UPDATE_LEAD : 0;
  int k;
  if (channel >= 8 * engines) return seen == 0;
  if (count == 0) return seen == 0;
  for (k = count - 1; k >= oldest; k--) {
    const status_change_t *change = &status_history[unit][channel][k % STATUS_HISTORY];
    if (change->index > index) continue;
    if (change->value == (seen & 0xffff)) return 1;
    if (change->index <= from) return 0;
  }
  /* the value before the oldest change kept, 0 after reset or unknown once the history wrapped */
  return oldest == 0 ? (seen & 0xffff) == 0 : 1;
}

/* IRQ_STATUS bit 18, 19 or 20 set by a unit at the beat of a dump ending at index */
void regs_irq_event(int bit, uint64_t index) {
  reg_t *r;
  if (bit < IRQ_BJ_JUMP || bit > IRQ_SYNC_CHANGE) return;
  r = find(0x10010);
  if (r) r->value |= 1u << bit;
  if (index + UPDATE_LEAD > irq_settled[bit - IRQ_BJ_JUMP]) irq_settled[bit - IRQ_BJ_JUMP] = index + UPDATE_LEAD;
  irq_unknown[bit - IRQ_BJ_JUMP] = 0;
}

/* a clear while the hardware set may still be on its way leaves the bit unknown until a later clear */
static void irq_unit_clear(uint32_t data) {
  int k;
  for (k = 0; k < IRQ_UNIT_BITS; k++) {
    if (!(data & (1u << (IRQ_BJ_JUMP + k)))) continue;
    if (access_index < 0) {
      irq_unknown[k] = irq_settled[k] != 0;
    } else {
      irq_unknown[k] = (uint64_t)access_index < irq_settled[k];
    }
  }
}

/*
 * A read of CH_BJ_STATUS, CH_SYNC_STATUS or IRQ_STATUS sampled at a sample
 * index: 1 when the value agrees with the model, 0 when not, -1 for any other
 * address. IRQ_STATUS is judged on bits 18 to 20 only, each compared once no
 * set of it can still be on its way.
 */
int model_status_read_ok(int address, int data, long long index) {
  uint32_t a = (uint32_t)address & 0x1fffc;
  uint64_t at = index > 0 ? (uint64_t)index : 0;
  if (a >= 0x11000 && a < 0x12000 && ((a & 0x7f) == 0x70 || (a & 0x7f) == 0x74)) {
    int channel = (int)((a - 0x11000) >> 7);
    return status_read_ok((a & 0x7f) == 0x70 ? 0 : 1, channel, at, (uint32_t)data);
  }
  if (a == 0x10010) {
    uint32_t value = find(0x10010)->value;
    int k;
    for (k = 0; k < IRQ_UNIT_BITS; k++) {
      int bit = IRQ_BJ_JUMP + k;
      if (irq_unknown[k] || at < irq_settled[k]) continue;
      if ((((uint32_t)data >> bit) & 1u) != ((value >> bit) & 1u)) return 0;
    }
    return 1;
  }
  return -1;
}

int model_reg_count(void) { return reg_count; }

int model_reg_info(int index, int *address, int *reset, int *rw_mask, int *w1c_mask) {
  if (index < 0 || index >= reg_count) return -1;
  *address = (int)regs[index].address;
  *reset = (int)regs[index].reset;
  *rw_mask = (int)regs[index].rw_mask;
  *w1c_mask = (int)regs[index].w1c_mask;
  return regs[index].flags;
}

int model_reg_write(int address, int data, int strb) {
  uint32_t a = (uint32_t)address & 0x1ffff;
  reg_t *r;
  if (in_code_window(a)) {
    if ((a >> 2) >= CODE_WORDS || strb != 0xf) return RESP_SLVERR;
    code_window[a >> 2] = (uint32_t)data;
    model_code_write((int)(a >> 2), data);
    return RESP_OKAY;
  }
  if (in_ifm_block(a)) {
    if (strb != 0xf) return RESP_SLVERR;
    return ifmm_reg_write((int)a, data, strb, access_index) ? RESP_SLVERR : RESP_OKAY;
  }
  r = find(a);
  if (!r || strb != 0xf) return RESP_SLVERR;
  if ((r->flags & REG_COMMAND) && __builtin_popcount((unsigned)data & command_bits(a)) > 1) return RESP_SLVERR;
  r->value = (r->value & ~r->rw_mask) | ((uint32_t)data & r->rw_mask);
  r->value &= ~((uint32_t)data & r->w1c_mask);
  if (a == 0x10010) irq_unit_clear((uint32_t)data);
  if (a >= 0x10048 && a <= 0x1005C) fe_refresh();
  return RESP_OKAY;
}

int model_reg_read(int address, int *data) {
  uint32_t a = (uint32_t)address & 0x1ffff;
  reg_t *r;
  *data = 0;
  if (in_code_window(a)) {
    if ((a >> 2) >= CODE_WORDS) return RESP_SLVERR;
    *data = (int)code_window[a >> 2];
    return RESP_OKAY;
  }
  if (in_ifm_block(a)) return ifmm_reg_read((int)a, data) ? RESP_SLVERR : RESP_OKAY;
  r = find(a);
  if (!r) return RESP_SLVERR;
  *data = (r->flags & REG_WO) ? 0 : (int)r->value;
  if (a >= 0x11000 && a < 0x12000 && ((a & 0x7f) == 0x70 || (a & 0x7f) == 0x74)) {
    *data = (int)status_now((a & 0x7f) == 0x70 ? 0 : 1, (int)((a - 0x11000) >> 7));
  }

  /* a ring with nothing in flight reports STOPPED exactly while it is disabled */
  if (a >= 0x10600 && a < 0x10700 && (a & 0x3f) == 0x20) {
    uint32_t enable = find((a & ~0x3fu) + 0x0C)->value & 1;
    *data = (int)(((uint32_t)*data & ~2u) | (enable ? 0 : 2u));
  }
  return RESP_OKAY;
}

static uint32_t value_at(uint32_t address) {
  reg_t *r = find(address);
  return r ? r->value : 0;
}

static void set_bits(uint32_t address, uint32_t bits) {
  reg_t *r = find(address);
  if (r) r->value |= bits;
}

void regs_meas_event(int late, int epoch, int dropped) {
  if (late) {
    set_bits(0x10210, 1u << 8);
    set_bits(0x10010, 1u << 11);
  }
  if (epoch) set_bits(0x10210, 1u << 10);
  if (dropped) {
    set_bits(0x10210, 1u << 9);
    set_bits(0x10010, 1u << 16);
  }
}

void regs_ifm_irq(void) { set_bits(0x10010, 1u << IRQ_IFM); }

void regs_start_late(int channel) {
  set_bits(0x11004 + 0x80 * (uint32_t)channel, 1u << 8);
  set_bits(0x10010, 1u << 12);
}

/* CH_STATUS.RUN_REFUSED and IRQ_STATUS.RUN_REFUSED from the engine's event 0x16 */
void regs_run_refused(int channel) {
  set_bits(0x11004 + 0x80 * (uint32_t)channel, 1u << 10);
  set_bits(0x10010, 1u << 22);
}

uint32_t regs_value(uint32_t address) { return value_at(address); }

static void set_value(uint32_t address, uint32_t value) {
  reg_t *r = find(address);
  if (r) r->value = value;
}

void regs_pps_fired(uint32_t qerr) {
  set_bits(0x10238, 1u << 8);
  set_bits(0x10010, 1u << 13);
  set_value(0x1023C, qerr);
}

void regs_pps_skipped(void) {
  set_bits(0x10238, 1u << 9);
  set_bits(0x10010, 1u << 14);
}

void regs_pps_armed(int armed) {
  reg_t *r = find(0x10238);
  if (r) r->value = (r->value & ~1u) | (armed ? 1u : 0u);
}

/* TM_TIME keeps the first mark until firmware clears CAPTURED */
void regs_tm_mark(uint64_t index, uint32_t fraction) {
  reg_t *status = find(0x10240);
  set_bits(0x10010, 1u << 15);
  if (!status) return;
  if (status->value & (1u << 8)) {
    status->value |= 1u << 9;
    return;
  }
  status->value |= 1u << 8;
  set_value(0x10244, (uint32_t)index);
  set_value(0x10248, (uint32_t)(index >> 32));
  set_value(0x1024C, fraction);
}

void regs_tm_missed(uint32_t missed) {
  reg_t *status = find(0x10240);
  if (status) status->value = (status->value & ~0xff0000u) | ((missed & 0xff) << 16);
}

static void load_loop_words(int channel, uint32_t base) {
  int word;
  for (word = 0; word < 10; word++) trk_config(channel, word, value_at(base + 0x14 + 4 * (uint32_t)word));
  trk_set_secondary_select(channel, (int)((value_at(base + 0x08) >> 20) & 3));
}

/*
 * The engine applied a MODE, and the set that came with it becomes active;
 * returns 1 when it did. A later APPLY written in the boundary's own sample
 * stays pending, and a set that an accepted START discarded changes nothing.
 */
int regs_mode_applied(int channel, const loop_set_t *set) {
  int word;
  if (channel < 0 || channel >= CHANNELS || set->number == 0 || set->number <= discarded[channel]) return 0;
  for (word = 0; word < 10; word++) trk_config(channel, word, set->words[word]);
  trk_set_secondary_select(channel, (int)((set->ch_mode >> 20) & 3));
  if (set->number == applies[channel]) pending_valid[channel] = 0;
  return 1;
}

/* the last START of a channel was refused, as late or for its run tag */
int regs_start_refused(int channel) { return channel >= 0 && channel < CHANNELS && start_refused[channel]; }

/* CH_STATUS.APPLY_PENDING */
int model_apply_pending(int channel) {
  if (channel < 0 || channel >= CHANNELS) return 0;
  return pending_valid[channel];
}

static void channel_command(int channel, uint32_t command, uint64_t index) {
  uint32_t base = 0x11000 + 0x80 * (uint32_t)channel;
  code_phase_t phase;
  loop_set_t set;
  uint64_t start_index = ((uint64_t)value_at(base + 0x40) << 32) | value_at(base + 0x3C);
  uint64_t mode = (uint64_t)(value_at(base + 0x08) & 0xfffff) | ((uint64_t)value_at(base + 0x0C) << 20);
  int64_t slew = (int64_t)(((uint64_t)value_at(base + 0x60) << 32) | value_at(base + 0x5C));
  int op = 0;
  int word;
  int accepted;

  if (channel >= 8 * engines) return;
  memset(&set, 0, sizeof(set));
  phase.fraction = value_at(base + 0x44);
  phase.chip = value_at(base + 0x48) & 0xfff;
  phase.code_count = (value_at(base + 0x48) >> 12) & 0x1f;
  phase.second = value_at(base + 0x4C) & 0xffff;

  switch (command) {
    case 1:
      op = OP_START;
      break;
    case 2:
      op = OP_STOP;
      break;
    case 4:
      op = OP_SLEW;
      break;
    case 8:
      op = OP_MODE;
      for (word = 0; word < 10; word++) set.words[word] = value_at(base + 0x14 + 4 * (uint32_t)word);
      set.ch_mode = value_at(base + 0x08);
      set.ch_bj = value_at(base + 0x10);
      set.number = ++applies[channel];
      pending_valid[channel] = 1;
      break;
    default:
      return;
  }
  if (sync_firmware_command) sync_firmware_command(channel, op, index);
  accepted = engine_command(op, channel, index, start_index, phase, value_at(base + 0x50), value_at(base + 0x54),
                            (int32_t)value_at(base + 0x58), mode, slew, op == OP_MODE ? &set : NULL);

  /* only a START that the engine accepts makes the shadow loop fields active */
  if (op == OP_START) start_refused[channel] = !accepted;
  if (op == OP_START && accepted) {
    load_loop_words(channel, base);
    pending_valid[channel] = 0;
    discarded[channel] = applies[channel];
  }
}

static long long write_cycle = -1;

/* a write with the sample index of its handshake; commands act on the page as it was */
int model_reg_write_at(int address, int data, int strb, long long index) {
  uint32_t a = (uint32_t)address & 0x1fffc;
  int resp;
  if (a >= 0x11000 && a < 0x12000 && (a & 0x7f) == 0 && strb == 0xf &&
      __builtin_popcount((unsigned)data & 0xf) == 1) {
    channel_command((int)((a - 0x11000) >> 7), (uint32_t)data & 0xf, (uint64_t)index);
  }
  if (a == 0x10200 && strb == 0xf && __builtin_popcount((unsigned)data & 0x7) == 1) {
    uint64_t origin = ((uint64_t)value_at(0x10208) << 32) | value_at(0x10204);
    if (data & 1) {
      long long handshake = write_cycle >= 0 ? write_cycle : model_fe_bus_input_cycle(index) + 1;
      time_start(origin, (uint64_t)index, handshake + 2);
    }
    if (data & 2) time_stop((uint64_t)index);
    if (data & 4) {
      pps_global_apply((int)(value_at(0x10220) & 3), write_cycle);
      time_apply(value_at(0x1020C), (uint64_t)index);
    }
  }
  access_index = index;
  resp = model_reg_write(address, data, strb);
  access_index = -1;
  if (resp == RESP_OKAY && a == 0x1022C) {
    pps_arm((uint64_t)(uint32_t)data, value_at(0x10228), value_at(0x10224),
            write_cycle >= 0 ? write_cycle : model_fe_bus_input_cycle(index) + 1);
  }
  if (resp == RESP_OKAY && a >= 0x10020 && a <= 0x1002C) trk_set_secondary_code((int)((a - 0x10020) >> 2), (uint32_t)data);
  return resp;
}

/* as model_reg_write_at, with the handshake cycle for the units that count cycles */
int model_reg_write_cycle(int address, int data, int strb, long long index, long long handshake) {
  int resp;
  write_cycle = handshake;
  resp = model_reg_write_at(address, data, strb, index);
  write_cycle = -1;
  return resp;
}

/* code memory words that the testbench loaded behind the model's back */
void model_code_window_preset(int word, int value) {
  if (word >= 0 && word < CODE_WORDS) code_window[word] = (uint32_t)value;
  model_code_write(word, value);
}
