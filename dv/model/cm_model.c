// ============================================================================
// cm_model.c : registers, tree engine, release and record sinks
// ============================================================================

#include <stdlib.h>
#include <string.h>

#include "cm_model.h"
#include "cm_model_gain.h"
#include "cm_model_int.h"
#include "cm_model_msr.h"
#include "cm_model_tof.h"

// ============================================================================
// Queues
// ============================================================================
typedef struct {
  uint32_t words[10];
  int64_t  hold;
  int64_t  issue;
  int64_t  decide;
  int64_t  release;
  int64_t  slot;
  int      channel;
  int      class_id;
  int      late;
  int      bank;
  int      model_class;
  int      fine;
  int32_t  score;
  int32_t  energy;
  int      gain_limit;
} record_t;

typedef struct {
  record_t *items;
  size_t    head;
  size_t    count;
  size_t    capacity;
} queue_t;

typedef struct {
  int64_t edge;
  int     channel;
  int     class_id;
  int     fine;
} strobe_t;

typedef struct {
  strobe_t *items;
  size_t    count;
  size_t    capacity;
} heap_t;

// ============================================================================
// Model state
// ============================================================================
// One model bank: everything that classifies a pulse
typedef struct {
  uint32_t trees;
  uint32_t threshold[CMM_CHANNELS];
  uint32_t node[CMM_TREES][CMM_NODES];
  uint32_t leaf[CMM_TREES][CMM_LEAF_PAIRS];
  uint8_t  node_known[CMM_TREES][CMM_NODES];
  uint8_t  leaf_known[CMM_TREES][CMM_LEAF_PAIRS];
} bank_t;

// A swap that has reached its swap edge
typedef struct {
  int64_t edge;
  int     bank;
  int64_t latency;
} swap_t;

// The transfer of the next APB access, as the testbench saw it
typedef struct {
  int      told;
  int64_t  setup;
  int      error;
  uint32_t data;
} transfer_t;

#define SWAP_HISTORY  64
#define IDLE_HISTORY  64
#define ISSUE_HISTORY 256
#define FINE_HISTORY  64

typedef struct {
  int64_t edge;
  int     fine;
} fine_entry_t;

typedef struct {
  int64_t edge;
  int     trees;
} issue_span_t;

typedef struct {
  // Global registers
  uint32_t ctrl;
  uint32_t latency;
  uint32_t sync_lo;
  uint32_t sync_hi;
  uint64_t sync_before;
  int64_t  sync_write_edge;
  uint32_t irq_status;
  uint32_t irq_enable;
  uint32_t hist_score;
  uint32_t hist_energy;
  uint32_t late_count;
  uint32_t fab_drop_wave;
  uint32_t hist_drops;
  uint32_t hist_bank;
  uint32_t tree_max;
  uint32_t bank_sel;
  uint32_t swap_lo;
  uint32_t swap_hi;

  // Swap pipeline. An arming episode reads ARM = 1 from arm_from to
  // arm_until; arm_until stays CMM_NEVER while the swap is pending.
  int      armed;
  int64_t  arm_from;
  int64_t  arm_until;
  int64_t  arm_checked;
  uint64_t swap_time;
  swap_t   swaps[SWAP_HISTORY];
  int      swap_count;
  int      swaps_dropped;
  int64_t  drained_clear;
  int64_t  disarm_edge;
  int      disarm_meeting;

  // STATUS.IDLE seen at these edges, and the edges of writes that end an
  // idle spell (an accepted RUN = 1 or a histogram clear)
  int64_t  idle_seen[IDLE_HISTORY];
  int      idle_seen_count;
  int64_t  idle_breaks[IDLE_HISTORY];
  int      idle_break_count;
  int64_t  run_on[IDLE_HISTORY];
  int64_t  run_off[IDLE_HISTORY];
  int      run_count;
  int64_t  last_release;

  // Engine busy edges since the last ENGINE_BUSY clear
  int64_t  busy_from;
  uint64_t busy_edges;
  issue_span_t spans[ISSUE_HISTORY];
  int      span_count;

  // Ring registers
  uint32_t ring_ctrl[2];
  uint32_t ring_base[2];
  uint32_t ring_size[2];
  uint32_t ring_rptr[2];
  uint32_t ring_wmark[2];

  // Channel registers, indexed by offset / 4
  uint32_t chan_reg[CMM_CHANNELS][11];
  uint32_t chan_sinks[CMM_CHANNELS];

  // Model banks
  bank_t   bank[2];

  // Engine and release
  int64_t  edge;
  int64_t  horizon;
  int64_t  engine_free;
  int      last_channel;
  int64_t  last_decide;
  queue_t  records;
  queue_t  events;
  queue_t  routing;
  queue_t  records_seen;
  heap_t   strobes;

  // Strobes not yet given to the time-of-flight model, and the fine fields
  // of each channel's latest strobes
  heap_t       tof_strobes;
  fine_entry_t fines[CMM_CHANNELS][FINE_HISTORY];
  int          fine_count[CMM_CHANNELS];

  // Histogram, and the hits of records that met a HIST_CTRL.BANK write at
  // one edge, which are binned with either filter
  uint32_t hist[CMM_HIST_BINS];
  uint8_t  hist_minus[CMM_HIST_BINS];
  uint8_t  hist_plus[CMM_HIST_BINS];
  int64_t  filter_edge;
  int64_t  clear_until;

  // Analyzer runs already raised as MSR_DONE, and the window's high-word
  // snapshot taken by the last low-word read
  int      msr_done_seen;
  uint64_t msr_snapshot;
  int      msr_snapshot_known;

  transfer_t transfer;
} model_t;

static model_t model;

// The ratio log is a debug output of the testbench, so it is kept across resets.
static FILE *ratio_log;

// ============================================================================
// Register offsets
// ============================================================================
enum {
  REG_ID             = 0x000,
  REG_VERSION        = 0x004,
  REG_CTRL           = 0x008,
  REG_STATUS         = 0x00C,
  REG_LATENCY        = 0x010,
  REG_LATENCY_MIN    = 0x014,
  REG_MODEL          = 0x018,
  REG_BASE_SCORE     = CMM_REG_BASE_SCORE,
  REG_SYNC_LO        = 0x020,
  REG_SYNC_HI        = 0x024,
  REG_TS_LO          = 0x028,
  REG_TS_HI          = 0x02C,
  REG_IRQ_STATUS     = 0x030,
  REG_IRQ_ENABLE     = 0x034,
  REG_ENGINE_BUSY    = 0x038,
  REG_ENGINE_CYCLES  = 0x03C,
  REG_WAIT_MAX       = 0x040,
  REG_LATE_COUNT     = 0x044,
  REG_FAB_DROP_EVENT = 0x048,
  REG_FAB_DROP_WAVE  = 0x04C,
  REG_FAB_DROP_HIST  = 0x050,
  REG_HIST_CTRL      = 0x054,
  REG_HIST_SCORE     = 0x058,
  REG_HIST_ENERGY    = 0x05C,
  REG_HIST_DROPS     = 0x060,
  REG_TREE_MAX       = 0x064,
  REG_BANK_SEL       = 0x068,
  REG_SWAP_CTRL      = 0x06C,
  REG_SWAP_LO        = 0x070,
  REG_SWAP_HI        = 0x074,
  REG_BANK_STATUS    = 0x078,
  REG_CLASSES        = CMM_REG_CLASSES,
  REG_BASE_SCORE_1   = CMM_REG_BASE_SCORE_1,
  REG_BASE_SCORE_2   = CMM_REG_BASE_SCORE_2,
  REG_BASE_SCORE_3   = CMM_REG_BASE_SCORE_3
};

// Bank states of BANK_STATUS
enum { BANK_STANDBY = 0, BANK_ACTIVE = 1, BANK_DRAINING = 2 };

enum {
  RING_CTRL   = 0x00,
  RING_STATUS = 0x04,
  RING_BASE   = 0x08,
  RING_SIZE   = 0x0C,
  RING_WPTR   = 0x10,
  RING_RPTR   = 0x14,
  RING_WMARK  = 0x18,
  RING_DROPS  = 0x1C
};

enum {
  CH_CTRL             = 0x00,
  CH_SAT              = 0x04,
  CH_TRIGGER          = 0x08,
  CH_PILEUP           = 0x0C,
  CH_DEAD_TIME        = 0x10,
  CH_DEAD_TIME_EFF    = 0x14,
  CH_GATE0            = 0x18,
  CH_GATE1            = 0x1C,
  CH_ENERGY           = 0x20,
  CH_ENERGY_OFFSET    = 0x24,
  CH_SCORE_THRESHOLD  = 0x28,
  CH_SINKS            = 0x2C,
  CH_TRIGGERS         = 0x30,
  CH_LOSSES           = 0x34,
  CH_OVERRUNS         = 0x38,
  CH_UNDERRUNS        = 0x3C
};

#define IRQ_CFG_ERROR 0x001u
#define IRQ_LATE      0x008u
#define IRQ_FAB_DROP  0x400u
#define IRQ_BANK_DRAINED 0x2000u
#define IRQ_MSR_DONE  0x4000u
#define IRQ_GAIN_LIMIT 0x8000u
#define IRQ_CAUSES    0xFFFFu

// Analyzer registers and window
#define MSR_REG_FIRST    0x0200
#define MSR_REG_END      0x021C
#define MSR_WINDOW_FIRST 0x0800
#define MSR_WINDOW_END   0x0C28

// Gain tracking registers
#define GAIN_REG_FIRST   0x0180
#define GAIN_REG_END     0x0200

// Time-of-flight registers and window
#define TOF_REG_FIRST    0x0300
#define TOF_REG_STATUS   0x0304
#define TOF_REG_END      0x0360
#define TOF_WINDOW_FIRST 0x1000
#define TOF_WINDOW_END   0x2000
#define TOF_IN_PAIRS     0x00Cu

// ============================================================================
// Queues
// ============================================================================
static void queue_push(queue_t *queue, const record_t *item) {
  if (queue->count == queue->capacity) {
    size_t    capacity = queue->capacity ? 2 * queue->capacity : 256;
    record_t *items    = (record_t *)malloc(capacity * sizeof(record_t));
    size_t    index;
    for (index = 0; index < queue->count; index++) {
      items[index] = queue->items[(queue->head + index) % queue->capacity];
    }
    free(queue->items);
    queue->items    = items;
    queue->capacity = capacity;
    queue->head     = 0;
  }
  queue->items[(queue->head + queue->count) % queue->capacity] = *item;
  queue->count++;
}

