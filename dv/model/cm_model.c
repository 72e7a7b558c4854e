// ============================================================================
// cm_model.c : registers, tree engine, release and record sinks
// ============================================================================

#include <stdlib.h>
#include <string.h>

#include "cm_model.h"
#include "cm_model_int.h"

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
  int32_t  score;
  int32_t  energy;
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
} strobe_t;

typedef struct {
  strobe_t *items;
  size_t    count;
  size_t    capacity;
} heap_t;

// ============================================================================
// Model state
// ============================================================================
typedef struct {
  // Global registers
  uint32_t ctrl;
  uint32_t latency;
  uint32_t model;
  uint32_t base_score;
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

  // Ring registers
  uint32_t ring_ctrl[2];
  uint32_t ring_base[2];
  uint32_t ring_size[2];
  uint32_t ring_rptr[2];
  uint32_t ring_wmark[2];

  // Channel registers, indexed by offset / 4
  uint32_t chan_reg[CMM_CHANNELS][11];
  uint32_t chan_sinks[CMM_CHANNELS];

  // Model window
  uint32_t node[CMM_TREES][CMM_NODES];
  uint32_t leaf[CMM_TREES][CMM_LEAF_PAIRS];
  uint8_t  node_known[CMM_TREES][CMM_NODES];
  uint8_t  leaf_known[CMM_TREES][CMM_LEAF_PAIRS];

  // Engine and release
  int64_t  edge;
  int64_t  horizon;
  int64_t  engine_free;
  int      last_channel;
  int64_t  last_decide;
  queue_t  records;
  queue_t  events;
  queue_t  routing;
  heap_t   strobes;

  // Histogram
  uint32_t hist[CMM_HIST_BINS];
  int64_t  clear_until;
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
  REG_BASE_SCORE     = 0x01C,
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
  REG_HIST_DROPS     = 0x060
};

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
#define IRQ_CAUSES    0x1FFFu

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
static int tree_count(void) {
  return (int)(model.model & 0x7F);
}

static int engine_wait_max(void) {
  int trees = tree_count();
  return 15 * trees + (trees - 1 > 1 ? trees - 1 : 1);
}

