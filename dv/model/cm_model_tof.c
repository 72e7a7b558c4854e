// ============================================================================
// cm_model_tof.c : time-of-flight reference model
// ============================================================================

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cm_model_tof.h"

// ============================================================================
// Sizes and constants
// ============================================================================
#define TOF_SLOTS        8
#define TOF_BINS         128
#define TOF_CHANNELS     16
#define TOF_CLASSES      4

#define TOF_DRAIN        16
#define TOF_SWEEP        136
#define TOF_REACH        16384
#define TOF_FINE_MIN     (-256)
#define TOF_FINE_MAX     239
#define TOF_VALUE_MAX    0xFFFFFFFFu
#define TOF_NEVER        INT64_MAX

// The block may set SATURATED as late as this after the pair's later edge
#define TOF_SATURATED_LAG 8

// Undo entries are kept for twice the reach of cm_tof_bin_at
#define UNDO_EDGES       2048
#define EPOCHS           512
#define BARRIERS         64

enum {
  REG_CTRL       = 0x300,
  REG_STATUS     = 0x304,
  REG_SLOT_FIRST = 0x320,
  REG_SLOT_END   = 0x360
};

#define CTRL_ENABLE       0x1u
#define CTRL_CLEAR        0x2u

#define STATUS_BUSY       0x001u
#define STATUS_CLEARING   0x002u
#define STATUS_PAIRING    0x004u
#define STATUS_DRAINING   0x008u
#define STATUS_SATURATED  0x100u
#define STATUS_STATE      0x00Fu

#define SLOT_MASK         0x0001FFFFu
#define WINDOW_MASK       0x0007FFFFu
#define SLOT_RESET        0x00002110u
#define SLOT_STEP         0x00000022u

enum { COMMAND_CLEAR, COMMAND_ON, COMMAND_OFF };

enum { ACCEPT, REFUSE, REFUSE_CONFIG };

// ============================================================================
// State
// ============================================================================
// A clear, a pairing start or a pairing stop, acting from the edge after its
// write until the next one. `saturated` is the first edge at which a pair
// of this clear's results passed 2^32 - 1.
typedef struct {
  int     kind;
  int64_t command;
  int64_t saturated;
} epoch_t;

typedef struct {
  int64_t  edge;
  int      index;
  uint32_t value;
} undo_t;

typedef struct {
  int64_t edge;
  int     channel;
  int     class_id;
  int     fine;
} strobe_t;

// Latest event of each role, as its time c
typedef struct {
  int     have_start;
  int64_t start_time;
  int     have_stop;
  int64_t stop_time;
} stored_t;

typedef struct {
  // Registers
  uint32_t enable;
  uint32_t slot[TOF_SLOTS];
  uint32_t window[TOF_SLOTS];
  int      cfg_error;

  // Clears and pairing periods, oldest first
  epoch_t  epochs[EPOCHS];
  int      epoch_count;

  // Edges after which the stored events are emptied
  int64_t  barriers[BARRIERS];
  int      barrier_count;

  // Strobes given for edges not yet ended
  strobe_t *strobes;
  size_t    strobe_count;
  size_t    strobe_capacity;

  // Pairing
  int64_t  last_edge;
  int      gap_warned;
  stored_t stored[TOF_SLOTS];
  int64_t  pairs[TOF_SLOTS];
  int64_t  counted[TOF_SLOTS];

  // Bins, and the old value of each change for cm_tof_bin_at
  uint32_t bin[TOF_SLOTS * TOF_BINS];
  undo_t  *undo;
  size_t   undo_head;
  size_t   undo_count;
  size_t   undo_capacity;
  int64_t  undo_floor;
} tof_t;

static tof_t tof;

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

static int slot_start(uint32_t slot) {
  return (int)(slot & 0xFu);
}

static int slot_stop(uint32_t slot) {
  return (int)((slot >> 4) & 0xFu);
}

static int window_start(uint32_t window) {
  return (int16_t)(window & 0xFFFFu);
}

static int window_shift(uint32_t window) {
  return (int)((window >> 16) & 0x7u);
}