static const record_t *queue_front(const queue_t *queue) {
  return queue->count ? &queue->items[queue->head] : NULL;
}

static void queue_pop(queue_t *queue) {
  if (queue->count) {
    queue->head = (queue->head + 1) % queue->capacity;
    queue->count--;
  }
}

static void queue_free(queue_t *queue) {
  free(queue->items);
  memset(queue, 0, sizeof(*queue));
}

static int strobe_before(const strobe_t *a, const strobe_t *b) {
  return a->edge < b->edge || (a->edge == b->edge && a->channel < b->channel);
}

static void heap_push(heap_t *heap, const strobe_t *item) {
  size_t index;

  if (heap->count == heap->capacity) {
    heap->capacity = heap->capacity ? 2 * heap->capacity : 256;
    heap->items    = (strobe_t *)realloc(heap->items, heap->capacity * sizeof(strobe_t));
  }
  index = heap->count++;
  heap->items[index] = *item;
  while (index > 0) {
    size_t   parent = (index - 1) / 2;
    strobe_t swap;
    if (!strobe_before(&heap->items[index], &heap->items[parent])) {
      break;
    }
    swap = heap->items[parent];
    heap->items[parent] = heap->items[index];
    heap->items[index]  = swap;
    index = parent;
  }
}

static void heap_pop(heap_t *heap) {
  size_t index = 0;

  if (!heap->count) {
    return;
  }
  heap->items[0] = heap->items[--heap->count];
  for (;;) {
    size_t   left  = 2 * index + 1;
    size_t   right = left + 1;
    size_t   best  = index;
    strobe_t swap;
    if (left < heap->count && strobe_before(&heap->items[left], &heap->items[best])) {
      best = left;
    }
    if (right < heap->count && strobe_before(&heap->items[right], &heap->items[best])) {
      best = right;
    }
    if (best == index) {
      break;
    }
    swap = heap->items[best];
    heap->items[best]  = heap->items[index];
    heap->items[index] = swap;
    index = best;
  }
}

// ============================================================================
// Derived settings
// ============================================================================
// Wait, L_min and the dead time are sized for T_max, whatever the banks hold
static int tree_limit(void) {
  return (int)(model.tree_max & 0x7F);
}

int cmm_bank_trees(int bank) {
  return (int)(model.bank[bank & 1].trees & 0x7F);
}

static int engine_wait_max(void) {
  int trees = tree_limit();
  return 15 * trees + (trees - 1 > 1 ? trees - 1 : 1);
}

static int latency_min(void) {
  int trees = tree_limit();
  int feature_max = 0;
  int ch;

  for (ch = 0; ch < CMM_CHANNELS; ch++) {
    const cmm_cfg_t *cfg = &cmm_front.cfg[ch];
    if (cfg->enable) {
      int feature = 2 * (cfg->long_len - cfg->pre) + CMM_FEATURE_BASE;
      if (feature > feature_max) {
        feature_max = feature;
      }
    }
  }
  return CMM_AGE_MAX + feature_max + engine_wait_max() + (trees - 1 + CMM_ENGINE_DEPTH) +
         CMM_RELEASE_SETUP;
}

static void decode_channel(int ch) {
  cmm_cfg_t      *cfg = &cmm_front.cfg[ch];
  const uint32_t *reg = model.chan_reg[ch];
  uint32_t        value;

  value = reg[CH_CTRL / 4];
  cfg->enable          = value & 1;
  cfg->polarity        = (value >> 1) & 1;
  cfg->baseline_shift  = (value >> 4) & 0xF;
  cfg->deriv_lag       = (value >> 8) & 0xF;

  value = reg[CH_SAT / 4];
  cfg->sat_low         = value & 0x3FFF;
  cfg->sat_high        = (value >> 16) & 0x3FFF;

  value = reg[CH_TRIGGER / 4];
  cfg->threshold       = value & 0x3FFF;
  cfg->rearm           = (value >> 16) & 0x3FFF;

  cfg->pileup_threshold = reg[CH_PILEUP / 4] & 0x3FFF;
  cfg->dead_time        = reg[CH_DEAD_TIME / 4] & 0xFFF;
  cfg->rearm_timeout    = (reg[CH_DEAD_TIME / 4] >> 16) & 0xFFF;

  value = reg[CH_GATE0 / 4];
  cfg->pre             = value & 0x1F;
  cfg->short_len       = (value >> 8) & 0xFF;
  cfg->long_len        = (value >> 16) & 0xFF;
  cfg->peak_window     = (value >> 24) & 0x1F;

  value = reg[CH_GATE1 / 4];
  cfg->tail1           = value & 0xFF;
  cfg->tail2           = (value >> 8) & 0xFF;
  cfg->sum_shift       = (value >> 16) & 0x7;
  cfg->cfd_fraction    = (value >> 24) & 0xFF;

  value = reg[CH_ENERGY / 4];
  cfg->gain            = value & 0xFFFF;
  cfg->energy_shift    = (value >> 16) & 0x1F;
  cfg->energy_offset   = (int16_t)(reg[CH_ENERGY_OFFSET / 4] & 0xFFFF);
}

static void update_dead_times(void) {
  int wait_half = (engine_wait_max() + 2) / 2;
  int release   = (int)((model.latency + 15) / 16);
  int ch;

  for (ch = 0; ch < CMM_CHANNELS; ch++) {
    cmm_cfg_t *cfg = &cmm_front.cfg[ch];
    int dead = cfg->dead_time;
    if (cfg->long_len > dead) {
      dead = cfg->long_len;
    }
    if (wait_half > dead) {
      dead = wait_half;
    }
    if (release > dead) {
      dead = release;
    }
    cfg->dead_time_eff = dead;
  }
}

static int gates_ok(void) {
  int ch;

  for (ch = 0; ch < CMM_CHANNELS; ch++) {
    const cmm_cfg_t *cfg = &cmm_front.cfg[ch];
    if (!cfg->enable) {
      continue;
    }
    if (cfg->pre + cfg->peak_window > cfg->long_len || cfg->short_len > cfg->long_len ||
        cfg->tail1 >= cfg->long_len || cfg->tail2 >= cfg->long_len) {
      return 0;
    }
  }
  return 1;
}

// ============================================================================
// Tree evaluation
// ============================================================================
static int node_branch(uint32_t word, const int *features) {
  int i = (word >> 21) & 7;

  if (word & (1u << 24)) {
    int     j      = (word >> 18) & 7;
    int     shift  = (word >> 14) & 0xF;
    int     factor = (word >> 2) & 0xFFF;
    int64_t left   = (int64_t)features[i] * (((int64_t)1) << shift);
    int64_t right  = (int64_t)features[j] * factor;
    int     result = left >= right;
    if (ratio_log) {
      fprintf(ratio_log, "%d %d %d %d %d\n", features[i], shift, features[j], factor, result);
    }
    return result;
  }
  return features[i] >= ((int32_t)((word & 0x1FFFFF) << 11) >> 11);
}

int32_t cmm_tree_leaf(const int *features, int bank_index, int tree) {
  const bank_t *bank   = &model.bank[bank_index & 1];
  int           path   = 0;
  int           branch = 0;
  int           level;

  for (level = 0; level < 6; level++) {
    branch = node_branch(bank->node[tree][(1 << level) - 1 + path], features);
    if (level < 5) {
      path = 2 * path + branch;
    }
  }
  return (int16_t)((bank->leaf[tree][path] >> (branch ? 16 : 0)) & 0xFFFF);
}

int32_t cmm_bank_threshold(int bank_index, int ch) {
  uint32_t value = model.bank[bank_index & 1].threshold[ch] & 0xFFFFFF;
  return (int32_t)(value << 8) >> 8;
}

// ============================================================================
// Swap edge and bank states
// ============================================================================
#define TS_HALF    (((uint64_t)1) << 47)
#define SWAP_DELAY 3

static int idle_known_at(int64_t edge);

// First edge in [from, to] at which (TS(e) - S) mod 2^48 < 2^47, or CMM_NEVER.
// Between sync loads TS counts up by one an edge, so each stretch is solved
// directly.
static int64_t swap_search(int64_t from, int64_t to) {
  int64_t start = from;

  while (start <= to) {
    int64_t  end = to;
    uint64_t distance;
    uint64_t ahead;
    int      index;
    for (index = 0; index < cmm_front.sync_count; index++) {
      int64_t load = cmm_front.sync[index].edge;
      if (load > start && load - 1 < end) {
        end = load - 1;
      }
    }
    distance = (cmm_timestamp(start) - model.swap_time) & CMM_TS_MASK;
    if (distance < TS_HALF) {
      return start;
    }
    ahead = CMM_TS_MASK + 1 - distance;
    if ((int64_t)ahead <= end - start) {
      return start + (int64_t)ahead;
    }
    start = end + 1;
  }
  return CMM_NEVER;
}

static int bank_before(int index) {
  return index > 0 ? model.swaps[index - 1].bank : (model.swap_count ? !model.swaps[0].bank : 0);
}

static void swap_fire(int64_t edge) {
  swap_t *swap;
  int     old_bank = model.swap_count ? model.swaps[model.swap_count - 1].bank : 0;

  if (model.swap_count == SWAP_HISTORY) {
    memmove(&model.swaps[0], &model.swaps[1], sizeof(swap_t) * (SWAP_HISTORY - 1));
    model.swap_count--;
    model.swaps_dropped++;
  }
  swap          = &model.swaps[model.swap_count++];
  swap->edge    = edge;
  swap->bank    = !old_bank;
  swap->latency = model.latency;
  model.armed     = 0;
  model.arm_until = edge + SWAP_DELAY - 1;
}

// The compare has been evaluated for every edge up to `edge`
static void swap_resolve(int64_t edge) {
  int64_t found;

  if (!model.armed || edge <= model.arm_checked) {
    return;
  }
  found = swap_search(model.arm_checked + 1, edge);
  model.arm_checked = edge;
  if (found != CMM_NEVER) {
    swap_fire(found);
  }
}

// Bank of a pulse whose trigger sample's port edge is `port_edge`
static int bank_of(int64_t port_edge) {
  int index;

  swap_resolve(port_edge);
  for (index = model.swap_count - 1; index >= 0; index--) {
    if (model.swaps[index].edge <= port_edge) {
      return model.swaps[index].bank;
    }
  }
  return bank_before(0);
}

