// ============================================================================
// cm_model_front.c : sample capture, trigger, features and timestamp
// ============================================================================

#include <stdlib.h>
#include <string.h>

#include "cm_model_int.h"

cmm_front_t cmm_front;

// ============================================================================
// Arithmetic
// ============================================================================
int64_t cmm_floor_shift(int64_t value, int shift) {
  if (shift <= 0) {
    return value;
  }
  if (value >= 0) {
    return value >> shift;
  }
  return -((-value + (((int64_t)1) << shift) - 1) >> shift);
}

int32_t cmm_sat21(int64_t value) {
  if (value > 1048575) {
    return 1048575;
  }
  if (value < -1048576) {
    return -1048576;
  }
  return (int32_t)value;
}

int32_t cmm_energy(int32_t long_sum, int gain, int shift, int offset) {
  return cmm_sat21(cmm_floor_shift((int64_t)long_sum * gain, shift) + offset);
}

static int run_applies(int64_t edge) {
  if (cmm_front.run_start == CMM_NEVER || edge < cmm_front.run_start + 2) {
    return 0;
  }
  return cmm_front.run_stop == CMM_NEVER || edge < cmm_front.run_stop + 2;
}

// ============================================================================
// Reset and runs
// ============================================================================
void cmm_front_reset(void) {
  int ch;

  for (ch = 0; ch < CMM_CHANNELS; ch++) {
    free(cmm_front.events[ch].items);
  }
  memset(&cmm_front, 0, sizeof(cmm_front));
  cmm_front.run_start = CMM_NEVER;
  cmm_front.run_stop  = CMM_NEVER;
  for (ch = 0; ch < CMM_CHANNELS; ch++) {
    cmm_front.chan[ch].next_slot = ch & 1;
  }
}

void cmm_front_run_start(int64_t edge) {
  int ch;

  cmm_front.run_start = edge;
  cmm_front.run_stop  = CMM_NEVER;
  for (ch = 0; ch < CMM_CHANNELS; ch++) {
    cmm_channel_t *chan = &cmm_front.chan[ch];
    chan->active  = 0;
    chan->seeking = cmm_front.cfg[ch].enable;
  }
}

void cmm_front_run_stop(int64_t edge) {
  if (cmm_front.run_start != CMM_NEVER && cmm_front.run_stop == CMM_NEVER) {
    cmm_front.run_stop = edge;
  }
}

int cmm_front_busy(void) {
  int ch;

  for (ch = 0; ch < CMM_CHANNELS; ch++) {
    if (cmm_front.chan[ch].open || cmm_front.chan[ch].held_count) {
      return 1;
    }
  }
  return 0;
}

// ============================================================================
// Triggers and counted losses
// ============================================================================
static void event_push(int ch, int64_t port, int kind) {
  cmm_front_events_t *list = &cmm_front.events[ch];

  if (list->head > 0 && list->head == list->count) {
    list->head  = 0;
    list->count = 0;
  }
  if (list->count == list->capacity) {
    list->capacity = list->capacity ? 2 * list->capacity : 256;
    list->items = (cmm_front_event_t *)realloc(list->items,
                                               (size_t)list->capacity * sizeof(cmm_front_event_t));
  }
  list->items[list->count].port = port;
  list->items[list->count].kind = kind;
  list->count++;
}

int cm_model_next_front_event(int ch, int64_t *port_edge, int *kind) {
  cmm_front_events_t *list;

  if (ch < 0 || ch >= CMM_CHANNELS) {
    return 0;
  }
  list = &cmm_front.events[ch];
  if (list->head == list->count) {
    return 0;
  }
  *port_edge = list->items[list->head].port;
  *kind      = list->items[list->head].kind;
  list->head++;
  return 1;
}

// ============================================================================
// Timestamp
// ============================================================================
void cmm_front_sync_load(int64_t edge, uint64_t value) {
  cmm_sync_load_t *load;

  if (cmm_front.sync_count == CMM_SYNC_DEPTH) {
    memmove(&cmm_front.sync[0], &cmm_front.sync[1],
            sizeof(cmm_sync_load_t) * (CMM_SYNC_DEPTH - 1));
    cmm_front.sync_count--;
  }
  load = &cmm_front.sync[cmm_front.sync_count++];
  load->edge  = edge;
  load->value = value & CMM_TS_MASK;
}

