// ============================================================================
// cm_model_msr.c : multiplicity analyzer reference model
// ============================================================================

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cm_model_msr.h"

// ============================================================================
// Sizes and constants
// ============================================================================
#define MSR_BINS         64
#define MSR_BIN_LAST     63
#define MSR_RESULT_RA    0
#define MSR_RESULT_A     64
#define MSR_TRIGGERS     128
#define MSR_RA_SUM       129
#define MSR_A_SUM        130
#define MSR_EDGES        131
#define MSR_START_TS     132
#define MSR_RESULTS      133

#define MSR_DRAIN        48
#define MSR_SWEEP        80
#define MSR_VALUE_MAX    ((((uint64_t)1) << 48) - 1)
#define MSR_NEVER        INT64_MAX

// The block may set SATURATED as late as this after the counted edge of the
// update that saturated
#define MSR_SATURATED_LAG 32

// The ring holds more edges than the deepest gate reaches (D + G - 1 = 12,285)
#define HISTORY_EDGES    16384
#define HISTORY_MASK     (HISTORY_EDGES - 1)

// Undo entries are kept for twice the reach of cm_msr_result_at
#define UNDO_EDGES       2048
#define EPOCHS           512

enum {
  REG_CTRL     = 0x200,
  REG_STATUS   = 0x204,
  REG_SELECT   = 0x208,
  REG_GATE     = 0x20C,
  REG_DELAY    = 0x210,
  REG_COUNT_LO = 0x214,
  REG_COUNT_HI = 0x218
};

#define CTRL_START        0x1u
#define CTRL_STOP         0x2u
#define CTRL_CLEAR        0x4u

#define STATUS_BUSY       0x001u
#define STATUS_CLEARING   0x002u
#define STATUS_FILLING    0x004u
#define STATUS_COUNTING   0x008u
#define STATUS_DRAINING   0x010u
#define STATUS_DONE       0x100u
#define STATUS_SATURATED  0x200u

#define SELECT_MASK       0x000FFFFFu
#define GATE_MASK         0x0FFF03FFu
#define DELAY_MASK        0x00001FFFu
#define COUNT_HI_MASK     0x0000FFFFu

enum { ACCEPT, REFUSE, REFUSE_CONFIG };

#define SELECT_RESET      0x0002FFFFu
#define GATE_RESET        0x00400008u
#define DELAY_RESET       0x00000800u

// ============================================================================
// State
// ============================================================================
// A clear or a run, from its command at edge `command` until the next one.
// A run's end edge u stays MSR_NEVER until a stop or its count time fixes it.
// `saturated` is the first edge at which SATURATED reads 1 in this epoch.
typedef struct {
  int      run;
  int64_t  command;
  int64_t  n0;
  int64_t  c0;
  int64_t  end;
  int64_t  saturated;
  uint32_t channels;
  uint32_t classes;
  int      predelay;
  int      gate;
  int      delay;
} epoch_t;

typedef struct {
  int64_t  edge;
  int      result;
  uint64_t value;
} undo_t;

typedef struct {
  // Registers
  uint32_t select;
  uint32_t gate;
  uint32_t delay;
  uint32_t count_lo;
  uint32_t count_hi;
  int      cfg_error;

  // Clears and runs, oldest first
  epoch_t  epochs[EPOCHS];
  int      epoch_count;
  int      runs;
  int      done;

  // Event history of the runs
  int64_t  last_edge;
  int      gap_warned;
  uint8_t  events[HISTORY_EDGES];
  uint32_t cumulative[HISTORY_EDGES];
  uint32_t running;

  // Results, and the old value of each change for cm_msr_result_at
  uint64_t result[MSR_RESULTS];
  undo_t  *undo;
  size_t   undo_head;
  size_t   undo_count;
  size_t   undo_capacity;
  int64_t  undo_floor;
} msr_t;

static msr_t msr;