static int window_legal(uint32_t window) {
  int64_t start = window_start(window);
  return start >= -TOF_REACH && start + ((int64_t)TOF_BINS << window_shift(window)) <= TOF_REACH;
}

// ============================================================================
// Undo log
// ============================================================================
static void undo_push(int64_t edge, int index, uint32_t value) {
  undo_t *entry;

  if (tof.undo_count == tof.undo_capacity) {
    size_t  capacity = tof.undo_capacity ? 2 * tof.undo_capacity : 16384;
    undo_t *items    = (undo_t *)malloc(capacity * sizeof(undo_t));
    size_t  at;
    for (at = 0; at < tof.undo_count; at++) {
      items[at] = tof.undo[(tof.undo_head + at) % tof.undo_capacity];
    }
    free(tof.undo);
    tof.undo          = items;
    tof.undo_capacity = capacity;
    tof.undo_head     = 0;
  }
  entry        = &tof.undo[(tof.undo_head + tof.undo_count) % tof.undo_capacity];
  entry->edge  = edge;
  entry->index = index;
  entry->value = value;
  tof.undo_count++;
}

static void undo_trim(void) {
  while (tof.undo_count) {
    const undo_t *oldest = &tof.undo[tof.undo_head];
    if (oldest->edge >= tof.last_edge - UNDO_EDGES) {
      break;
    }
    if (oldest->edge > tof.undo_floor) {
      tof.undo_floor = oldest->edge;
    }
    tof.undo_head = (tof.undo_head + 1) % tof.undo_capacity;
    tof.undo_count--;
  }
}

// Every change of a bin goes through here, effective from `edge`
static void bin_set(int64_t edge, int index, uint32_t value) {
  undo_push(edge, index, tof.bin[index]);
  tof.bin[index] = value;
}

// ============================================================================
// States
// ============================================================================
static epoch_t *epoch_new(int kind, int64_t command, int64_t saturated) {
  epoch_t *epoch;

  if (tof.epoch_count == EPOCHS) {
    memmove(&tof.epochs[0], &tof.epochs[EPOCHS / 2], sizeof(epoch_t) * (EPOCHS / 2));
    tof.epoch_count = EPOCHS / 2;
  }
  epoch            = &tof.epochs[tof.epoch_count++];
  epoch->kind      = kind;
  epoch->command   = command;
  epoch->saturated = saturated;
  return epoch;
}

static int epoch_index_at(int64_t edge) {
  int index;

  for (index = tof.epoch_count - 1; index > 0; index--) {
    if (tof.epochs[index].command < edge) {
      break;
    }
  }
  return index;
}

static uint32_t epoch_state(const epoch_t *epoch, int64_t edge) {
  // Edges before the first kept command are taken as the reset sweep
  if (edge <= epoch->command) {
    return STATUS_BUSY | STATUS_CLEARING;
  }
  switch (epoch->kind) {
    case COMMAND_CLEAR:
      return edge <= epoch->command + TOF_SWEEP ? STATUS_BUSY | STATUS_CLEARING : 0;
    case COMMAND_ON:
      return STATUS_BUSY | STATUS_PAIRING;
    default:
      return edge <= epoch->command + TOF_DRAIN ? STATUS_BUSY | STATUS_DRAINING : 0;
  }
}

static uint32_t state_at(int64_t edge) {
  return epoch_state(&tof.epochs[epoch_index_at(edge)], edge);
}

// A saturating pair counts for its own epoch and every later one up to the
// next clear, which may already be given ahead of the pair's edge
static void saturate(int64_t edge) {
  int first = epoch_index_at(edge);
  int index;

  for (index = first; index < tof.epoch_count; index++) {
    epoch_t *epoch = &tof.epochs[index];
    if (index > first && epoch->kind == COMMAND_CLEAR) {
      break;
    }
    if (epoch->saturated > edge) {
      epoch->saturated = edge;
    }
  }
}