static int arm_reads(int64_t edge) {
  swap_resolve(edge);
  return model.arm_from != CMM_NEVER && edge >= model.arm_from && edge <= model.arm_until;
}

// The old bank is STANDBY from an edge in [*first, *last]. It is DRAINING
// from e_s + 3 for L edges, and ends early at the edge after the first edge
// of the drain at which STATUS.IDLE is set. The model does not compute IDLE,
// so it narrows the range from idle seen by the testbench and from edges at
// which RUN or pulses in flight keep IDLE clear.
static void drain_bounds(const swap_t *swap, int64_t *first, int64_t *last) {
  int64_t start = swap->edge + SWAP_DELAY;
  int64_t stop  = swap->edge + swap->latency + SWAP_DELAY - 1;
  int64_t busy  = start - 1;
  int     index;

  *last = stop + 1;
  if (idle_known_at(start)) {
    *first = start + 1;
    *last  = start + 1;
    return;
  }
  for (index = 0; index < model.idle_seen_count; index++) {
    int64_t seen = model.idle_seen[index];
    if (seen > start && seen <= stop && seen + 1 < *last) {
      *last = seen + 1;
    }
  }

  // RUN set at the start of the drain keeps IDLE clear until it is cleared
  for (index = 0; index < model.run_count; index++) {
    int64_t run_end = model.run_off[index] == CMM_NEVER ? model.edge + 1 : model.run_off[index];
    if (model.run_on[index] + 1 <= start && run_end >= start && run_end > busy) {
      busy = run_end;
    }
  }
  *first = busy + 2 > start + 1 ? busy + 2 : start + 1;
  if (*first > *last) {
    *first = *last;
  }
}

// States as seen by an access at `edge`. Returns 0 when they depend on an
// IDLE edge the model cannot place, and the old bank is then given as
// DRAINING up to the latest edge the drain can end at.
static int bank_states(int64_t edge, int *active, int state[2]) {
  int     index;
  int64_t first, last;

  swap_resolve(edge);
  for (index = model.swap_count - 1; index >= 0; index--) {
    if (model.swaps[index].edge + SWAP_DELAY <= edge) {
      break;
    }
  }
  if (index < 0) {
    *active  = bank_before(0);
    state[*active]  = BANK_ACTIVE;
    state[!*active] = BANK_STANDBY;
    return 1;
  }
  *active = model.swaps[index].bank;
  state[*active] = BANK_ACTIVE;
  drain_bounds(&model.swaps[index], &first, &last);
  state[!*active] = edge >= last ? BANK_STANDBY : BANK_DRAINING;
  return edge < first || edge >= last;
}

// BANK_DRAINED as seen at `edge`: 1 set, 0 clear, -1 unknown
static int drained_cause(int64_t edge) {
  int result = 0;
  int index;

  swap_resolve(edge);
  for (index = 0; index < model.swap_count; index++) {
    int64_t first, last;
    drain_bounds(&model.swaps[index], &first, &last);
    if (last <= edge && first >= model.drained_clear) {
      return 1;
    }
    if (first <= edge && last >= model.drained_clear) {
      result = -1;
    }
  }
  return result;
}

// ============================================================================
// Idle
// ============================================================================
static void idle_push(int64_t *list, int *count, int64_t edge) {
  if (*count && list[*count - 1] >= edge) {
    return;
  }
  if (*count == IDLE_HISTORY) {
    memmove(&list[0], &list[1], sizeof(int64_t) * (IDLE_HISTORY - 1));
    (*count)--;
  }
  list[(*count)++] = edge;
}

// IDLE is known set at `edge` when it was seen set at an edge y <= edge and
// no write since y could have cleared it
static int idle_known_at(int64_t edge) {
  int64_t seen = CMM_NEVER;
  int     index;

  for (index = model.idle_seen_count - 1; index >= 0; index--) {
    if (model.idle_seen[index] <= edge) {
      seen = model.idle_seen[index];
      break;
    }
  }
  if (seen == CMM_NEVER) {
    return 0;
  }
  for (index = 0; index < model.idle_break_count; index++) {
    if (model.idle_breaks[index] >= seen && model.idle_breaks[index] < edge) {
      return 0;
    }
  }
  return 1;
}

// ============================================================================
// Engine
// ============================================================================
static void pack_record(record_t *record, const cmm_pulse_t *pulse) {
  const uint64_t mask21 = (1u << 21) - 1;
  uint64_t word[5];
  int index;

  word[0] = (uint64_t)(pulse->channel & 0xF) | ((uint64_t)(record->class_id & 3) << 4) |
            ((uint64_t)(record->bank & 1) << 6) | ((uint64_t)pulse->seq << 8) | ((uint64_t)((uint32_t)record->score & 0xFFFFFF) << 24) |
            ((uint64_t)(pulse->stamp & 0x1FFF) << 48) | ((uint64_t)(record->model_class & 3) << 61);
  word[1] = (uint64_t)(pulse->fraction & 0xF) | ((pulse->time_base & CMM_TS_MASK) << 4);
  word[2] = ((uint64_t)pulse->features[0] & mask21) | (((uint64_t)pulse->features[1] & mask21) << 21) |
            (((uint64_t)pulse->features[2] & mask21) << 42);
  word[3] = ((uint64_t)pulse->features[3] & mask21) | (((uint64_t)pulse->features[4] & mask21) << 21) |
            (((uint64_t)pulse->features[5] & mask21) << 42);
  word[4] = ((uint64_t)pulse->features[6] & mask21) | (((uint64_t)pulse->features[7] & mask21) << 21) |
            ((uint64_t)(pulse->baseline & 0x3FFF) << 42);
  for (index = 0; index < 5; index++) {
    record->words[2 * index]     = (uint32_t)word[index];
    record->words[2 * index + 1] = (uint32_t)(word[index] >> 32);
  }
}

// Busy edges of one issued pulse from busy_from on
static uint64_t span_busy(const issue_span_t *span) {
  int64_t first = span->edge > model.busy_from ? span->edge : model.busy_from;
  int64_t last  = span->edge + span->trees - 1;
  return last >= first ? (uint64_t)(last - first + 1) : 0;
}

// Returns the pulse's tree count, the edges it occupies the engine
static int issue(const cmm_pulse_t *held, int64_t edge) {
  record_t       record;
  cmm_decision_t decision;
  cmm_pulse_t    issued = *held;
  cmm_pulse_t   *pulse  = &issued;
  int            features[CMM_FEATURES];
  int64_t        distance;
  int            index;
  int            trees;

  // Every decision that the gain load at t_h - G_2 sees has issued before
  pulse->features[6] = cmm_energy(pulse->features[1],
                                  cmm_gain_at(pulse->channel, pulse->hold_edge - CMM_GAIN_LOAD),
                                  pulse->energy_shift, pulse->energy_offset);
  for (index = 0; index < CMM_FEATURES; index++) {
    features[index] = pulse->features[index];
  }
  memset(&record, 0, sizeof(record));
  record.bank        = bank_of(pulse->port_edge);
  trees              = cmm_bank_trees(record.bank);
  record.channel     = pulse->channel;
  record.slot        = pulse->slot_edge;
  record.hold        = pulse->hold_edge;
  record.issue       = edge;
  record.decide      = edge + trees - 1 + CMM_ENGINE_DEPTH;
  cmm_decide(features, pulse->channel, record.bank, &decision);
  record.score       = decision.margin;
  record.class_id    = decision.class_id;
  record.model_class = decision.model_class;
  record.fine        = 16 * pulse->offset + pulse->fraction;
  record.energy      = pulse->features[6];
  record.gain_limit  = cmm_gain_decision(pulse->channel, record.class_id, record.energy,
                                         record.decide);

  // Release on the 13-bit counter, so a late decision is judged modulo 8192
  distance = (pulse->port_edge + (int64_t)model.latency - record.decide) % CMM_STAMP_MOD;
  if (distance < 0) {
    distance += CMM_STAMP_MOD;
  }
  record.late    = distance < CMM_RELEASE_SETUP || distance > 4095;
  record.release = record.late ? -1 : record.decide + distance;
  pack_record(&record, pulse);

  queue_push(&model.records, &record);
  queue_push(&model.routing, &record);
  if (!record.late) {
    strobe_t      strobe;
    fine_entry_t *entry;
    strobe.edge     = record.release;
    strobe.channel  = record.channel;
    strobe.class_id = record.class_id;
    strobe.fine     = record.fine;
    heap_push(&model.strobes, &strobe);
    heap_push(&model.tof_strobes, &strobe);
    if (record.release > model.last_release) {
      model.last_release = record.release;
    }
    entry = &model.fines[record.channel][model.fine_count[record.channel]++ % FINE_HISTORY];
    entry->edge = record.release;
    entry->fine = record.fine;
  }
  model.last_decide = record.decide;

  // Engine occupancy
  if (model.span_count == ISSUE_HISTORY) {
    memmove(&model.spans[0], &model.spans[1], sizeof(issue_span_t) * (ISSUE_HISTORY - 1));
    model.span_count--;
  }
  model.spans[model.span_count].edge  = edge;
  model.spans[model.span_count].trees = trees;
  model.busy_edges += span_busy(&model.spans[model.span_count]);
  model.span_count++;
  return trees;
}

void cmm_engine_hold(const cmm_pulse_t *pulse) {
  cmm_channel_t *chan = &cmm_front.chan[pulse->channel];

  if (chan->held_count == CMM_HELD_DEPTH) {
    fprintf(stderr, "cm_model: holding slot overflow on channel %d\n", pulse->channel);
    return;
  }
  chan->held[(chan->held_head + chan->held_count) % CMM_HELD_DEPTH] = *pulse;
  chan->held_count++;
}