// ============================================================================
// Helpers
// ============================================================================
static uint32_t merge(uint32_t old, uint32_t data, int strb) {
  uint32_t mask = 0;
  int      byte;

  for (byte = 0; byte < 4; byte++) {
    if (strb & (1 << byte)) {
      mask |= 0xFFu << (8 * byte);
    }
  }
  return (old & ~mask) | (data & mask);
}

static int popcount16(uint32_t value) {
  int count = 0;
  int bit;

  for (bit = 0; bit < 16; bit++) {
    count += (int)((value >> bit) & 1u);
  }
  return count;
}

static int reg_predelay(uint32_t gate) {
  return (int)(gate & 0x3FFu);
}

static int reg_gate(uint32_t gate) {
  return (int)((gate >> 16) & 0xFFFu);
}

static uint64_t count_time(void) {
  return (((uint64_t)msr.count_hi << 32) | msr.count_lo) & MSR_VALUE_MAX;
}

// ============================================================================
// Undo log
// ============================================================================
static void undo_push(int64_t edge, int result, uint64_t value) {
  undo_t *entry;

  if (msr.undo_count == msr.undo_capacity) {
    size_t  capacity = msr.undo_capacity ? 2 * msr.undo_capacity : 16384;
    undo_t *items    = (undo_t *)malloc(capacity * sizeof(undo_t));
    size_t  index;
    for (index = 0; index < msr.undo_count; index++) {
      items[index] = msr.undo[(msr.undo_head + index) % msr.undo_capacity];
    }
    free(msr.undo);
    msr.undo          = items;
    msr.undo_capacity = capacity;
    msr.undo_head     = 0;
  }
  entry         = &msr.undo[(msr.undo_head + msr.undo_count) % msr.undo_capacity];
  entry->edge   = edge;
  entry->result = result;
  entry->value  = value;
  msr.undo_count++;
}

static void undo_trim(void) {
  while (msr.undo_count) {
    const undo_t *oldest = &msr.undo[msr.undo_head];
    if (oldest->edge >= msr.last_edge - UNDO_EDGES) {
      break;
    }
    if (oldest->edge > msr.undo_floor) {
      msr.undo_floor = oldest->edge;
    }
    msr.undo_head = (msr.undo_head + 1) % msr.undo_capacity;
    msr.undo_count--;
  }
}

// Every change of a result goes through here, effective from `edge`
static void result_set(int64_t edge, int result, uint64_t value) {
  undo_push(edge, result, msr.result[result]);
  msr.result[result] = value;
}

// ============================================================================
// Clears and runs
// ============================================================================
static epoch_t *epoch_new(void) {
  if (msr.epoch_count == EPOCHS) {
    memmove(&msr.epochs[0], &msr.epochs[EPOCHS / 2], sizeof(epoch_t) * (EPOCHS / 2));
    msr.epoch_count = EPOCHS / 2;
  }
  memset(&msr.epochs[msr.epoch_count], 0, sizeof(epoch_t));
  return &msr.epochs[msr.epoch_count++];
}

static epoch_t *epoch_last(void) {
  return &msr.epochs[msr.epoch_count - 1];
}

// Latest clear or run acting at `edge`, each from the edge after its write
static const epoch_t *epoch_at(int64_t edge) {
  int index;

  for (index = msr.epoch_count - 1; index > 0; index--) {
    if (msr.epochs[index].command < edge) {
      break;
    }
  }
  return &msr.epochs[index];
}

static uint32_t epoch_status(const epoch_t *epoch, int64_t edge) {
  uint32_t status = 0;

  // Edges before the first kept command are taken as the reset sweep
  if (edge <= epoch->command) {
    return STATUS_BUSY | STATUS_CLEARING;
  }
  if (!epoch->run) {
    if (edge <= epoch->command + MSR_SWEEP) {
      status = STATUS_BUSY | STATUS_CLEARING;
    }
  } else if (edge < epoch->c0 && edge < epoch->end) {
    status = STATUS_BUSY | STATUS_FILLING;
  } else if (edge < epoch->end) {
    status = STATUS_BUSY | STATUS_COUNTING;
  } else if (edge < epoch->end + MSR_DRAIN) {
    status = STATUS_BUSY | STATUS_DRAINING;
  } else {
    status = STATUS_DONE;
  }
  if (epoch->saturated <= edge) {
    status |= STATUS_SATURATED;
  }
  return status;
}