static void command(int kind, int64_t edge) {
  const epoch_t *last = &tof.epochs[tof.epoch_count - 1];

  if (edge < last->command) {
    fprintf(stderr, "cm_tof: command at edge %lld given after one at edge %lld\n",
            (long long)edge, (long long)last->command);
  }
  epoch_new(kind, edge, kind == COMMAND_CLEAR ? TOF_NEVER : last->saturated);
}

// ============================================================================
// Stored events
// ============================================================================
static void empty_stored(void) {
  memset(tof.stored, 0, sizeof(tof.stored));
}

// No pair joins an event at or before `edge` with one after it
static void barrier(int64_t edge) {
  if (edge < tof.last_edge) {
    fprintf(stderr, "cm_tof: stored events emptied at edge %lld after edge %lld has ended\n",
            (long long)edge, (long long)tof.last_edge);
  }
  if (edge <= tof.last_edge) {
    empty_stored();
    return;
  }
  if (tof.barrier_count == BARRIERS) {
    fprintf(stderr, "cm_tof: more than %d pending starts, the oldest applied now\n", BARRIERS);
    empty_stored();
    memmove(&tof.barriers[0], &tof.barriers[1], sizeof(int64_t) * (BARRIERS - 1));
    tof.barrier_count--;
  }
  tof.barriers[tof.barrier_count++] = edge;
}

static void barriers_apply(int64_t edge) {
  int index, kept = 0;

  for (index = 0; index < tof.barrier_count; index++) {
    if (tof.barriers[index] <= edge) {
      empty_stored();
    } else {
      tof.barriers[kept++] = tof.barriers[index];
    }
  }
  tof.barrier_count = kept;
}

// ============================================================================
// Pairing
// ============================================================================
static void pair(int slot, int64_t edge, int64_t flight) {
  uint32_t window = tof.window[slot];
  int64_t  offset = flight - window_start(window);
  int      shift  = window_shift(window);
  int      index;

  tof.pairs[slot]++;
  if (offset < 0 || offset >= ((int64_t)TOF_BINS << shift)) {
    return;
  }
  tof.counted[slot]++;
  index = slot * TOF_BINS + (int)(offset >> shift);
  if (tof.bin[index] == TOF_VALUE_MAX) {
    saturate(edge);
  } else {
    bin_set(edge, index, tof.bin[index] + 1);
  }
}

// The block times an event on its 13-bit release counter, c = 8 r + f
// modulo 2^16. Here an event is timed by its strobe edge, which is the
// trigger's port edge n_t plus L exactly, so c = 8 (n_t + L) + f is the
// specification's c plus 8 L. Both events of a pair lie in one run, with one
// L, so their difference is T exactly.
static void slot_edge(int slot, int64_t edge, const int *class_of, const int *fine_of) {
  uint32_t  config = tof.slot[slot];
  stored_t *stored = &tof.stored[slot];
  int       start  = slot_start(config);
  int       stop   = slot_stop(config);
  int       start_classes = (int)((config >> 8) & 0xFu);
  int       stop_classes  = (int)((config >> 12) & 0xFu);
  int       is_start = class_of[start] >= 0 && ((start_classes >> class_of[start]) & 1);
  int       is_stop  = class_of[stop] >= 0 && ((stop_classes >> class_of[stop]) & 1);
  int64_t   start_time = 8 * edge + fine_of[start];
  int64_t   stop_time  = 8 * edge + fine_of[stop];

  if (!((config >> 16) & 1u)) {
    return;
  }

  // One pair at most: the events of this edge with each other, or the lone
  // event of this edge with the latest earlier one of the other role
  if (is_start && is_stop) {
    pair(slot, edge, stop_time - start_time);
  } else if (is_start && stored->have_stop) {
    pair(slot, edge, stored->stop_time - start_time);
  } else if (is_stop && stored->have_start) {
    pair(slot, edge, stop_time - stored->start_time);
  }

  if (is_start) {
    stored->have_start = 1;
    stored->start_time = start_time;
  }
  if (is_stop) {
    stored->have_stop = 1;
    stored->stop_time = stop_time;
  }
}