uint64_t cmm_timestamp(int64_t edge) {
  int index;

  for (index = cmm_front.sync_count - 1; index >= 0; index--) {
    const cmm_sync_load_t *load = &cmm_front.sync[index];
    if (load->edge <= edge) {
      return (load->value + (uint64_t)(edge - load->edge)) & CMM_TS_MASK;
    }
  }
  return (uint64_t)edge & CMM_TS_MASK;
}

// ============================================================================
// Features of a completed gate
// ============================================================================
static void finish_pulse(int ch) {
  cmm_channel_t   *chan = &cmm_front.chan[ch];
  const cmm_cfg_t *cfg  = &cmm_front.cfg[ch];
  cmm_pulse_t      pulse;
  int64_t g        = chan->open_nt - cfg->pre;
  int64_t nt       = chan->open_nt;
  int64_t rise_end = nt + cfg->peak_window - 1;
  int64_t b        = chan->open_baseline;
  int64_t sum_short = 0, sum_long = 0, sum_tail1 = 0, sum_tail2 = 0;
  int64_t peak = INT64_MIN;
  int64_t m, m10 = -1, m90 = -1, mc = -1;
  int saturated = 0, underrun = 0, rising = 0, close_edges = 0, flags;
  int64_t last_rising = -1;
  uint64_t ts;

  // Gate sums and marks
  for (m = g; m < g + cfg->long_len; m++) {
    const cmm_sample_t *sample = &chan->history[m & (CMM_HISTORY - 1)];
    int64_t v = sample->s - b;
    int64_t offset = m - g;
    sum_long += v;
    if (offset < cfg->short_len) {
      sum_short += v;
    }
    if (offset >= cfg->tail1) {
      sum_tail1 += v;
    }
    if (offset >= cfg->tail2) {
      sum_tail2 += v;
    }
    saturated |= sample->saturated;
    underrun  |= sample->repeated;
    rising    += sample->rising;
    if (sample->rising) {
      if (last_rising >= 0 && m - last_rising < cfg->deriv_lag) {
        close_edges = 1;
      }
      last_rising = m;
    }
  }

  // Peak
  for (m = nt; m <= rise_end; m++) {
    int64_t v = chan->history[m & (CMM_HISTORY - 1)].s - b;
    if (v > peak) {
      peak = v;
    }
  }

  // Rise time and CFD crossing
  for (m = g; m <= rise_end; m++) {
    int64_t v = chan->history[m & (CMM_HISTORY - 1)].s - b;
    if (m10 < 0 && 10 * v >= peak) {
      m10 = m;
    }
    if (m90 < 0 && 10 * v >= 9 * peak) {
      m90 = m;
    }
    if (mc < 0 && 256 * v >= cfg->cfd_fraction * peak) {
      mc = m;
    }
  }

  flags = saturated | ((rising >= 2) << 1) | ((sum_tail1 < 0) << 2) | (underrun << 4);

  memset(&pulse, 0, sizeof(pulse));
  pulse.channel     = ch;
  pulse.features[0] = cmm_sat21(cmm_floor_shift(sum_short, cfg->sum_shift));
  pulse.features[1] = cmm_sat21(cmm_floor_shift(sum_long, cfg->sum_shift));
  pulse.features[2] = cmm_sat21(cmm_floor_shift(sum_tail1, cfg->sum_shift));
  pulse.features[3] = cmm_sat21(cmm_floor_shift(sum_tail2, cfg->sum_shift));
  pulse.features[4] = (int32_t)peak;
  pulse.features[5] = (int32_t)(m90 - m10);
  pulse.energy_shift  = cfg->energy_shift;
  pulse.energy_offset = cfg->energy_offset;
  pulse.close_edges   = close_edges;

  // CFD fraction and time base
  ts = cmm_timestamp(chan->open_port);
  if (mc == g) {
    flags |= 1 << 3;
    pulse.fraction  = 0;
    pulse.offset    = -cfg->pre;
    pulse.time_base = (ts - (uint64_t)(2 * cfg->pre)) & CMM_TS_MASK;
  } else {
    int64_t a     = chan->history[(mc - 1) & (CMM_HISTORY - 1)].s - b;
    int64_t c     = chan->history[mc & (CMM_HISTORY - 1)].s - b;
    int64_t level = (int64_t)cfg->cfd_fraction * peak;
    int q;
    pulse.fraction = 0;
    for (q = 15; q >= 0; q--) {
      if (16 * (16 * a + q * (c - a)) < level) {
        pulse.fraction = q;
        break;
      }
    }
    pulse.offset    = (int)(mc - 1 - nt);
    pulse.time_base = (ts + (uint64_t)(2 * pulse.offset)) & CMM_TS_MASK;
  }
  pulse.features[7] = flags;

  // Crossings up to the trigger sample, and after it
  if (mc <= nt) {
    chan->crossings_before++;
  } else {
    chan->crossings_after++;
  }

  pulse.baseline  = (int)b;
  pulse.stamp     = (int)(chan->open_port & (CMM_STAMP_MOD - 1));
  pulse.seq       = chan->open_seq;
  pulse.port_edge = chan->open_port;
  pulse.slot_edge = chan->open_slot;
  pulse.hold_edge = chan->open_slot + 2 * (cfg->long_len - cfg->pre) + CMM_FEATURE_BASE;

  chan->open = 0;
  cmm_engine_hold(&pulse);
}