// Last edge at which an epoch is busy
static int64_t epoch_busy_last(const epoch_t *epoch) {
  if (!epoch->run) {
    return epoch->command + MSR_SWEEP;
  }
  return epoch->end == MSR_NEVER ? MSR_NEVER : epoch->end + MSR_DRAIN - 1;
}

static void clear_results(int64_t command) {
  epoch_t *epoch;
  int      result;

  // START_TS belongs to the last run that counted an edge, so a clear
  // leaves it
  for (result = 0; result < MSR_START_TS; result++) {
    if (msr.result[result]) {
      result_set(command + 1, result, 0);
    }
  }
  epoch            = epoch_new();
  epoch->command   = command;
  epoch->saturated = MSR_NEVER;
}

static void start_run(int64_t command) {
  int64_t  saturated = epoch_last()->saturated;
  uint64_t count     = count_time();
  epoch_t *epoch     = epoch_new();

  epoch->run       = 1;
  epoch->command   = command;
  epoch->channels  = msr.select & 0xFFFFu;
  epoch->classes   = (msr.select >> 16) & 0xFu;
  epoch->predelay  = reg_predelay(msr.gate);
  epoch->gate      = reg_gate(msr.gate);
  epoch->delay     = (int)msr.delay;
  epoch->n0        = command + 1;
  epoch->c0        = epoch->n0 + epoch->delay + epoch->gate;
  epoch->end       = count ? epoch->c0 + (int64_t)count : MSR_NEVER;
  epoch->saturated = saturated;
  msr.runs++;
}

static void stop_run(int64_t command) {
  epoch_t *epoch  = epoch_last();
  uint32_t status = epoch_status(epoch, command);

  if (epoch->command < command && (status & (STATUS_FILLING | STATUS_COUNTING)) &&
      command + 1 < epoch->end) {
    epoch->end = command + 1;
  }
}

// ============================================================================
// Counting
// ============================================================================
// Events of the run at edges n' with lag <= n - n' < lag + length, taken as
// the difference of the run's cumulative event count at n - lag and at
// n - lag - length
static int gate_sum(int64_t edge, int lag, int length) {
  uint32_t newest = msr.cumulative[(edge - lag) & HISTORY_MASK];
  uint32_t before = msr.cumulative[(edge - lag - length) & HISTORY_MASK];

  return (int)(newest - before);
}

static void saturate(int64_t edge) {
  epoch_t *epoch = epoch_last();

  if (epoch->saturated > edge) {
    epoch->saturated = edge;
  }
}

static void result_add(int64_t edge, int result, uint64_t amount) {
  uint64_t value = msr.result[result];

  if (amount > MSR_VALUE_MAX - value) {
    saturate(edge);
    value = MSR_VALUE_MAX;
  } else {
    value += amount;
  }
  result_set(edge, result, value);
}

static void count_edge(const epoch_t *epoch, int64_t edge, int events, uint64_t ts) {
  int ra;
  int a;

  result_add(edge, MSR_EDGES, 1);
  if (edge == epoch->c0) {
    result_set(edge, MSR_START_TS, ts & MSR_VALUE_MAX);
  }
  if (!events) {
    return;
  }

  // Both multiplicities of the edge's triggers
  ra = gate_sum(edge, epoch->predelay, epoch->gate);
  if (epoch->predelay == 0) {
    ra -= 1;
  }
  a = gate_sum(edge, epoch->delay, epoch->gate);

  result_add(edge, MSR_RESULT_RA + (ra < MSR_BIN_LAST ? ra : MSR_BIN_LAST), (uint64_t)events);
  result_add(edge, MSR_RESULT_A + (a < MSR_BIN_LAST ? a : MSR_BIN_LAST), (uint64_t)events);
  result_add(edge, MSR_TRIGGERS, (uint64_t)events);
  result_add(edge, MSR_RA_SUM, (uint64_t)events * (uint64_t)ra);
  result_add(edge, MSR_A_SUM, (uint64_t)events * (uint64_t)a);
}