static void schedule(int64_t horizon) {
  for (;;) {
    int64_t eligible = CMM_NEVER;
    int64_t edge;
    int     ch, step, chosen = -1;

    for (ch = 0; ch < CMM_CHANNELS; ch++) {
      const cmm_channel_t *chan = &cmm_front.chan[ch];
      if (chan->held_count) {
        int64_t edge_ok = chan->held[chan->held_head].hold_edge + CMM_ELIGIBLE;
        if (edge_ok < eligible) {
          eligible = edge_ok;
        }
      }
    }
    if (eligible == CMM_NEVER) {
      return;
    }
    edge = eligible > model.engine_free ? eligible : model.engine_free;
    if (edge > horizon) {
      return;
    }

    for (step = 1; step <= CMM_CHANNELS; step++) {
      const cmm_channel_t *chan;
      ch   = (model.last_channel + step) % CMM_CHANNELS;
      chan = &cmm_front.chan[ch];
      if (chan->held_count && chan->held[chan->held_head].hold_edge + CMM_ELIGIBLE <= edge) {
        chosen = ch;
        break;
      }
    }

    {
      cmm_channel_t *chan = &cmm_front.chan[chosen];
      cmm_pulse_t    pulse = chan->held[chan->held_head];
      chan->held_head = (chan->held_head + 1) % CMM_HELD_DEPTH;
      chan->held_count--;
      model.engine_free = edge + issue(&pulse, edge);
    }
    model.last_channel = chosen;
  }
}

// ============================================================================
// Record sinks
// ============================================================================
static int32_t sign_extend(uint32_t value, int width) {
  return (int32_t)(value << (32 - width)) >> (32 - width);
}

static int hist_index(int32_t score, int32_t energy) {
  int64_t score_offset  = sign_extend(model.hist_score & 0xFFFFFF, 24);
  int     score_shift   = (model.hist_score >> 24) & 0x1F;
  int64_t energy_offset = sign_extend(model.hist_energy & 0x1FFFFF, 21);
  int     energy_shift  = (model.hist_energy >> 24) & 0x1F;
  int64_t score_bin     = cmm_floor_shift((int64_t)score - score_offset, score_shift);
  int64_t energy_bin    = cmm_floor_shift((int64_t)energy - energy_offset, energy_shift);

  score_bin  = score_bin < 0 ? 0 : (score_bin > 63 ? 63 : score_bin);
  energy_bin = energy_bin < 0 ? 0 : (energy_bin > 63 ? 63 : energy_bin);
  return (int)(64 * score_bin + energy_bin);
}

static void wave_request(const record_t *record, int length);
static void wave_reset(void);
static void wave_advance(void);
static int  wave_draining(int ring);

static void route(int64_t edge) {
  const record_t *record;

  while ((record = queue_front(&model.routing)) != NULL && record->decide <= edge) {
    int sinks = (model.chan_sinks[record->channel] >> (3 * record->class_id)) & 7;

    if (record->late) {
      model.late_count++;
      model.irq_status |= IRQ_LATE;
    }
    if (record->gain_limit) {
      model.irq_status |= IRQ_GAIN_LIMIT;
    }
    if (sinks & 1) {
      queue_push(&model.events, record);
    }
    if (sinks & 2) {
      wave_request(record, (int)((model.chan_sinks[record->channel] >> 16) & 0xFF) + 1);
    }
    if ((sinks & 4) && record->bank == (int)model.hist_bank) {
      if (record->decide < model.clear_until) {
        model.hist_drops++;
      } else {
        int bin = hist_index(record->score, record->energy);
        if (model.hist[bin] < 0xFFFFFFu) {
          model.hist[bin]++;
        }
      }
    }
    queue_push(&model.records_seen, record);
    while (model.records_seen.count > 64) {
      queue_pop(&model.records_seen);
    }
    queue_pop(&model.routing);
  }
}

// Records decided at the edge of a filter write are binned with the old or
// the new filter, so their hits are noted as possible either way
static void filter_race(int64_t edge, uint32_t bank) {
  size_t index;

  memset(model.hist_minus, 0, sizeof(model.hist_minus));
  memset(model.hist_plus, 0, sizeof(model.hist_plus));
  model.filter_edge = edge;
  for (index = 0; index < model.records_seen.count; index++) {
    const record_t *record =
        &model.records_seen.items[(model.records_seen.head + index) % model.records_seen.capacity];
    int sinks = (model.chan_sinks[record->channel] >> (3 * record->class_id)) & 7;
    int bin;
    if (record->decide != edge || !(sinks & 4) || record->decide < model.clear_until) {
      continue;
    }
    bin = hist_index(record->score, record->energy);
    if (record->bank == (int)model.hist_bank && model.hist_minus[bin] < 255) {
      model.hist_minus[bin]++;
    } else if (record->bank == (int)bank && model.hist_plus[bin] < 255) {
      model.hist_plus[bin]++;
    }
  }
}

static int quiescent(void) {
  return !cmm_front_busy() && model.routing.count == 0 && model.last_decide + 16 <= model.edge;
}

// ============================================================================
// Life cycle
// ============================================================================
void cm_model_reset(void) {
  int ch;

  queue_free(&model.records);
  queue_free(&model.events);
  queue_free(&model.routing);
  queue_free(&model.records_seen);
  free(model.strobes.items);
  free(model.tof_strobes.items);
  memset(&model, 0, sizeof(model));
  cmm_front_reset();
  cmm_class_reset();
  wave_reset();
  cm_msr_reset();
  cm_tof_reset();
  cmm_gain_reset();
  if (ratio_log) {
    fflush(ratio_log);
  }

  model.latency         = 1024;
  model.tree_max        = 1;
  model.bank[0].trees   = 1;
  model.bank[1].trees   = 1;
  model.sync_write_edge = -1;
  model.arm_from        = CMM_NEVER;
  model.arm_until       = -1;
  model.drained_clear   = -1;
  model.last_release    = -1;
  for (ch = 0; ch < CMM_CHANNELS; ch++) {
    model.chan_reg[ch][CH_CTRL / 4]    = 0x00000240;
    model.chan_reg[ch][CH_SAT / 4]     = 0x3FFF0000;
    model.chan_reg[ch][CH_TRIGGER / 4] = 0x00320064;
    model.chan_reg[ch][CH_PILEUP / 4]  = 0x00000064;
    model.chan_reg[ch][CH_GATE0 / 4]   = 0x08401008;
    model.chan_reg[ch][CH_GATE1 / 4]   = 0x80001810;
    model.chan_reg[ch][CH_ENERGY / 4]  = 0x00080100;
    model.chan_reg[ch][CH_DEAD_TIME / 4] = 0x04000000;
    model.chan_sinks[ch]               = 0x003F0249;
    decode_channel(ch);
  }
  update_dead_times();

  model.edge         = -1;
  model.horizon      = -1;
  model.last_channel = CMM_CHANNELS - 1;
  model.last_decide  = -CMM_NEVER / 2;
  model.clear_until  = CMM_CLEAR_CYCLES;
  model.msr_snapshot_known = 1;
}

// ============================================================================
// Transfers
// ============================================================================
// A transfer holds at most 64 wait states, so its setup edge is at most 65
// edges before its completion
#define APB_WAIT_MAX 64

void cm_model_apb_transfer(int64_t setup, int pslverr, uint32_t rdata) {
  model.transfer.told  = 1;
  model.transfer.setup = setup;
  model.transfer.error = pslverr != 0;
  model.transfer.data  = rdata;
}

// The transfer told for this access, which is then used up. One that was not
// told is taken as the shortest, set up at the edge before its completion.
static transfer_t transfer_take(int64_t done) {
  transfer_t taken = model.transfer;

  memset(&model.transfer, 0, sizeof(model.transfer));
  if (taken.told && (taken.setup >= done || taken.setup < done - 1 - APB_WAIT_MAX)) {
    fprintf(stderr, "cm_model: transfer set up at edge %lld cannot complete at edge %lld, "
            "taken as set up at edge %lld\n", (long long)taken.setup, (long long)done,
            (long long)(done - 1));
    taken.told = 0;
  }
  if (!taken.told) {
    taken.setup = done - 1;
  }
  return taken;
}

// The edge of the transfer at which a write is judged. A write whose outcome
// changes within its transfer may end either way, so it takes the outcome
// the block gave, and one the block could not give is judged at completion so
// that the caller sees the difference. Untold, it is judged at completion.
static int64_t judge_edge(int (*refuse_window)(int, uint32_t, int, int64_t, int64_t), int addr,
                          uint32_t data, int strb, int64_t done, const transfer_t *transfer) {
  int64_t edge;

  if (!transfer->told || refuse_window(addr, data, strb, transfer->setup, done) >= 0) {
    return done;
  }
  for (edge = transfer->setup; edge <= done; edge++) {
    if (refuse_window(addr, data, strb, edge, edge) == transfer->error) {
      return edge;
    }
  }
  return done;
}

// A status read. Told the value the block returned, the model gives it back
// when some edge of the transfer allows it and the value at completion when
// none does. Untold, the value is known only when every edge gives it.
static int status_read(int (*allowed)(int64_t, int64_t, uint32_t),
                       int (*window)(int64_t, int64_t, uint32_t *),
                       const transfer_t *transfer, int64_t done, uint32_t *data) {
  if (!transfer->told) {
    return window(transfer->setup, done, data);
  }
  if (allowed(transfer->setup, done, transfer->data)) {
    *data = transfer->data;
  } else {
    window(done, done, data);
  }
  return 1;
}

// ============================================================================
// Multiplicity analyzer
// ============================================================================
// MSR_DONE for every run whose edge u + 48 the testbench has given
static void msr_irq_sync(void) {
  int done = cm_msr_done_count();

  if (done > model.msr_done_seen) {
    model.irq_status |= IRQ_MSR_DONE;
    model.msr_done_seen = done;
  }
}

// The cause sets its bit at u + 49, so a run whose bit sets at or after the
// clearing write's edge raises it again
static void msr_irq_cleared(int64_t edge) {
  int64_t n0, c0, u;
  int     runs;

  cm_msr_run(&n0, &c0, &u, &runs);
  if (u >= 0 && u + 49 >= edge && u + 48 <= cm_msr_last_edge()) {
    model.msr_done_seen--;
  }
}

static int msr_write(int addr, uint32_t data, int strb, int64_t edge, const transfer_t *transfer) {
  int64_t check = judge_edge(cm_msr_refuse_window, addr, data, strb, edge, transfer);
  int     error = cm_msr_write(addr, data, strb, edge, check);

  if (error && cm_msr_cfg_error()) {
    model.irq_status |= IRQ_CFG_ERROR;
  }
  return error;
}

// Reads complete at the edge after the last one the analyzer was given
static int msr_status_read(const transfer_t *transfer, uint32_t *data) {
  int64_t done = cm_msr_last_edge() + 1;

  if (done <= 0) {
    *data = cm_msr_status(0);
    return 0;
  }
  return status_read(cm_msr_status_allowed, cm_msr_status_window, transfer, done, data);
}