// ============================================================================
// Rising edges
// ============================================================================
// Every comparison is made once, with the PU_THR of its own sample, and kept
// for the next sample that is not repeated. A repeated sample is compared
// only to count where leaving it out changes the crossings of the next one.
static void rising_edge(cmm_channel_t *chan, const cmm_cfg_t *cfg, int64_t n, int32_t deriv,
                        int32_t step_size, int repeated) {
  cmm_sample_t *sample = &chan->history[n & (CMM_HISTORY - 1)];
  int deriv_high = deriv >= cfg->pileup_threshold;
  int step_high  = step_size >= cfg->pileup_threshold;
  int by_deriv, by_step, step_completes, deriv_completes, rising;

  sample->rising       = 0;
  sample->step_only    = 0;
  sample->step_on_fall = 0;

  if (repeated) {
    chan->prev_repeated     = 1;
    chan->repeat_deriv_high = deriv_high;
    chan->repeat_step_high  = step_high;
    return;
  }

  // Crossings against the last sample that is not repeated
  by_deriv = deriv_high && !chan->deriv_prev_high;
  by_step  = step_high && !chan->step_prev_high;

  // Completion of the last rising edge
  step_completes  = 0;
  deriv_completes = 0;
  if (chan->edge_index >= 0) {
    step_completes = by_step && !chan->edge_step_high && !chan->edge_step_crossed &&
                     chan->edge_deriv_held;
    deriv_completes = by_deriv && !chan->edge_deriv_high && !chan->edge_deriv_crossed &&
                      n - chan->edge_index <= cfg->deriv_lag - 1;
  }
  rising = (by_step && !step_completes) || (by_deriv && !deriv_completes);

  sample->rising       = (uint8_t)rising;
  sample->step_only    = (uint8_t)(rising && by_step && !by_deriv);
  sample->step_on_fall = (uint8_t)(rising && by_step && !by_deriv && !chan->deriv_prev_high);
  if (!rising) {
    chan->step_completions  += step_completes;
    chan->deriv_completions += deriv_completes;
  }

  // Crossings that comparing the repeated sample would have made
  if (chan->prev_repeated &&
      ((step_high && !chan->repeat_step_high && !by_step) ||
       (deriv_high && !chan->repeat_deriv_high && !by_deriv))) {
    chan->repeat_decisions++;
  }

  // State after sample n
  if (rising) {
    chan->edge_index         = n;
    chan->edge_deriv_high    = deriv_high;
    chan->edge_step_high     = step_high;
    chan->edge_step_crossed  = 0;
    chan->edge_deriv_crossed = 0;
    chan->edge_deriv_held    = deriv_high;
  } else {
    chan->edge_step_crossed  |= by_step;
    chan->edge_deriv_crossed |= by_deriv;
    chan->edge_deriv_held    &= deriv_high;
  }
  chan->deriv_prev_high = deriv_high;
  chan->step_prev_high  = step_high;
  chan->prev_repeated   = 0;
}