static void edge_step(int64_t edge, uint32_t neutron, uint32_t gamma, uint32_t pileup,
                      uint32_t saturated, uint64_t ts) {
  const epoch_t *epoch  = epoch_at(edge);
  uint32_t       status = epoch_status(epoch, edge);
  uint32_t       strobes = 0;
  int            events  = 0;

  // Events of the run: selected classes on enabled channels
  if (status & (STATUS_FILLING | STATUS_COUNTING)) {
    if (epoch->classes & 0x1u) {
      strobes |= gamma;
    }
    if (epoch->classes & 0x2u) {
      strobes |= neutron;
    }
    if (epoch->classes & 0x4u) {
      strobes |= pileup;
    }
    if (epoch->classes & 0x8u) {
      strobes |= saturated;
    }
    events = popcount16(strobes & epoch->channels);
  }
  msr.running += (uint32_t)events;
  msr.events[edge & HISTORY_MASK]     = (uint8_t)events;
  msr.cumulative[edge & HISTORY_MASK] = msr.running;

  if (status & STATUS_COUNTING) {
    count_edge(epoch, edge, events, ts);
  }
  if (epoch->run && epoch->end != MSR_NEVER && edge == epoch->end + MSR_DRAIN) {
    msr.done++;
  }
  msr.last_edge = edge;
  undo_trim();
}

// ============================================================================
// Life cycle and stimulus
// ============================================================================
void cm_msr_reset(void) {
  epoch_t *epoch;

  free(msr.undo);
  memset(&msr, 0, sizeof(msr));
  msr.select     = SELECT_RESET;
  msr.gate       = GATE_RESET;
  msr.delay      = DELAY_RESET;
  msr.last_edge  = -1;
  msr.undo_floor = -1;

  // The reset sweep runs from edge 0 to edge 79, as a clear written at edge -1
  epoch            = epoch_new();
  epoch->command   = -1;
  epoch->saturated = MSR_NEVER;
}

void cm_msr_edge(int64_t edge, uint32_t neutron, uint32_t gamma, uint32_t pileup,
                 uint32_t saturated, uint64_t ts) {
  if (edge <= msr.last_edge) {
    fprintf(stderr, "cm_msr_edge: edge %lld given again after %lld, ignored\n", (long long)edge,
            (long long)msr.last_edge);
    return;
  }

  // Missing edges are taken as edges without a strobe, with TS counting up
  if (edge > msr.last_edge + 1 && !msr.gap_warned) {
    fprintf(stderr, "cm_msr_edge: edges %lld to %lld not given, taken as empty\n",
            (long long)(msr.last_edge + 1), (long long)(edge - 1));
    msr.gap_warned = 1;
  }
  while (msr.last_edge + 1 < edge) {
    int64_t missing = msr.last_edge + 1;
    edge_step(missing, 0, 0, 0, 0, ts - (uint64_t)(edge - missing));
  }
  edge_step(edge, neutron & 0xFFFFu, gamma & 0xFFFFu, pileup & 0xFFFFu, saturated & 0xFFFFu, ts);
}