static void edge_step(int64_t edge) {
  int    class_of[TOF_CHANNELS];
  int    fine_of[TOF_CHANNELS];
  size_t index, kept = 0;
  int    slot;

  // Strobes of this edge
  for (index = 0; index < TOF_CHANNELS; index++) {
    class_of[index] = -1;
    fine_of[index]  = 0;
  }
  for (index = 0; index < tof.strobe_count; index++) {
    const strobe_t *strobe = &tof.strobes[index];
    if (strobe->edge > edge) {
      tof.strobes[kept++] = *strobe;
      continue;
    }
    if (strobe->edge < edge) {
      continue;
    }
    if (class_of[strobe->channel] >= 0) {
      fprintf(stderr, "cm_tof: two strobes of channel %d at edge %lld, the last one kept\n",
              strobe->channel, (long long)edge);
    }
    class_of[strobe->channel] = strobe->class_id;
    fine_of[strobe->channel]  = strobe->fine;
  }
  tof.strobe_count = kept;

  if (state_at(edge) & STATUS_PAIRING) {
    for (slot = 0; slot < TOF_SLOTS; slot++) {
      slot_edge(slot, edge, class_of, fine_of);
    }
  }
  barriers_apply(edge);
  tof.last_edge = edge;
  undo_trim();
}

// ============================================================================
// Life cycle and stimulus
// ============================================================================
void cm_tof_reset(void) {
  int slot;

  free(tof.undo);
  free(tof.strobes);
  memset(&tof, 0, sizeof(tof));
  for (slot = 0; slot < TOF_SLOTS; slot++) {
    tof.slot[slot] = SLOT_RESET + SLOT_STEP * (uint32_t)slot;
  }
  tof.last_edge  = -1;
  tof.undo_floor = -1;

  // The reset sweep runs from edge 0 to edge 135, as a clear written at edge -1
  epoch_new(COMMAND_CLEAR, -1, TOF_NEVER);
}

void cm_tof_strobe(int64_t edge, int channel, int class_id, int fine) {
  strobe_t *strobe;

  if (channel < 0 || channel >= TOF_CHANNELS || class_id < 0 || class_id >= TOF_CLASSES) {
    fprintf(stderr, "cm_tof_strobe: channel %d class %d out of range, ignored\n", channel,
            class_id);
    return;
  }
  if (edge <= tof.last_edge) {
    fprintf(stderr, "cm_tof_strobe: strobe at edge %lld given after edge %lld ended, ignored\n",
            (long long)edge, (long long)tof.last_edge);
    return;
  }
  if (fine < TOF_FINE_MIN || fine > TOF_FINE_MAX) {
    fprintf(stderr, "cm_tof_strobe: fine field %d of channel %d at edge %lld out of range\n", fine,
            channel, (long long)edge);
  }
  if (tof.strobe_count == tof.strobe_capacity) {
    tof.strobe_capacity = tof.strobe_capacity ? 2 * tof.strobe_capacity : 64;
    tof.strobes = (strobe_t *)realloc(tof.strobes, tof.strobe_capacity * sizeof(strobe_t));
  }
  strobe           = &tof.strobes[tof.strobe_count++];
  strobe->edge     = edge;
  strobe->channel  = channel;
  strobe->class_id = class_id;
  strobe->fine     = fine;
}

void cm_tof_edge(int64_t edge) {
  if (edge <= tof.last_edge) {
    fprintf(stderr, "cm_tof_edge: edge %lld given again after %lld, ignored\n", (long long)edge,
            (long long)tof.last_edge);
    return;
  }

  // Missing edges are taken as edges without a strobe
  if (edge > tof.last_edge + 1 && !tof.gap_warned) {
    fprintf(stderr, "cm_tof_edge: edges %lld to %lld not given, taken as empty\n",
            (long long)(tof.last_edge + 1), (long long)(edge - 1));
    tof.gap_warned = 1;
  }
  while (tof.last_edge + 1 < edge) {
    edge_step(tof.last_edge + 1);
  }
  edge_step(edge);
}

void cm_tof_run_start(int64_t edge) {
  barrier(edge);
}