// A low word captures the whole result, which is known only while IDLE
static int msr_window_read(int addr, const transfer_t *transfer, uint32_t *data) {
  int64_t  done   = cm_msr_last_edge() + 1;
  int      result = (addr - MSR_WINDOW_FIRST) >> 3;
  uint64_t value;

  if (addr & 4) {
    *data = model.msr_snapshot_known ? (uint32_t)(model.msr_snapshot >> 32) : 0;
    return model.msr_snapshot_known;
  }
  model.msr_snapshot_known = done > 0 && cm_msr_busy_window(transfer->setup, done) == 0;
  value                    = model.msr_snapshot_known ? cm_msr_result(result) : 0;
  model.msr_snapshot       = value;
  *data                    = (uint32_t)value;
  return model.msr_snapshot_known;
}

static int msr_register_read(int addr, const transfer_t *transfer, uint32_t *data) {
  if (addr == MSR_REG_FIRST + 4) {
    return msr_status_read(transfer, data);
  }
  *data = cm_msr_register(addr);
  return 1;
}

// ============================================================================
// Time of flight
// ============================================================================
static int tof_write(int addr, uint32_t data, int strb, int64_t edge, const transfer_t *transfer) {
  int64_t check = judge_edge(cm_tof_refuse_window, addr, data, strb, edge, transfer);
  int     error = cm_tof_write(addr, data, strb, edge, check);

  if (error && cm_tof_cfg_error()) {
    model.irq_status |= IRQ_CFG_ERROR;
  }
  return error;
}

// Reads complete at the edge after the last one the unit was given
static int tof_register_read(int addr, const transfer_t *transfer, uint32_t *data) {
  int64_t done = cm_tof_last_edge() + 1;

  if (addr == TOF_REG_STATUS) {
    return status_read(cm_tof_status_allowed, cm_tof_status_window, transfer, done, data);
  }
  *data = cm_tof_register(addr);
  return 1;
}

// A bin is known while no edge the read can sample is PAIRING or DRAINING
// and no clear falls among them
static int tof_window_read(int addr, const transfer_t *transfer, uint32_t *data) {
  int     slot  = (addr - TOF_WINDOW_FIRST) >> 9;
  int     bin   = ((addr - TOF_WINDOW_FIRST) & 0x1FF) >> 2;
  int64_t first = transfer->setup;
  int64_t edge;

  *data = cm_tof_bin(slot, bin);
  for (edge = first; edge <= cm_tof_last_edge() + 1; edge++) {
    if (cm_tof_status(edge) & TOF_IN_PAIRS) {
      return 0;
    }
  }
  return cm_tof_bin_at(slot, bin, first > 0 ? first : 0) == *data;
}

static void tof_edges_to(int64_t last) {
  while (cm_tof_last_edge() < last) {
    cm_tof_edge(cm_tof_last_edge() + 1);
  }
}

// Every strobe up to `edge` is known once the engine has issued up to the
// horizon, so each edge is given with its strobes and then ended
static void tof_feed(int64_t edge) {
  while (model.tof_strobes.count && model.tof_strobes.items[0].edge <= edge) {
    const strobe_t *top = &model.tof_strobes.items[0];
    tof_edges_to(top->edge - 1);
    cm_tof_strobe(top->edge, top->channel, top->class_id, top->fine);
    heap_pop(&model.tof_strobes);
  }
  tof_edges_to(edge);
}

// ============================================================================
// Gain tracking
// ============================================================================
// Refusals depend on IDLE and the register values alone, which do not change
// within a transfer, so a write is judged at its completion
static int gain_write(int addr, uint32_t data, int strb, int64_t edge, int idle) {
  int error = cmm_gain_write(addr, data, strb, edge, idle);

  if (error && cmm_gain_cfg_error()) {
    model.irq_status |= IRQ_CFG_ERROR;
  }
  return error;
}

// ============================================================================
// APB writes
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

static int refuse_busy(void) {
  model.irq_status |= IRQ_CFG_ERROR;
  return 1;
}

// While not idle the model page reaches only a STANDBY bank with no swap armed
static int page_writable(int64_t edge, int idle) {
  int active;
  int state[2];

  if (idle) {
    return 1;
  }
  if (arm_reads(edge)) {
    return 0;
  }
  bank_states(edge, &active, state);
  return state[model.bank_sel & 1] == BANK_STANDBY;
}

static int page_readable(int64_t edge, int idle) {
  int active;
  int state[2];

  if (idle) {
    return 1;
  }
  bank_states(edge, &active, state);
  return state[model.bank_sel & 1] == BANK_STANDBY;
}

static void busy_clear(int64_t edge) {
  int index;

  model.busy_from  = edge + 1;
  model.busy_edges = 0;
  for (index = 0; index < model.span_count; index++) {
    model.busy_edges += span_busy(&model.spans[index]);
  }
}

static int write_swap_ctrl(uint32_t data, int strb, int64_t edge) {
  int      armed = arm_reads(edge);
  uint32_t value = merge((uint32_t)armed, data, strb) & 1;
  int      active;
  int      state[2];

  if (value == (uint32_t)armed) {
    return 0;
  }
  if (value) {
    bank_states(edge, &active, state);
    if (state[!active] != BANK_STANDBY) {
      return refuse_busy();
    }
    model.armed       = 1;
    model.arm_from    = edge + 1;
    model.arm_until   = CMM_NEVER;
    model.arm_checked = edge;
    model.swap_time   = (((uint64_t)model.swap_hi << 32) | model.swap_lo) & CMM_TS_MASK;
    return 0;
  }

  // A disarm is too late once the swap edge is at or before the next edge
  swap_resolve(edge + 1);
  model.disarm_edge    = edge;
  model.disarm_meeting = 0;
  if (model.armed) {
    model.armed     = 0;
    model.arm_until = edge + 1;
    if (swap_search(edge + 2, edge + 2) == edge + 2) {
      model.disarm_meeting = 4;
    }
  } else if (model.swap_count && model.swaps[model.swap_count - 1].edge >= edge - 1) {
    model.disarm_meeting = (int)(model.swaps[model.swap_count - 1].edge - edge) + 2;
  }
  return 0;
}

static int write_global(int offset, uint32_t data, int strb, int64_t edge, int idle) {
  uint32_t value;

  switch (offset) {
    case REG_CTRL:
      value = merge(model.ctrl, data, strb) & 1;
      if (value) {
        if (!idle || model.latency < (uint32_t)latency_min() || !gates_ok()) {
          return 1;
        }
        if (!model.ctrl) {
          cmm_front_run_start(edge);
          cm_tof_run_start(edge);
          if (model.run_count == IDLE_HISTORY) {
            memmove(&model.run_on[0], &model.run_on[1], sizeof(int64_t) * (IDLE_HISTORY - 1));
            memmove(&model.run_off[0], &model.run_off[1], sizeof(int64_t) * (IDLE_HISTORY - 1));
            model.run_count--;
          }
          model.run_on[model.run_count]  = edge;
          model.run_off[model.run_count] = CMM_NEVER;
          model.run_count++;
        }
        idle_push(model.idle_breaks, &model.idle_break_count, edge);
      } else if (model.ctrl) {
        cmm_front_run_stop(edge);
        if (model.run_count) {
          model.run_off[model.run_count - 1] = edge;
        }
      }
      model.ctrl = value;
      return 0;

    case REG_LATENCY:
      if (!idle) {
        return refuse_busy();
      }
      value = merge(model.latency, data, strb) & 0xFFF;
      if (value < (uint32_t)latency_min()) {
        return 1;
      }
      model.latency = value;
      update_dead_times();
      return 0;

    case REG_MODEL:
      if (!page_writable(edge, idle)) {
        return refuse_busy();
      }
      value = merge(model.bank[model.bank_sel].trees, data, strb) & 0x7F;
      if (value < 1 || value > CMM_TREES) {
        return 1;
      }
      if (value > model.tree_max) {
        return refuse_busy();
      }
      model.bank[model.bank_sel].trees = value;
      return 0;

    case REG_BASE_SCORE:
    case REG_CLASSES:
    case REG_BASE_SCORE_1:
    case REG_BASE_SCORE_2:
    case REG_BASE_SCORE_3:
      if (!page_writable(edge, idle)) {
        return refuse_busy();
      }
      value = merge(cmm_class_read(model.bank_sel, offset), data, strb);
      if (cmm_class_write(model.bank_sel, offset, value)) {
        return refuse_busy();
      }
      return 0;

    case REG_TREE_MAX:
      if (!idle) {
        return refuse_busy();
      }
      value = merge(model.tree_max, data, strb) & 0x7F;
      if (value < 1 || value > CMM_TREES) {
        return 1;
      }
      if (value < model.bank[0].trees || value < model.bank[1].trees) {
        return refuse_busy();
      }
      model.tree_max = value;
      update_dead_times();
      return 0;

    case REG_BANK_SEL:
      model.bank_sel = merge(model.bank_sel, data, strb) & 1;
      return 0;

    case REG_SWAP_CTRL:
      return write_swap_ctrl(data, strb, edge);

    case REG_SWAP_LO:
    case REG_SWAP_HI:
      if (arm_reads(edge)) {
        return refuse_busy();
      }
      if (offset == REG_SWAP_LO) {
        model.swap_lo = merge(model.swap_lo, data, strb);
      } else {
        model.swap_hi = merge(model.swap_hi, data, strb) & 0xFFFF;
      }
      return 0;

    case REG_BANK_STATUS:
      return 1;

    case REG_SYNC_LO:
    case REG_SYNC_HI:
      if (model.sync_write_edge != edge) {
        model.sync_before = ((uint64_t)model.sync_hi << 32) | model.sync_lo;
        model.sync_write_edge = edge;
      }
      if (offset == REG_SYNC_LO) {
        model.sync_lo = merge(model.sync_lo, data, strb);
      } else {
        model.sync_hi = merge(model.sync_hi, data, strb) & 0xFFFF;
      }
      return 0;

    case REG_IRQ_STATUS:
      model.irq_status &= ~merge(0, data, strb);
      if (merge(0, data, strb) & IRQ_BANK_DRAINED) {
        model.drained_clear = edge;
      }
      if (merge(0, data, strb) & IRQ_MSR_DONE) {
        msr_irq_cleared(edge);
      }
      if ((merge(0, data, strb) & IRQ_GAIN_LIMIT) && cmm_gain_irq_clear(edge, model.edge)) {
        model.irq_status |= IRQ_GAIN_LIMIT;
      }
      return 0;

    case REG_IRQ_ENABLE:
      model.irq_enable = merge(model.irq_enable, data, strb) & IRQ_CAUSES;
      return 0;

    case REG_ENGINE_BUSY:
    case REG_ENGINE_CYCLES:
      busy_clear(edge);
      return 0;

    case REG_WAIT_MAX:
    case REG_FAB_DROP_EVENT:
    case REG_FAB_DROP_HIST:
      return 0;

    case REG_LATE_COUNT:
      route(edge);
      model.late_count = 0;
      return 0;

    case REG_FAB_DROP_WAVE:
      route(edge);
      model.fab_drop_wave = 0;
      return 0;

    case REG_HIST_DROPS:
      route(edge);
      model.hist_drops = 0;
      return 0;

    case REG_HIST_CTRL:
      route(edge);
      value = merge(model.hist_bank << 4, data, strb);
      if (((value >> 4) & 1) != model.hist_bank) {
        filter_race(edge, (value >> 4) & 1);
      }
      model.hist_bank = (value >> 4) & 1;
      if (value & 1) {
        memset(model.hist, 0, sizeof(model.hist));
        memset(model.hist_minus, 0, sizeof(model.hist_minus));
        memset(model.hist_plus, 0, sizeof(model.hist_plus));
        model.clear_until = edge + 1 + CMM_CLEAR_CYCLES;
        idle_push(model.idle_breaks, &model.idle_break_count, edge);
      }
      return 0;

    case REG_HIST_SCORE:
      route(edge);
      model.hist_score = merge(model.hist_score, data, strb) & 0x1FFFFFFF;
      return 0;

    case REG_HIST_ENERGY:
      route(edge);
      model.hist_energy = merge(model.hist_energy, data, strb) & 0x1F1FFFFF;
      return 0;

    default:
      return 1;
  }
}