// ============================================================================
// Host side
// ============================================================================
// Outcome of a write checked against BUSY at `check`, with the value after
// the strobed bytes are merged in *value. Nothing changes.
static int judge(int addr, uint32_t data, int strb, int64_t check, uint32_t *value) {
  int busy = (cm_msr_status(check) & STATUS_BUSY) != 0;

  if (addr & 3) {
    return REFUSE;
  }
  switch (addr) {
    case REG_CTRL:
      *value = merge(0, data, strb) & (CTRL_START | CTRL_STOP | CTRL_CLEAR);
      if (popcount16(*value) > 1 || ((*value & (CTRL_START | CTRL_CLEAR)) && busy)) {
        return REFUSE_CONFIG;
      }
      return ACCEPT;

    case REG_SELECT:
      *value = merge(msr.select, data, strb) & SELECT_MASK;
      return busy ? REFUSE_CONFIG : ACCEPT;

    case REG_GATE:
      *value = merge(msr.gate, data, strb) & GATE_MASK;
      if (busy || reg_gate(*value) == 0 ||
          reg_predelay(*value) + reg_gate(*value) > (int)msr.delay) {
        return REFUSE_CONFIG;
      }
      return ACCEPT;

    case REG_DELAY:
      *value = merge(msr.delay, data, strb) & DELAY_MASK;
      if (busy || (int)*value < reg_predelay(msr.gate) + reg_gate(msr.gate)) {
        return REFUSE_CONFIG;
      }
      return ACCEPT;

    case REG_COUNT_LO:
      *value = merge(msr.count_lo, data, strb);
      return busy ? REFUSE_CONFIG : ACCEPT;

    case REG_COUNT_HI:
      *value = merge(msr.count_hi, data, strb) & COUNT_HI_MASK;
      return busy ? REFUSE_CONFIG : ACCEPT;

    default:
      // MSR_STATUS is read-only, and the rest of the range is unmapped
      return REFUSE;
  }
}

static void write_ctrl(uint32_t value, int64_t edge, int64_t check) {
  // A command accepted against an earlier edge can still meet a run or clear
  // that began after that edge. The analyzer ignores a start or clear given
  // while busy, so the model does too.
  if ((value & (CTRL_START | CTRL_CLEAR)) && (cm_msr_status(edge) & STATUS_BUSY)) {
    fprintf(stderr, "cm_msr_write: %s at edge %lld accepted against edge %lld but meets BUSY, "
            "ignored\n", value & CTRL_START ? "START" : "CLEAR", (long long)edge, (long long)check);
    return;
  }
  if (value & CTRL_START) {
    start_run(edge);
  } else if (value & CTRL_CLEAR) {
    clear_results(edge);
  } else if (value & CTRL_STOP) {
    stop_run(edge);
  }
}

int cm_msr_write(int addr, uint32_t data, int strb, int64_t edge, int64_t check) {
  uint32_t value = 0;
  int      verdict;

  msr.cfg_error = 0;
  addr &= 0xFFFF;
  if (edge < msr.last_edge) {
    fprintf(stderr, "cm_msr_write: write at edge %lld given after edge %lld\n", (long long)edge,
            (long long)msr.last_edge);
  }
  verdict = judge(addr, data, strb, check, &value);
  if (verdict != ACCEPT) {
    msr.cfg_error = verdict == REFUSE_CONFIG;
    return 1;
  }

  switch (addr) {
    case REG_CTRL:     write_ctrl(value, edge, check); break;
    case REG_SELECT:   msr.select = value; break;
    case REG_GATE:     msr.gate = value; break;
    case REG_DELAY:    msr.delay = value; break;
    case REG_COUNT_LO: msr.count_lo = value; break;
    default:           msr.count_hi = value; break;
  }
  return 0;
}

int cm_msr_cfg_error(void) {
  return msr.cfg_error;
}

int cm_msr_refuse_window(int addr, uint32_t data, int strb, int64_t first, int64_t last) {
  int64_t  refused = 0;
  int64_t  edge;
  uint32_t value;

  if (last < first) {
    return 0;
  }
  for (edge = first; edge <= last; edge++) {
    refused += judge(addr & 0xFFFF, data, strb, edge, &value) != ACCEPT;
  }
  if (refused == last - first + 1) {
    return 1;
  }
  return refused ? -1 : 0;
}