// ============================================================================
// One sample of a run: baseline, pile-up and trigger state
// ============================================================================
static void step(int ch, int64_t slot, int64_t port, int code, int repeated) {
  cmm_channel_t   *chan = &cmm_front.chan[ch];
  const cmm_cfg_t *cfg  = &cmm_front.cfg[ch];
  int64_t n = chan->n;
  cmm_sample_t *sample = &chan->history[n & (CMM_HISTORY - 1)];
  int32_t s = cfg->polarity ? 16383 - code : code;
  int32_t y, lagged, previous;
  int frozen = 0;
  int loss;
  int next   = chan->state;

  // Seed
  if (n == 0) {
    chan->baseline   = 256 * (int64_t)s;
    chan->seed_s     = s;
    chan->deriv_prev_high = cfg->pileup_threshold == 0;
    chan->step_prev_high  = cfg->pileup_threshold == 0;
    chan->prev_repeated   = 0;
    chan->edge_index      = -1;
    chan->unfrozen   = 0;
    chan->state      = CMM_START;
    chan->attempt    = 0;
    chan->own_pending = 0;
    next             = CMM_START;
  }

  sample->s         = s;
  sample->saturated = code >= cfg->sat_high || code <= cfg->sat_low;
  sample->repeated  = (uint8_t)repeated;

  y = s - (int32_t)(chan->baseline >> 8);

  // Lagged derivative and step
  lagged = n - cfg->deriv_lag >= 0
               ? chan->history[(n - cfg->deriv_lag) & (CMM_HISTORY - 1)].s
               : chan->seed_s;
  previous = n >= 1 ? chan->history[(n - 1) & (CMM_HISTORY - 1)].s : chan->seed_s;
  rising_edge(chan, cfg, n, s - lagged, s - previous, repeated);

  // Dead-period losses: every rising edge but the pulse's own
  loss = 0;
  if (sample->rising &&
      (chan->state == CMM_DEAD || chan->state == CMM_WAIT_REARM || chan->state == CMM_RECOVER)) {
    if (chan->own_pending) {
      chan->own_pending = 0;
    } else {
      loss = 1;
      chan->attempt = 0;
      if (run_applies(slot)) {
        chan->losses++;
        chan->step_losses      += sample->step_only;
        chan->step_fall_losses += sample->step_on_fall;
        event_push(ch, port, 1);
      }
    }
  }

  // Trigger state
  switch (chan->state) {
    case CMM_START:
      if (n >= 16 && y < cfg->rearm) {
        next = CMM_ARMED;
      }
      break;

    case CMM_ARMED:
      if (run_applies(slot) && y >= cfg->threshold) {
        int64_t m;
        frozen             = 1;
        chan->attempt      = 0;
        chan->wait_count   = 0;
        chan->dead_last    = n + cfg->dead_time_eff - 1;
        next               = chan->dead_last > n ? CMM_DEAD : CMM_WAIT_REARM;
        chan->open         = 1;
        chan->open_nt      = n;
        chan->open_last    = n - cfg->pre + cfg->long_len - 1;
        chan->open_port    = port;
        chan->open_slot    = slot;
        chan->open_baseline = (int)(chan->baseline >> 8);
        chan->open_seq     = chan->seq++;
        chan->triggers++;
        event_push(ch, port, 0);

        // The own edge may already lie between gate start and trigger
        chan->own_pending = 1;
        for (m = n - cfg->pre; m <= n; m++) {
          if (chan->history[m & (CMM_HISTORY - 1)].rising) {
            chan->own_pending = 0;
            break;
          }
        }
      }
      break;

    case CMM_DEAD:
      frozen = 1;
      if (y < cfg->rearm && !loss) {
        chan->attempt = 1;
      }
      if (n == chan->dead_last) {
        next = chan->attempt ? CMM_ARMED : CMM_WAIT_REARM;
        chan->wait_count = 0;
      }
      break;

    case CMM_WAIT_REARM:
      frozen = 1;
      chan->wait_count++;
      if (!loss && y < cfg->rearm) {
        next = CMM_ARMED;
      } else if (cfg->rearm_timeout != 0 && chan->wait_count == cfg->rearm_timeout) {
        next = CMM_RECOVER;
      }
      break;

    default:
      if (!loss && y < cfg->rearm) {
        next = CMM_ARMED;
      }
      break;
  }
  chan->state = next;

  // Baseline tracker
  chan->unfrozen = frozen ? 0 : (chan->unfrozen < 31 ? chan->unfrozen + 1 : 31);
  if (chan->unfrozen >= cfg->pre + 1) {
    int64_t old = chan->history[(n - cfg->pre) & (CMM_HISTORY - 1)].s;
    chan->baseline += cmm_floor_shift(256 * old - chan->baseline, cfg->baseline_shift);
  }

  if (chan->open && n == chan->open_last) {
    finish_pulse(ch);
  }
  chan->n = n + 1;
}