static int write_ring(int ring, int offset, uint32_t data, int strb) {
  uint32_t value;

  switch (offset) {
    case RING_CTRL:
      value = merge(model.ring_ctrl[ring], data, strb) & 1;
      if (value && !model.ring_ctrl[ring] &&
          (model.ring_size[ring] < 64 || model.ring_rptr[ring] >= model.ring_size[ring])) {
        return 1;
      }
      if (value && wave_draining(ring)) {
        return 1;
      }
      model.ring_ctrl[ring] = value;
      return 0;

    case RING_BASE:
      if (model.ring_ctrl[ring]) {
        return 1;
      }
      model.ring_base[ring] = merge(model.ring_base[ring], data, strb) & ~7u;
      return 0;

    case RING_SIZE:
      if (model.ring_ctrl[ring]) {
        return 1;
      }
      model.ring_size[ring] = merge(model.ring_size[ring], data, strb) & ~7u;
      return 0;

    case RING_RPTR:
      value = merge(model.ring_rptr[ring], data, strb) & ~7u;
      if (value >= model.ring_size[ring]) {
        return 1;
      }
      model.ring_rptr[ring] = value;
      return 0;

    case RING_WMARK:
      model.ring_wmark[ring] = merge(model.ring_wmark[ring], data, strb);
      return 0;

    case RING_DROPS:
      return 0;

    default:
      return 1;
  }
}

static int channel_value_ok(int offset, uint32_t value) {
  switch (offset) {
    case CH_CTRL: {
      uint32_t lag = (value >> 8) & 0xF;
      return lag >= 1 && lag <= 8;
    }
    case CH_TRIGGER: {
      uint32_t threshold = value & 0x3FFF;
      uint32_t rearm     = (value >> 16) & 0x3FFF;
      return rearm >= 1 && rearm <= threshold;
    }
    case CH_GATE0: {
      uint32_t pre    = value & 0x1F;
      uint32_t shortl = (value >> 8) & 0xFF;
      uint32_t longl  = (value >> 16) & 0xFF;
      uint32_t window = (value >> 24) & 0x1F;
      return pre <= 16 && shortl >= 1 && longl >= 1 && window >= 1 && window <= 16;
    }
    case CH_GATE1:
      return ((value >> 24) & 0xFF) >= 1;
    default:
      return 1;
  }
}

static int write_channel(int ch, int offset, uint32_t data, int strb, int64_t edge, int idle) {
  static const uint32_t masks[11] = {
    0x00000FF3, 0x3FFF3FFF, 0x3FFF3FFF, 0x00003FFF, 0x0FFF0FFF, 0,
    0x1FFFFF1F, 0xFF07FFFF, 0x001FFFFF, 0x0000FFFF, 0x00FFFFFF
  };
  uint32_t value;

  switch (offset) {
    case CH_DEAD_TIME_EFF:
      return 1;

    case CH_SINKS:
      route(edge);
      model.chan_sinks[ch] = merge(model.chan_sinks[ch], data, strb) & 0x00FF0FFF;
      return 0;

    case CH_TRIGGERS:
      cmm_front.chan[ch].triggers = 0;
      return 0;

    case CH_LOSSES:
      cmm_front.chan[ch].losses = 0;
      return 0;

    case CH_OVERRUNS:
      cmm_front.chan[ch].overruns = 0;
      return 0;

    case CH_UNDERRUNS:
      cmm_front.chan[ch].underruns = 0;
      return 0;

    case CH_SCORE_THRESHOLD:
      if (!page_writable(edge, idle)) {
        return refuse_busy();
      }
      model.bank[model.bank_sel].threshold[ch] =
          merge(model.bank[model.bank_sel].threshold[ch], data, strb) & 0xFFFFFF;
      return 0;

    default:
      break;
  }

  if (!idle) {
    return refuse_busy();
  }
  value = merge(model.chan_reg[ch][offset / 4], data, strb) & masks[offset / 4];
  if (!channel_value_ok(offset, value)) {
    return 1;
  }
  model.chan_reg[ch][offset / 4] = value;
  decode_channel(ch);
  update_dead_times();
  if (offset == CH_ENERGY) {
    cmm_gain_base(ch, (int)(value & 0xFFFF), edge);
  }
  return 0;
}

static int write_model_window(int offset, uint32_t data, int strb, int64_t edge, int idle) {
  bank_t *bank = &model.bank[model.bank_sel & 1];
  int     tree = offset >> 9;
  int     word = offset & 0x1FF;

  if (word >= 4 * CMM_NODES && (word < 0x100 || word >= 0x100 + 4 * CMM_LEAF_PAIRS)) {
    return 1;
  }
  if (!page_writable(edge, idle)) {
    return refuse_busy();
  }
  if ((strb & 0xF) != 0xF) {
    return 1;
  }
  if (word < 0x100) {
    bank->node[tree][word >> 2]       = data & 0x1FFFFFF;
    bank->node_known[tree][word >> 2] = 1;
  } else {
    bank->leaf[tree][(word - 0x100) >> 2]       = data;
    bank->leaf_known[tree][(word - 0x100) >> 2] = 1;
  }
  return 0;
}

int cm_model_apb_write(int addr, uint32_t data, int strb, int64_t edge, int idle) {
  transfer_t transfer = transfer_take(edge);

  addr &= 0xFFFF;
  msr_irq_sync();
  if (idle) {
    idle_push(model.idle_seen, &model.idle_seen_count, edge);
  }
  if (addr & 3) {
    return 1;
  }
  if (addr >= 0x8000) {
    return write_model_window(addr - 0x8000, data, strb, edge, idle);
  }
  if (addr >= 0x4000) {
    return 1;
  }
  if (addr >= 0x0400 && addr < 0x0800) {
    return write_channel((addr - 0x0400) >> 6, addr & 0x3F, data, strb, edge, idle);
  }
  if (addr >= 0x0100 && addr < 0x0180) {
    return write_ring((addr - 0x0100) >> 6, addr & 0x3F, data, strb);
  }
  if (addr >= GAIN_REG_FIRST && addr < GAIN_REG_END) {
    return gain_write(addr, data, strb, edge, idle);
  }
  if (addr >= MSR_REG_FIRST && addr < MSR_REG_END) {
    return msr_write(addr, data, strb, edge, &transfer);
  }
  if (addr >= TOF_REG_FIRST && addr < TOF_REG_END) {
    return tof_write(addr, data, strb, edge, &transfer);
  }
  if (addr < 0x0100) {
    return write_global(addr, data, strb, edge, idle);
  }
  return 1;
}

// ============================================================================
// APB reads
// ============================================================================
static int mapped(int addr) {
  int offset;

  if (addr & 3) {
    return 0;
  }
  if (addr >= 0x8000) {
    offset = (addr - 0x8000) & 0x1FF;
    return offset < 4 * CMM_NODES || (offset >= 0x100 && offset < 0x100 + 4 * CMM_LEAF_PAIRS);
  }
  if (addr >= 0x4000) {
    return 1;
  }
  if (addr >= 0x0400 && addr < 0x0800) {
    return 1;
  }
  if (addr >= 0x0100 && addr < 0x0180) {
    return (addr & 0x3F) <= RING_DROPS;
  }
  if (addr >= MSR_WINDOW_FIRST && addr < MSR_WINDOW_END) {
    return 1;
  }
  if (addr >= GAIN_REG_FIRST && addr < GAIN_REG_END) {
    return cmm_gain_mapped(addr);
  }
  if (addr >= MSR_REG_FIRST && addr < MSR_REG_END) {
    return 1;
  }
  if (addr >= TOF_WINDOW_FIRST && addr < TOF_WINDOW_END) {
    return 1;
  }
  if (addr >= TOF_REG_FIRST && addr < TOF_REG_END) {
    return cm_tof_mapped(addr);
  }
  return addr <= REG_BASE_SCORE_3;
}

int cm_model_apb_read_error(int addr, int idle) {
  addr &= 0xFFFF;
  if (!mapped(addr)) {
    return 1;
  }
  return addr >= 0x8000 && !page_readable(model.edge + 1, idle);
}

// Registers that change with the swap pipeline, as seen at `edge`
static uint32_t swap_register(int offset, int64_t edge, int *known) {
  int      active;
  int      state[2];
  uint32_t value = 0;

  *known = 1;
  if (offset == REG_SWAP_CTRL) {
    return (uint32_t)arm_reads(edge);
  }
  *known = bank_states(edge, &active, state);
  value  = (uint32_t)active | ((uint32_t)state[0] << 4) | ((uint32_t)state[1] << 6);
  return value;
}