int cm_msr_busy_window(int64_t first, int64_t last) {
  int64_t busy = 0;
  int64_t total;
  int     index;

  if (last < first) {
    return 0;
  }
  total = last - first + 1;

  // Edges before reset ends count as busy
  if (first < 0) {
    busy += (last < -1 ? last : -1) - first + 1;
  }
  for (index = 0; index < msr.epoch_count; index++) {
    const epoch_t *epoch = &msr.epochs[index];
    int64_t        from  = epoch->command + 1;
    int64_t        to    = index + 1 < msr.epoch_count ? msr.epochs[index + 1].command : MSR_NEVER;
    int64_t        until = epoch_busy_last(epoch);
    if (until < to) {
      to = until;
    }
    if (from < first) {
      from = first;
    }
    if (to > last) {
      to = last;
    }
    if (from <= to) {
      busy += to - from + 1;
    }
  }
  if (busy == total) {
    return 1;
  }
  return busy ? -1 : 0;
}

uint32_t cm_msr_status(int64_t edge) {
  return epoch_status(epoch_at(edge), edge);
}

// SATURATED is open in the edges after a saturating update until the block
// must show it
static int saturated_open(const epoch_t *epoch, int64_t edge) {
  return epoch->saturated != MSR_NEVER && edge >= epoch->saturated &&
         edge < epoch->saturated + MSR_SATURATED_LAG;
}

int cm_msr_status_window(int64_t first, int64_t last, uint32_t *status) {
  int64_t edge;

  *status = cm_msr_status(last);
  for (edge = first; edge <= last; edge++) {
    if (cm_msr_status(edge) != *status || saturated_open(epoch_at(edge), edge)) {
      return 0;
    }
  }
  return 1;
}

int cm_msr_status_allowed(int64_t first, int64_t last, uint32_t value) {
  int64_t edge;

  for (edge = first; edge <= last; edge++) {
    const epoch_t *epoch = epoch_at(edge);
    uint32_t       mask  = saturated_open(epoch, edge) ? ~STATUS_SATURATED : ~0u;
    if (((epoch_status(epoch, edge) ^ value) & mask) == 0) {
      return 1;
    }
  }
  return 0;
}

uint32_t cm_msr_register(int addr) {
  switch (addr & 0xFFFF) {
    case REG_STATUS:   return cm_msr_status(msr.last_edge);
    case REG_SELECT:   return msr.select;
    case REG_GATE:     return msr.gate;
    case REG_DELAY:    return msr.delay;
    case REG_COUNT_LO: return msr.count_lo;
    case REG_COUNT_HI: return msr.count_hi;
    default:           return 0;
  }
}

int64_t cm_msr_last_edge(void) {
  return msr.last_edge;
}

// ============================================================================
// Results
// ============================================================================
uint64_t cm_msr_result(int r) {
  return r >= 0 && r < MSR_RESULTS ? msr.result[r] : 0;
}

uint64_t cm_msr_result_at(int r, int64_t edge) {
  uint64_t value;
  size_t   index;

  if (r < 0 || r >= MSR_RESULTS) {
    return 0;
  }
  if (edge < msr.undo_floor) {
    fprintf(stderr, "cm_msr_result_at: edge %lld is older than the history kept\n",
            (long long)edge);
    return UINT64_MAX;
  }

  // Undo every change made after `edge`, newest first
  value = msr.result[r];
  for (index = msr.undo_count; index > 0; index--) {
    const undo_t *entry = &msr.undo[(msr.undo_head + index - 1) % msr.undo_capacity];
    if (entry->edge > edge && entry->result == r) {
      value = entry->value;
    }
  }
  return value;
}

void cm_msr_preset(int r, uint64_t value) {
  if (r < 0 || r >= MSR_START_TS) {
    return;
  }
  result_set(msr.last_edge + 1, r, value & MSR_VALUE_MAX);
}

void cm_msr_run(int64_t *n0, int64_t *c0, int64_t *u, int *runs) {
  int index;

  *n0   = -1;
  *c0   = -1;
  *u    = -1;
  *runs = msr.runs;
  for (index = msr.epoch_count - 1; index >= 0; index--) {
    const epoch_t *epoch = &msr.epochs[index];
    if (epoch->run) {
      *n0 = epoch->n0;
      *c0 = epoch->c0;
      *u  = epoch->end == MSR_NEVER ? -1 : epoch->end;
      return;
    }
  }
}

int cm_msr_done_count(void) {
  return msr.done;
}