// ============================================================================
// Slots
// ============================================================================
static void slot(int ch, int64_t edge) {
  cmm_channel_t   *chan = &cmm_front.chan[ch];
  const cmm_cfg_t *cfg  = &cmm_front.cfg[ch];
  int code, repeated;
  int64_t port;

  if (chan->pending) {
    code     = chan->pending_code;
    port     = chan->pending_port;
    repeated = 0;
    chan->pending = 0;
  } else if (chan->have_last) {
    code     = chan->last_code;
    port     = chan->last_port + 2;
    repeated = 1;
  } else {
    return;
  }
  chan->have_last = 1;
  chan->last_code = code;
  chan->last_port = port;

  if (!cfg->enable) {
    return;
  }
  if (chan->seeking && !repeated && edge >= cmm_front.run_start + 2) {
    chan->seeking = 0;
    chan->active  = 1;
    chan->n       = 0;
    chan->seq     = 0;
    chan->open    = 0;
  }
  if (!chan->active) {
    return;
  }
  if (repeated && run_applies(edge)) {
    chan->underruns++;
  }
  step(ch, edge, port, code, repeated);
}

static void slots_to(int ch, int64_t last_slot) {
  cmm_channel_t   *chan = &cmm_front.chan[ch];
  const cmm_cfg_t *cfg  = &cmm_front.cfg[ch];

  while (chan->next_slot <= last_slot) {
    // Quiet channel: repeats only move the last port edge
    if (!cfg->enable || (!chan->active && !chan->seeking)) {
      int64_t count;
      if (chan->pending) {
        slot(ch, chan->next_slot);
        chan->next_slot += 2;
        continue;
      }
      count = (last_slot - chan->next_slot) / 2 + 1;
      if (chan->have_last) {
        chan->last_port += 2 * count;
      }
      chan->next_slot += 2 * count;
      break;
    }
    slot(ch, chan->next_slot);
    chan->next_slot += 2;
  }
}

void cmm_front_slots(int64_t last_slot) {
  int ch;

  for (ch = 0; ch < CMM_CHANNELS; ch++) {
    slots_to(ch, last_slot);
  }
}

// ============================================================================
// Port samples
// ============================================================================
void cmm_front_sample(int ch, int64_t edge, int code) {
  cmm_channel_t *chan;

  if (ch < 0 || ch >= CMM_CHANNELS) {
    return;
  }
  chan = &cmm_front.chan[ch];
  slots_to(ch, edge);

  if ((edge & 1) == (ch & 1)) {
    chan->pending = 1;
  } else if (chan->pending) {
    if (cmm_front.cfg[ch].enable && run_applies(edge)) {
      chan->overruns++;
    }
    return;
  } else {
    chan->pending = 1;
  }
  chan->pending_code = code & 0x3FFF;
  chan->pending_port = edge;
}