// ============================================================================
// Host side
// ============================================================================
// Outcome of a write checked against the state at `check`, with the value
// after the strobed bytes are merged in *value
static int judge(int addr, uint32_t data, int strb, int64_t check, uint32_t *value) {
  uint32_t state = state_at(check);
  int      busy  = (state & STATUS_BUSY) != 0;
  int      slot;

  if (addr & 3) {
    return REFUSE;
  }
  if (addr == REG_CTRL) {
    *value = merge(tof.enable, data, strb) & (CTRL_ENABLE | CTRL_CLEAR);
    if ((*value & CTRL_CLEAR) && (busy || (*value & CTRL_ENABLE))) {
      return REFUSE_CONFIG;
    }
    if ((*value & CTRL_ENABLE) && (state & (STATUS_DRAINING | STATUS_CLEARING))) {
      return REFUSE_CONFIG;
    }
    return ACCEPT;
  }
  if (addr < REG_SLOT_FIRST || addr >= REG_SLOT_END) {
    // TOF_STATUS is read-only, and the rest of the range is unmapped
    return REFUSE;
  }

  slot = (addr - REG_SLOT_FIRST) >> 3;
  if (addr & 4) {
    *value = merge(tof.window[slot], data, strb) & WINDOW_MASK;
    return busy || !window_legal(*value) ? REFUSE_CONFIG : ACCEPT;
  }
  *value = merge(tof.slot[slot], data, strb) & SLOT_MASK;
  return busy || slot_start(*value) == slot_stop(*value) ? REFUSE_CONFIG : ACCEPT;
}

static void clear_bins(int64_t edge) {
  int index;

  for (index = 0; index < TOF_SLOTS * TOF_BINS; index++) {
    if (tof.bin[index]) {
      bin_set(edge + 1, index, 0);
    }
  }
  command(COMMAND_CLEAR, edge);
}

// A command accepted against an earlier edge acts on the state at its own
// edge. The unit ignores one that meets a state that refuses it, and so does
// the model.
static void write_ctrl(uint32_t value, int64_t edge) {
  uint32_t state = state_at(edge) & STATUS_STATE;

  if (value & CTRL_CLEAR) {
    if (state & STATUS_BUSY) {
      fprintf(stderr, "cm_tof_write: CLEAR at edge %lld meets BUSY, ignored\n", (long long)edge);
      return;
    }
    clear_bins(edge);
  } else if (value & CTRL_ENABLE) {
    if (state == 0) {
      command(COMMAND_ON, edge);
      barrier(edge);
      tof.enable = CTRL_ENABLE;
    } else if (!(state & STATUS_PAIRING)) {
      fprintf(stderr, "cm_tof_write: ENABLE at edge %lld meets a drain or sweep, ignored\n",
              (long long)edge);
    }
  } else if (state & STATUS_PAIRING) {
    command(COMMAND_OFF, edge);
    tof.enable = 0;
  }
}

int cm_tof_write(int addr, uint32_t data, int strb, int64_t edge, int64_t check) {
  uint32_t value = 0;
  int      verdict;

  addr &= 0xFFFF;
  tof.cfg_error = 0;
  if (edge < tof.last_edge) {
    fprintf(stderr, "cm_tof_write: write at edge %lld given after edge %lld\n", (long long)edge,
            (long long)tof.last_edge);
  }
  verdict = judge(addr, data, strb, check, &value);
  if (verdict != ACCEPT) {
    tof.cfg_error = verdict == REFUSE_CONFIG;
    return 1;
  }

  if (addr == REG_CTRL) {
    write_ctrl(value, edge);
  } else if (addr & 4) {
    tof.window[(addr - REG_SLOT_FIRST) >> 3] = value;
  } else {
    tof.slot[(addr - REG_SLOT_FIRST) >> 3] = value;
  }
  return 0;
}

int cm_tof_cfg_error(void) {
  return tof.cfg_error;
}