static int latency_min(void) {
  int trees = tree_count();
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

  value = reg[CH_SCORE_THRESHOLD / 4] & 0xFFFFFF;
  cfg->score_threshold = (int32_t)(value << 8) >> 8;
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

static int32_t tree_score(const int *features) {
  int32_t score = (int16_t)(model.base_score & 0xFFFF);
  int     trees = tree_count();
  int     tree;

  for (tree = 0; tree < trees; tree++) {
    int path = 0;
    int level;
    int branch = 0;
    for (level = 0; level < 6; level++) {
      branch = node_branch(model.node[tree][(1 << level) - 1 + path], features);
      if (level < 5) {
        path = 2 * path + branch;
      }
    }
    score += (int16_t)((model.leaf[tree][path] >> (branch ? 16 : 0)) & 0xFFFF);
  }
  return score;
}

static int classify(const int *features, int32_t score, int ch) {
  if (features[7] & 1) {
    return CMM_SATURATED;
  }
  if (features[7] & 2) {
    return CMM_PILEUP;
  }
  return score >= cmm_front.cfg[ch].score_threshold ? CMM_NEUTRON : CMM_GAMMA;
}

// ============================================================================
// Engine
// ============================================================================
static void pack_record(record_t *record, const cmm_pulse_t *pulse) {
  const uint64_t mask21 = (1u << 21) - 1;
  uint64_t word[5];
  int index;

  word[0] = (uint64_t)(pulse->channel & 0xF) | ((uint64_t)(record->class_id & 3) << 4) |
            ((uint64_t)pulse->seq << 8) | ((uint64_t)((uint32_t)record->score & 0xFFFFFF) << 24) |
            ((uint64_t)(pulse->stamp & 0x1FFF) << 48);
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

static void issue(const cmm_pulse_t *pulse, int64_t edge) {
  record_t record;
  int      features[CMM_FEATURES];
  int64_t  distance;
  int      index;

  for (index = 0; index < CMM_FEATURES; index++) {
    features[index] = pulse->features[index];
  }
  memset(&record, 0, sizeof(record));
  record.channel  = pulse->channel;
  record.slot     = pulse->slot_edge;
  record.hold     = pulse->hold_edge;
  record.issue    = edge;
  record.decide   = edge + tree_count() - 1 + CMM_ENGINE_DEPTH;
  record.score    = tree_score(features);
  record.class_id = classify(features, record.score, pulse->channel);
  record.energy   = pulse->features[6];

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
    strobe_t strobe;
    strobe.edge     = record.release;
    strobe.channel  = record.channel;
    strobe.class_id = record.class_id;
    heap_push(&model.strobes, &strobe);
  }
  model.last_decide = record.decide;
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
      issue(&pulse, edge);
    }
    model.engine_free  = edge + tree_count();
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
    if (sinks & 1) {
      queue_push(&model.events, record);
    }
    if (sinks & 2) {
      wave_request(record, (int)((model.chan_sinks[record->channel] >> 16) & 0xFF) + 1);
    }
    if (sinks & 4) {
      if (record->decide < model.clear_until) {
        model.hist_drops++;
      } else {
        int bin = hist_index(record->score, record->energy);
        if (model.hist[bin] < 0xFFFFFFu) {
          model.hist[bin]++;
        }
      }
    }
    queue_pop(&model.routing);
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
  free(model.strobes.items);
  memset(&model, 0, sizeof(model));
  cmm_front_reset();
  wave_reset();
  if (ratio_log) {
    fflush(ratio_log);
  }

  model.latency         = 1024;
  model.model           = 1;
  model.sync_write_edge = -1;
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
        }
      } else if (model.ctrl) {
        cmm_front_run_stop(edge);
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
      if (!idle) {
        return refuse_busy();
      }
      value = merge(model.model, data, strb) & 0x7F;
      if (value < 1 || value > CMM_TREES) {
        return 1;
      }
      model.model = value;
      update_dead_times();
      return 0;

    case REG_BASE_SCORE:
      if (!idle) {
        return refuse_busy();
      }
      model.base_score = merge(model.base_score, data, strb) & 0xFFFF;
      return 0;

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
      return 0;

    case REG_IRQ_ENABLE:
      model.irq_enable = merge(model.irq_enable, data, strb) & IRQ_CAUSES;
      return 0;

    case REG_ENGINE_BUSY:
    case REG_ENGINE_CYCLES:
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
      if (merge(0, data, strb) & 1) {
        route(edge);
        memset(model.hist, 0, sizeof(model.hist));
        model.clear_until = edge + 1 + CMM_CLEAR_CYCLES;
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
  return 0;
}

static int write_model_window(int offset, uint32_t data, int strb, int idle) {
  int tree = offset >> 9;
  int word = offset & 0x1FF;

  if (word >= 4 * CMM_NODES && (word < 0x100 || word >= 0x100 + 4 * CMM_LEAF_PAIRS)) {
    return 1;
  }
  if (!idle) {
    return refuse_busy();
  }
  if ((strb & 0xF) != 0xF) {
    return 1;
  }
  if (word < 0x100) {
    model.node[tree][word >> 2]       = data & 0x1FFFFFF;
    model.node_known[tree][word >> 2] = 1;
  } else {
    model.leaf[tree][(word - 0x100) >> 2]       = data;
    model.leaf_known[tree][(word - 0x100) >> 2] = 1;
  }
  return 0;
}

int cm_model_apb_write(int addr, uint32_t data, int strb, int64_t edge, int idle) {
  addr &= 0xFFFF;
  if (addr & 3) {
    return 1;
  }
  if (addr >= 0x8000) {
    return write_model_window(addr - 0x8000, data, strb, idle);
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
  return addr <= REG_HIST_DROPS;
}

int cm_model_apb_read_error(int addr, int idle) {
  addr &= 0xFFFF;
  if (!mapped(addr)) {
    return 1;
  }
  return addr >= 0x8000 && !idle;
}

static int read_global(int offset, uint32_t *data) {
  switch (offset) {
    case REG_ID:            *data = 0x43505344; return 1;
    case REG_VERSION:       *data = 0x00010000; return 1;
    case REG_CTRL:          *data = model.ctrl; return 1;
    case REG_LATENCY:       *data = model.latency; return 1;
    case REG_LATENCY_MIN:   *data = (uint32_t)latency_min(); return 1;
    case REG_MODEL:         *data = model.model; return 1;
    case REG_BASE_SCORE:    *data = model.base_score; return 1;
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
    default:               *data = model.chan_reg[ch][offset / 4]; return 1;
  }
}

int cm_model_apb_read(int addr, uint32_t *data) {
  addr &= 0xFFFF;
  *data = 0;
  if (!mapped(addr)) {
    return 0;
  }
  if (addr >= 0x8000) {
    int tree = (addr - 0x8000) >> 9;
    int word = (addr - 0x8000) & 0x1FF;
    if (word < 0x100) {
      *data = model.node[tree][word >> 2];
      return model.node_known[tree][word >> 2];
    }
    *data = model.leaf[tree][(word - 0x100) >> 2];
    return model.leaf_known[tree][(word - 0x100) >> 2];
  }
  if (addr >= 0x4000) {
    *data = model.hist[(addr - 0x4000) >> 2];
    return quiescent();
  }
  if (addr >= 0x0400) {
    return read_channel((addr - 0x0400) >> 6, addr & 0x3F, data);
  }
  if (addr >= 0x0100) {
    return read_ring((addr - 0x0100) >> 6, addr & 0x3F, data);
  }
  return read_global(addr, data);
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
  schedule(model.horizon);
  route(edge);
  wave_advance();
  model.edge = edge;
}

// ============================================================================
// Expected results
// ============================================================================
int cm_model_next_strobe(int *ch, int *class_id, int64_t *edge) {
  const strobe_t *top;

  if (!model.strobes.count) {
    return 0;
  }
  top = &model.strobes.items[0];
  if (top->edge > model.horizon + tree_count() - 1 + CMM_ENGINE_DEPTH + CMM_RELEASE_SETUP) {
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

uint32_t cm_model_hist_bin(int bin) {
  return bin >= 0 && bin < CMM_HIST_BINS ? model.hist[bin] : 0;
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
// Tree evaluation
// ============================================================================
int cm_model_eval(const int *features, int ch, int *score) {
  int32_t value = tree_score(features);

  if (ch < 0 || ch >= CMM_CHANNELS) {
    ch = 0;
  }
  *score = value;
  return classify(features, value, ch);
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
  request.header[0] = (word0 & 0x0000FFFFFFFFFFFFull) | ((uint64_t)length << 48);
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