// The value is known when it is the same at every edge the transfer can
// sample
static int swap_register_read(int offset, const transfer_t *transfer, uint32_t *data) {
  return cm_model_swap_read(offset, transfer->setup, model.edge + 1, data);
}

static int read_global(int offset, const transfer_t *transfer, uint32_t *data) {
  switch (offset) {
    case REG_ID:            *data = 0x43505344; return 1;
    case REG_VERSION:       *data = 0x00060000; return 1;
    case REG_CTRL:          *data = model.ctrl; return 1;
    case REG_LATENCY:       *data = model.latency; return 1;
    case REG_LATENCY_MIN:   *data = (uint32_t)latency_min(); return 1;
    case REG_MODEL:         *data = model.bank[model.bank_sel].trees; return 1;
    case REG_BASE_SCORE:
    case REG_CLASSES:
    case REG_BASE_SCORE_1:
    case REG_BASE_SCORE_2:
    case REG_BASE_SCORE_3:  *data = cmm_class_read(model.bank_sel, offset); return 1;
    case REG_TREE_MAX:      *data = model.tree_max; return 1;
    case REG_BANK_SEL:      *data = model.bank_sel; return 1;
    case REG_SWAP_LO:       *data = model.swap_lo; return 1;
    case REG_SWAP_HI:       *data = model.swap_hi; return 1;
    case REG_SWAP_CTRL:
    case REG_BANK_STATUS:   return swap_register_read(offset, transfer, data);
    case REG_SYNC_LO:       *data = model.sync_lo; return 1;
    case REG_SYNC_HI:       *data = model.sync_hi; return 1;
    case REG_IRQ_ENABLE:    *data = model.irq_enable; return 1;
    case REG_LATE_COUNT:    *data = model.late_count; return 1;
    case REG_HIST_SCORE:    *data = model.hist_score; return 1;
    case REG_HIST_ENERGY:   *data = model.hist_energy; return 1;
    default:                *data = 0; return 0;
  }
}

static int read_ring(int ring, int offset, uint32_t *data) {
  switch (offset) {
    case RING_CTRL:  *data = model.ring_ctrl[ring]; return 1;
    case RING_BASE:  *data = model.ring_base[ring]; return 1;
    case RING_SIZE:  *data = model.ring_size[ring]; return 1;
    case RING_RPTR:  *data = model.ring_rptr[ring]; return 1;
    case RING_WMARK: *data = model.ring_wmark[ring]; return 1;
    default:         *data = 0; return 0;
  }
}

static int read_channel(int ch, int offset, uint32_t *data) {
  const cmm_channel_t *chan = &cmm_front.chan[ch];

  switch (offset) {
    case CH_DEAD_TIME_EFF: *data = (uint32_t)cmm_front.cfg[ch].dead_time_eff; return 1;
    case CH_SINKS:         *data = model.chan_sinks[ch]; return 1;
    case CH_TRIGGERS:      *data = chan->triggers; return 1;
    case CH_LOSSES:        *data = chan->losses; return 1;
    case CH_OVERRUNS:      *data = chan->overruns; return 1;
    case CH_UNDERRUNS:     *data = chan->underruns; return 1;
    case CH_SCORE_THRESHOLD:
      *data = model.bank[model.bank_sel].threshold[ch];
      return 1;
    default:               *data = model.chan_reg[ch][offset / 4]; return 1;
  }
}

// Completion edge of a read given now: the edge after the last one that the
// unit behind the address was given
static int64_t read_done(int addr) {
  if ((addr >= TOF_WINDOW_FIRST && addr < TOF_WINDOW_END) ||
      (addr >= TOF_REG_FIRST && addr < TOF_REG_END)) {
    return cm_tof_last_edge() + 1;
  }
  if (((addr >= MSR_WINDOW_FIRST && addr < MSR_WINDOW_END) ||
       (addr >= MSR_REG_FIRST && addr < MSR_REG_END)) && cm_msr_last_edge() >= 0) {
    return cm_msr_last_edge() + 1;
  }
  return model.edge + 1;
}

int cm_model_apb_read(int addr, uint32_t *data) {
  transfer_t transfer;

  addr &= 0xFFFF;
  transfer = transfer_take(read_done(addr));
  *data    = 0;
  msr_irq_sync();
  if (!mapped(addr)) {
    return 0;
  }
  if (addr >= 0x8000) {
    const bank_t *bank = &model.bank[model.bank_sel & 1];
    int           tree = (addr - 0x8000) >> 9;
    int           word = (addr - 0x8000) & 0x1FF;
    if (word < 0x100) {
      *data = bank->node[tree][word >> 2];
      return bank->node_known[tree][word >> 2];
    }
    *data = bank->leaf[tree][(word - 0x100) >> 2];
    return bank->leaf_known[tree][(word - 0x100) >> 2];
  }
  if (addr >= 0x4000) {
    *data = model.hist[(addr - 0x4000) >> 2];
    return quiescent();
  }
  if (addr >= TOF_WINDOW_FIRST && addr < TOF_WINDOW_END) {
    return tof_window_read(addr, &transfer, data);
  }
  if (addr >= MSR_WINDOW_FIRST && addr < MSR_WINDOW_END) {
    return msr_window_read(addr, &transfer, data);
  }
  if (addr >= 0x0400 && addr < 0x0800) {
    return read_channel((addr - 0x0400) >> 6, addr & 0x3F, data);
  }
  if (addr >= TOF_REG_FIRST) {
    return tof_register_read(addr, &transfer, data);
  }
  if (addr >= MSR_REG_FIRST) {
    return msr_register_read(addr, &transfer, data);
  }
  if (addr >= GAIN_REG_FIRST) {
    return cmm_gain_read(addr, model.edge + 1, data);
  }
  if (addr >= 0x0100) {
    return read_ring((addr - 0x0100) >> 6, addr & 0x3F, data);
  }
  return read_global(addr, &transfer, data);
}

// ============================================================================
// Stimulus
// ============================================================================
void cm_model_sample(int ch, int64_t edge, int code) {
  cmm_front_sample(ch, edge, code);
}

void cm_model_sync(int64_t edge) {
  uint64_t value = ((uint64_t)model.sync_hi << 32) | model.sync_lo;

  // A register write completing at this edge is not yet seen by the load
  if (model.sync_write_edge == edge) {
    value = model.sync_before;
  }
  cmm_front_sync_load(edge + CMM_SYNC_DELAY, value);
}

void cm_model_advance(int64_t edge) {
  // A slot at edge + 1 takes only inputs up to edge, and no pulse still
  // unseen can hold before edge + 106, so issues up to edge + 104 are final.
  cmm_front_slots(edge + 1);
  model.horizon = edge + 104;
  cmm_gain_now(edge);
  schedule(model.horizon);
  route(edge);
  wave_advance();
  tof_feed(edge);
  msr_irq_sync();
  model.edge = edge;
}

// ============================================================================
// Expected results
// ============================================================================
int cm_model_next_strobe(int *ch, int *class_id, int64_t *edge) {
  const strobe_t *top;
  int             shortest = cmm_bank_trees(0) < cmm_bank_trees(1) ? cmm_bank_trees(0)
                                                                    : cmm_bank_trees(1);

  if (!model.strobes.count) {
    return 0;
  }
  top = &model.strobes.items[0];
  if (top->edge > model.horizon + shortest - 1 + CMM_ENGINE_DEPTH + CMM_RELEASE_SETUP) {
    return 0;
  }
  *ch       = top->channel;
  *class_id = top->class_id;
  *edge     = top->edge;
  heap_pop(&model.strobes);
  return 1;
}

int cm_model_next_record(uint32_t *words, int64_t *edge_hold, int64_t *edge_issue) {
  const record_t *record = queue_front(&model.records);

  if (!record) {
    return 0;
  }
  memcpy(words, record->words, sizeof(record->words));
  *edge_hold  = record->hold;
  *edge_issue = record->issue;
  queue_pop(&model.records);
  return 1;
}

int cm_model_next_event(uint32_t *words) {
  const record_t *record = queue_front(&model.events);

  if (!record) {
    return 0;
  }
  memcpy(words, record->words, sizeof(record->words));
  queue_pop(&model.events);
  return 1;
}

int64_t cm_model_last_decide(void) {
  return model.last_decide;
}

int cm_model_strobe_fine(int ch, int64_t edge, int *fine) {
  int index;

  *fine = 0;
  if (ch < 0 || ch >= CMM_CHANNELS) {
    return 0;
  }
  for (index = 0; index < FINE_HISTORY && index < model.fine_count[ch]; index++) {
    const fine_entry_t *entry = &model.fines[ch][index];
    if (entry->edge == edge) {
      *fine = entry->fine;
      return 1;
    }
  }
  return 0;
}

uint32_t cm_model_hist_bin(int bin) {
  return bin >= 0 && bin < CMM_HIST_BINS ? model.hist[bin] : 0;
}

int cm_model_hist_race(int bin, int *fewer, int *more) {
  *fewer = 0;
  *more  = 0;
  if (bin < 0 || bin >= CMM_HIST_BINS) {
    return 0;
  }
  *fewer = model.hist_minus[bin];
  *more  = model.hist_plus[bin];
  return *fewer + *more;
}

void cm_model_hist_preset(int bin, uint32_t count) {
  if (bin < 0 || bin >= CMM_HIST_BINS) {
    return;
  }
  route(model.edge);
  model.hist[bin] = count & 0xFFFFFFu;
}

uint32_t cm_model_counter(int ch, int which) {
  const cmm_channel_t *chan;

  if (ch < 0 || ch >= CMM_CHANNELS) {
    return 0;
  }
  chan = &cmm_front.chan[ch];
  switch (which) {
    case 0:  return chan->triggers;
    case 1:  return chan->losses;
    case 2:  return chan->overruns;
    case 3:  return chan->underruns;
    case 4:  return chan->crossings_before;
    case 5:  return chan->crossings_after;
    default: return 0;
  }
}

// ============================================================================
// Model banks
// ============================================================================
int cm_model_active_bank(void) {
  return bank_of(model.edge + 1);
}

int cm_model_pulse_bank(int64_t port_edge) {
  return bank_of(port_edge);
}

int cm_model_swap_count(void) {
  swap_resolve(model.edge + 1);
  return model.swaps_dropped + model.swap_count;
}

int64_t cm_model_swap_edge(int index) {
  int kept = index - model.swaps_dropped;

  swap_resolve(model.edge + 1);
  return kept >= 0 && kept < model.swap_count ? model.swaps[kept].edge : -1;
}