int cm_tof_refuse_window(int addr, uint32_t data, int strb, int64_t first, int64_t last) {
  int64_t refused = 0;
  int64_t edge;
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

uint32_t cm_tof_status(int64_t edge) {
  const epoch_t *epoch  = &tof.epochs[epoch_index_at(edge)];
  uint32_t       status = epoch_state(epoch, edge);

  if (epoch->saturated <= edge) {
    status |= STATUS_SATURATED;
  }
  return status;
}

int cm_tof_status_window(int64_t first, int64_t last, uint32_t *status) {
  int64_t edge;

  *status = cm_tof_status(last);
  for (edge = first; edge <= last; edge++) {
    const epoch_t *epoch = &tof.epochs[epoch_index_at(edge)];
    if (cm_tof_status(edge) != *status) {
      return 0;
    }
    if (epoch->saturated != TOF_NEVER && edge >= epoch->saturated &&
        edge < epoch->saturated + TOF_SATURATED_LAG) {
      return 0;
    }
  }
  return 1;
}

int cm_tof_status_allowed(int64_t first, int64_t last, uint32_t value) {
  int64_t edge;

  for (edge = first; edge <= last; edge++) {
    const epoch_t *epoch = &tof.epochs[epoch_index_at(edge)];
    uint32_t       mask  = ~0u;
    if (epoch->saturated != TOF_NEVER && edge >= epoch->saturated &&
        edge < epoch->saturated + TOF_SATURATED_LAG) {
      mask = ~STATUS_SATURATED;
    }
    if (((cm_tof_status(edge) ^ value) & mask) == 0) {
      return 1;
    }
  }
  return 0;
}

uint32_t cm_tof_register(int addr) {
  addr &= 0xFFFF;
  if (addr == REG_CTRL) {
    return tof.enable;
  }
  if (addr == REG_STATUS) {
    return cm_tof_status(tof.last_edge);
  }
  if (addr >= REG_SLOT_FIRST && addr < REG_SLOT_END && !(addr & 3)) {
    int slot = (addr - REG_SLOT_FIRST) >> 3;
    return addr & 4 ? tof.window[slot] : tof.slot[slot];
  }
  return 0;
}

int cm_tof_mapped(int addr) {
  addr &= 0xFFFF;
  if (addr & 3) {
    return 0;
  }
  return addr == REG_CTRL || addr == REG_STATUS || (addr >= REG_SLOT_FIRST && addr < REG_SLOT_END);
}

int64_t cm_tof_last_edge(void) {
  return tof.last_edge;
}

// ============================================================================
// Results
// ============================================================================
uint32_t cm_tof_bin(int slot, int bin) {
  if (slot < 0 || slot >= TOF_SLOTS || bin < 0 || bin >= TOF_BINS) {
    return 0;
  }
  return tof.bin[slot * TOF_BINS + bin];
}

uint32_t cm_tof_bin_at(int slot, int bin, int64_t edge) {
  uint32_t value;
  size_t   at;
  int      index;

  if (slot < 0 || slot >= TOF_SLOTS || bin < 0 || bin >= TOF_BINS) {
    return 0;
  }
  if (edge < tof.undo_floor) {
    fprintf(stderr, "cm_tof_bin_at: edge %lld is older than the history kept\n",
            (long long)edge);
    return TOF_VALUE_MAX;
  }

  // Undo every change made after `edge`, newest first
  index = slot * TOF_BINS + bin;
  value = tof.bin[index];
  for (at = tof.undo_count; at > 0; at--) {
    const undo_t *entry = &tof.undo[(tof.undo_head + at - 1) % tof.undo_capacity];
    if (entry->edge > edge && entry->index == index) {
      value = entry->value;
    }
  }
  return value;
}

void cm_tof_preset(int slot, int bin, uint32_t value) {
  if (slot < 0 || slot >= TOF_SLOTS || bin < 0 || bin >= TOF_BINS) {
    return;
  }
  bin_set(tof.last_edge + 1, slot * TOF_BINS + bin, value);
}

int64_t cm_tof_pairs(int slot) {
  return slot >= 0 && slot < TOF_SLOTS ? tof.pairs[slot] : 0;
}

int64_t cm_tof_counted(int slot) {
  return slot >= 0 && slot < TOF_SLOTS ? tof.counted[slot] : 0;
}
