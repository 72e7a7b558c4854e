// ============================================================================
// cm_model.c : model state, life cycle, stimulus and results
// ============================================================================

#include <stdlib.h>
#include <string.h>

#include "cm_model.h"
#include "cm_model_core.h"
#include "cm_model_gain.h"
#include "cm_model_msr.h"
#include "cm_model_tof.h"

// ============================================================================
// Model state
// ============================================================================
model_t model;

// The ratio log is a debug output of the testbench, so it is kept across resets.
FILE *ratio_log;

// ============================================================================
// Queues
// ============================================================================
void queue_push(queue_t *queue, const record_t *item) {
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

const record_t *queue_front(const queue_t *queue) {
  return queue->count ? &queue->items[queue->head] : NULL;
}

void queue_pop(queue_t *queue) {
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

void heap_push(heap_t *heap, const strobe_t *item) {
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

void heap_pop(heap_t *heap) {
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

int latency_min(void) {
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

void decode_channel(int ch) {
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

void update_dead_times(void) {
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

int gates_ok(void) {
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

int cm_model_strobe_close(int ch, int64_t edge) {
  int index;

  if (ch < 0 || ch >= CMM_CHANNELS) {
    return 0;
  }
  for (index = 0; index < FINE_HISTORY && index < model.fine_count[ch]; index++) {
    const fine_entry_t *entry = &model.fines[ch][index];
    if (entry->edge == edge) {
      return entry->close_edges;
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
    case 6:  return chan->step_losses;
    case 7:  return chan->step_fall_losses;
    case 8:  return chan->step_completions;
    case 9:  return chan->deriv_completions;
    case 10: return chan->repeat_decisions;
    default: return 0;
  }
}

int64_t cm_model_trigger_edge(int ch) {
  const cmm_channel_t *chan;

  if (ch < 0 || ch >= CMM_CHANNELS) {
    return -1;
  }
  chan = &cmm_front.chan[ch];
  return chan->triggers ? chan->open_port : -1;
}

// ============================================================================
// Ratio log
// ============================================================================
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