int cm_model_swap_read(int addr, int64_t first, int64_t last, uint32_t *data) {
  int64_t edge;
  int     known = 1;

  addr &= 0xFFFF;
  if (addr != REG_SWAP_CTRL && addr != REG_BANK_STATUS) {
    *data = 0;
    return 0;
  }
  *data = swap_register(addr, last, &known);
  for (edge = first; edge < last && known; edge++) {
    int      each;
    uint32_t value = swap_register(addr, edge, &each);
    known = each && value == *data;
  }
  return known;
}

int cm_model_drained(int64_t first, int64_t last) {
  int     result = drained_cause(last);
  int64_t edge;

  for (edge = first; edge < last && result >= 0; edge++) {
    if (drained_cause(edge) != result) {
      result = -1;
    }
  }
  return result;
}

int64_t cm_model_trigger_edge(int ch) {
  const cmm_channel_t *chan;

  if (ch < 0 || ch >= CMM_CHANNELS) {
    return -1;
  }
  chan = &cmm_front.chan[ch];
  return chan->triggers ? chan->open_port : -1;
}

int cm_model_drain_end(int index, int64_t *first, int64_t *last) {
  int kept = index - model.swaps_dropped;

  swap_resolve(model.edge + 1);
  if (kept < 0 || kept >= model.swap_count) {
    *first = -1;
    *last  = -1;
    return 0;
  }
  drain_bounds(&model.swaps[kept], first, last);
  if (*last < model.swaps[kept].edge + model.swaps[kept].latency + SWAP_DELAY) {
    return 2;
  }
  return *first == *last ? 1 : 0;
}

int cm_model_last_disarm(int64_t *edge) {
  *edge = model.disarm_edge;
  return model.disarm_meeting;
}

void cm_model_idle(int64_t edge) {
  idle_push(model.idle_seen, &model.idle_seen_count, edge);
}

uint32_t cm_model_engine_busy(void) {
  return (uint32_t)model.busy_edges;
}

void cm_model_ratio_log(const char *path) {
  if (ratio_log) {
    fclose(ratio_log);
    ratio_log = NULL;
  }
  if (path && path[0]) {
    ratio_log = fopen(path, "a");
    if (!ratio_log) {
      fprintf(stderr, "cm_model: cannot open ratio log %s\n", path);
    }
  }
}

// ============================================================================
// Waveform sink
// ============================================================================
#define WAVE_LOG       8192
#define WAVE_WORDS_MAX 66

typedef struct {
  int      channel;
  int64_t  start;
  int      length;
  int64_t  decide;
  int64_t  gate;
  uint64_t header[2];
} wave_request_t;

typedef struct {
  int      count;
  int64_t  decide;
  int64_t  gate;
  uint64_t words[WAVE_WORDS_MAX];
} wave_entry_t;

typedef struct {
  void  *items;
  size_t item_size;
  size_t head;
  size_t count;
  size_t capacity;
} wave_fifo_t;

typedef struct {
  // Slot samples of the current run, per channel, as taken
  int64_t  run_start;
  int      seeded[CMM_CHANNELS];
  int64_t  seed_slot[CMM_CHANNELS];
  int64_t  copied[CMM_CHANNELS];
  uint16_t log[CMM_CHANNELS][WAVE_LOG];

  wave_fifo_t requests;
  wave_fifo_t entries;
  int         draining[2];
  int64_t     last_decide;
  int64_t     last_gate;

  uint32_t requested;
  uint32_t unfinished;
  uint32_t built;
} wave_t;

static wave_t wave;

static void *wave_fifo_at(wave_fifo_t *fifo, size_t index) {
  return (char *)fifo->items + ((fifo->head + index) % fifo->capacity) * fifo->item_size;
}

static void wave_fifo_push(wave_fifo_t *fifo, const void *item) {
  if (fifo->count == fifo->capacity) {
    size_t capacity = fifo->capacity ? 2 * fifo->capacity : 64;
    char  *items    = (char *)malloc(capacity * fifo->item_size);
    size_t index;
    for (index = 0; index < fifo->count; index++) {
      memcpy(items + index * fifo->item_size, wave_fifo_at(fifo, index), fifo->item_size);
    }
    free(fifo->items);
    fifo->items    = items;
    fifo->capacity = capacity;
    fifo->head     = 0;
  }
  fifo->count++;
  memcpy(wave_fifo_at(fifo, fifo->count - 1), item, fifo->item_size);
}

static void wave_fifo_pop(wave_fifo_t *fifo) {
  if (fifo->count) {
    fifo->head = (fifo->head + 1) % fifo->capacity;
    fifo->count--;
  }
}

static void wave_reset(void) {
  free(wave.requests.items);
  free(wave.entries.items);
  memset(&wave, 0, sizeof(wave));
  wave.requests.item_size = sizeof(wave_request_t);
  wave.entries.item_size  = sizeof(wave_entry_t);
  wave.run_start          = CMM_NEVER;
}

// The header reuses the event record's fields, with N in place of the stamp
// and the model class kept in bits 62:61
static void wave_request(const record_t *record, int length) {
  wave_request_t   request;
  const cmm_cfg_t *cfg = &cmm_front.cfg[record->channel];
  int              ch  = record->channel;
  uint64_t         word0 = ((uint64_t)record->words[1] << 32) | record->words[0];
  uint64_t         word1 = ((uint64_t)record->words[3] << 32) | record->words[2];
  uint64_t         word4 = ((uint64_t)record->words[9] << 32) | record->words[8];
  uint64_t         flags = (word4 >> 21) & 0x1FF;

  memset(&request, 0, sizeof(request));
  request.channel   = ch;
  request.length    = length;
  request.decide    = record->decide;
  request.start     = (record->slot - wave.seed_slot[ch]) / 2 - cfg->pre;
  request.header[0] = (word0 & 0x6000FFFFFFFFFFFFull) | ((uint64_t)length << 48);
  request.header[1] = (word1 & 0x000FFFFFFFFFFFFFull) | (flags << 52);
  request.gate      = wave.seed_slot[ch] + 2 * request.start;
  if (!wave.seeded[ch]) {
    fprintf(stderr, "cm_model: capture request on channel %d before its first sample\n", ch);
    return;
  }
  wave.requested++;
  if (wave.seed_slot[ch] + 2 * (request.start + length - 1) > record->decide) {
    wave.unfinished++;
  }
  wave_fifo_push(&wave.requests, &request);
}

// Copies the samples the front end took since the last call, then builds
// every entry whose window is complete, in request order
static void wave_advance(void) {
  int ch;

  if (cmm_front.run_start != wave.run_start) {
    wave.run_start = cmm_front.run_start;
    memset(wave.seeded, 0, sizeof(wave.seeded));
    memset(wave.copied, 0, sizeof(wave.copied));
  }

  for (ch = 0; ch < CMM_CHANNELS; ch++) {
    const cmm_channel_t *chan     = &cmm_front.chan[ch];
    int                  polarity = cmm_front.cfg[ch].polarity;
    if (!chan->active) {
      continue;
    }
    if (!wave.seeded[ch]) {
      wave.seeded[ch]    = 1;
      wave.seed_slot[ch] = chan->next_slot - 2 * chan->n;
    }
    if (chan->n - wave.copied[ch] > CMM_HISTORY) {
      fprintf(stderr, "cm_model: capture log of channel %d fell behind\n", ch);
      wave.copied[ch] = chan->n - CMM_HISTORY;
    }
    for (; wave.copied[ch] < chan->n; wave.copied[ch]++) {
      const cmm_sample_t *sample = &chan->history[wave.copied[ch] & (CMM_HISTORY - 1)];
      int                 code   = polarity ? 16383 - sample->s : sample->s;
      wave.log[ch][wave.copied[ch] & (WAVE_LOG - 1)] =
          (uint16_t)((code & 0x3FFF) | (sample->saturated << 14) | (sample->repeated << 15));
    }
  }

  while (wave.requests.count) {
    const wave_request_t *request = (const wave_request_t *)wave_fifo_at(&wave.requests, 0);
    wave_entry_t          entry;
    int                   index;
    if (wave.copied[request->channel] < request->start + request->length) {
      break;
    }
    memset(&entry, 0, sizeof(entry));
    entry.count    = 2 + (request->length + 3) / 4;
    entry.decide   = request->decide;
    entry.gate     = request->gate;
    entry.words[0] = request->header[0];
    entry.words[1] = request->header[1];
    for (index = 0; index < request->length; index++) {
      int64_t  m    = request->start + index;
      uint64_t lane = wave.log[request->channel][m & (WAVE_LOG - 1)];
      if (m < 0 || wave.copied[request->channel] - m > WAVE_LOG) {
        fprintf(stderr, "cm_model: capture sample %lld of channel %d not in the log\n",
                (long long)m, request->channel);
      }
      entry.words[2 + index / 4] |= lane << (16 * (index % 4));
    }
    wave_fifo_push(&wave.entries, &entry);
    wave.built++;
    wave_fifo_pop(&wave.requests);
  }
}

static int wave_draining(int ring) {
  return ring >= 0 && ring < 2 && wave.draining[ring];
}

int cm_model_next_wave(uint32_t *words, int *count) {
  const wave_entry_t *entry;
  int                 index;

  if (!wave.entries.count) {
    *count = 0;
    return 0;
  }
  entry  = (const wave_entry_t *)wave_fifo_at(&wave.entries, 0);
  *count = entry->count;
  for (index = 0; index < WAVE_WORDS_MAX; index++) {
    words[2 * index]     = (uint32_t)entry->words[index];
    words[2 * index + 1] = (uint32_t)(entry->words[index] >> 32);
  }
  wave.last_decide = entry->decide;
  wave.last_gate   = entry->gate;
  wave_fifo_pop(&wave.entries);
  return 1;
}

uint32_t cm_model_wave_count(int which) {
  switch (which) {
    case 0:  return wave.requested;
    case 1:  return wave.unfinished;
    case 2:  return wave.built;
    case 3:  return (uint32_t)wave.requests.count;
    default: return 0;
  }
}

void cm_model_ring_draining(int ring, int draining) {
  if (ring >= 0 && ring < 2) {
    wave.draining[ring] = draining != 0;
  }
}

void cm_model_wave_times(int64_t *decide, int64_t *gate) {
  *decide = wave.last_decide;
  *gate   = wave.last_gate;
}
