// ============================================================================
// cm_model_gain.c : gain tracking loop reference model
// ============================================================================

#include <stdio.h>
#include <string.h>

#include "cm_model_gain.h"

// ============================================================================
// Loop core
// ============================================================================
static int32_t sign21(int32_t value) {
  return (int32_t)((uint32_t)value << 11) >> 11;
}

void cmm_gain_loop_reset(cmm_gain_loop_t *loop) {
  int ch;

  memset(loop, 0, sizeof(*loop));
  loop->cfg.edge_energy = 0x1000;
  loop->cfg.half_width  = 0x400;
  loop->cfg.low_weight  = 1;
  loop->cfg.high_weight = 1;
  loop->cfg.threshold   = 64;
  loop->cfg.step        = 1;
  loop->cfg.limit       = 64;
  for (ch = 0; ch < CMM_GAIN_CHANNELS; ch++) {
    loop->base[ch] = CMM_GAIN_RESET;
    loop->gain[ch] = CMM_GAIN_RESET;
  }
}

void cmm_gain_loop_decide(cmm_gain_loop_t *loop, int ch, int class_id, int32_t energy,
                          cmm_gain_effect_t *effect) {
  const cmm_gain_cfg_t *cfg   = &loop->cfg;
  int64_t               edge  = cfg->edge_energy;
  int64_t               half  = cfg->half_width;
  int64_t               sum;
  int64_t               low_bound, high_bound;
  int64_t               gain;

  memset(effect, 0, sizeof(*effect));
  if (ch < 0 || ch >= CMM_GAIN_CHANNELS || class_id != 0 || !((cfg->enable >> ch) & 1)) {
    return;
  }

  // Windows and addend
  if (energy >= edge - half && energy < edge) {
    sum = (int64_t)loop->accum[ch] + cfg->low_weight;
  } else if (energy >= edge && energy < edge + half) {
    sum = (int64_t)loop->accum[ch] - cfg->high_weight;
  } else {
    return;
  }
  effect->counted = 1;

  // Accumulator keeps the excess over K
  if (sum >= cfg->threshold) {
    loop->accum[ch]   = (int32_t)(sum - cfg->threshold);
    effect->direction = 1;
  } else if (sum <= -(int64_t)cfg->threshold) {
    loop->accum[ch]   = (int32_t)(sum + cfg->threshold);
    effect->direction = -1;
  } else {
    loop->accum[ch] = (int32_t)sum;
    return;
  }

  // Step within the bounds
  low_bound  = (int64_t)loop->base[ch] - cfg->limit;
  low_bound  = low_bound < 0 ? 0 : low_bound;
  high_bound = (int64_t)loop->base[ch] + cfg->limit;
  high_bound = high_bound > CMM_GAIN_MAX ? CMM_GAIN_MAX : high_bound;
  gain       = loop->gain[ch];
  if (effect->direction > 0) {
    if (gain < high_bound) {
      effect->limit = gain + cfg->step > high_bound;
      gain          = effect->limit ? high_bound : gain + cfg->step;
    } else {
      effect->limit = 1;
    }
  } else {
    if (gain > low_bound) {
      effect->limit = gain - cfg->step < low_bound;
      gain          = effect->limit ? low_bound : gain - cfg->step;
    } else {
      effect->limit = 1;
    }
  }
  loop->gain[ch] = (int32_t)gain;
}

void cmm_gain_loop_command(cmm_gain_loop_t *loop, uint32_t reload, uint32_t clear) {
  int ch;

  for (ch = 0; ch < CMM_GAIN_CHANNELS; ch++) {
    if ((reload >> ch) & 1) {
      loop->gain[ch]  = loop->base[ch];
      loop->accum[ch] = 0;
    }
    if ((clear >> ch) & 1) {
      loop->accum[ch] = 0;
    }
  }
}

// ============================================================================
// Unit bench
// ============================================================================
static cmm_gain_loop_t unit;

void cm_gain_unit_reset(void) {
  cmm_gain_loop_reset(&unit);
}

void cm_gain_unit_config(int enable_mask, int edge_energy, int half_width, int low_weight,
                         int high_weight, int threshold, int step, int limit) {
  unit.cfg.enable      = (uint32_t)enable_mask & 0xFFFF;
  unit.cfg.edge_energy = sign21(edge_energy);
  unit.cfg.half_width  = half_width & 0x1FFFFF;
  unit.cfg.low_weight  = low_weight & 0xFF;
  unit.cfg.high_weight = high_weight & 0xFF;
  unit.cfg.threshold   = threshold & 0xFFFF;
  unit.cfg.step        = step & 0xFFFF;
  unit.cfg.limit       = limit & 0xFFFF;
}

void cm_gain_unit_base(int ch, int base) {
  if (ch >= 0 && ch < CMM_GAIN_CHANNELS) {
    unit.base[ch] = base & 0xFFFF;
  }
}

void cm_gain_unit_command(int reload_mask, int clear_mask) {
  cmm_gain_loop_command(&unit, (uint32_t)reload_mask, (uint32_t)clear_mask);
}

int cm_gain_unit_decision(int ch, int class_id, int energy) {
  cmm_gain_effect_t effect;

  cmm_gain_loop_decide(&unit, ch, class_id, sign21(energy), &effect);
  return effect.limit;
}

void cm_gain_unit_state(int ch, int *gain, int *accum) {
  if (ch < 0 || ch >= CMM_GAIN_CHANNELS) {
    *gain  = 0;
    *accum = 0;
    return;
  }
  *gain  = unit.gain[ch];
  *accum = unit.accum[ch];
}

// ============================================================================
// Block model state
// ============================================================================
#define GAIN_HISTORY  64
#define GAIN_PAST     (INT64_MIN / 4)
#define GAIN_NO_LIMIT (INT64_MIN / 2)

// Register offsets
enum {
  GAIN_CTRL      = 0x180,
  GAIN_EDGE      = 0x184,
  GAIN_HALF      = 0x188,
  GAIN_WEIGHT    = 0x18C,
  GAIN_THRESHOLD = 0x190,
  GAIN_STEP      = 0x194,
  GAIN_LIMIT     = 0x198,
  GAIN_LIVE      = 0x1C0,
  GAIN_END       = 0x200
};

// One change of a channel's G or A, in the order applied: a decision at its
// t_d, or a command from a write completing at `edge`
typedef struct {
  int64_t edge;
  int     command;
  int32_t gain;
  int32_t accum;
  int     direction;
  int     limit;
} gain_entry_t;

typedef struct {
  gain_entry_t entry[GAIN_HISTORY];
  int          head;
  int          count;
  int64_t      limit_dropped;
  int64_t      limit_clear;
  uint32_t     up;
  uint32_t     down;
  int64_t      step_decide;
  int          step_direction;
} gain_channel_t;

typedef struct {
  cmm_gain_loop_t loop;
  gain_channel_t  chan[CMM_GAIN_CHANNELS];
  int64_t         now;
  int64_t         last_decide;
  int             cfg_error;
} gain_block_t;

static gain_block_t block;

// ============================================================================
// History
// ============================================================================
static gain_entry_t *entry_at(gain_channel_t *chan, int age) {
  return &chan->entry[(chan->head + chan->count - 1 - age) % GAIN_HISTORY];
}

static void entry_push(int ch, int64_t edge, int command, int direction, int limit) {
  gain_channel_t *chan = &block.chan[ch];
  gain_entry_t   *entry;

  if (chan->count == GAIN_HISTORY) {
    entry = &chan->entry[chan->head];
    if (entry->limit && entry->edge > chan->limit_dropped) {
      chan->limit_dropped = entry->edge;
    }
    chan->head = (chan->head + 1) % GAIN_HISTORY;
    chan->count--;
  }
  chan->count++;
  entry            = entry_at(chan, 0);
  entry->edge      = edge;
  entry->command   = command;
  entry->gain      = block.loop.gain[ch];
  entry->accum     = block.loop.accum[ch];
  entry->direction = direction;
  entry->limit     = limit;
}

// The latest entry among decisions with t_d <= decide_last and commands
// completed at or before command_last
static const gain_entry_t *entry_find(int ch, int64_t decide_last, int64_t command_last) {
  gain_channel_t *chan = &block.chan[ch];
  int             age;

  for (age = 0; age < chan->count; age++) {
    const gain_entry_t *entry = entry_at(chan, age);
    if (entry->edge <= (entry->command ? command_last : decide_last)) {
      return entry;
    }
  }
  fprintf(stderr, "cm_model: gain history of channel %d does not reach edge %lld\n", ch,
          (long long)decide_last);
  return entry_at(chan, chan->count - 1);
}

// Limit bit of a channel with the decisions of t_d up to decide_last
static int limit_bit(int ch, int64_t decide_last) {
  gain_channel_t *chan  = &block.chan[ch];
  int64_t         first = chan->limit_clear - (CMM_GAIN_CLEAR_LIMIT - 1);
  int             age;

  if (chan->limit_dropped >= first && chan->limit_dropped <= decide_last) {
    return 1;
  }
  for (age = 0; age < chan->count; age++) {
    const gain_entry_t *entry = entry_at(chan, age);
    if (!entry->command && entry->limit && entry->edge >= first && entry->edge <= decide_last) {
      return 1;
    }
  }
  return 0;
}

// A command from a write completing at `edge`, which must meet no decision
static void command(uint32_t reload, uint32_t clear, int64_t edge) {
  int ch;

  if (block.last_decide + CMM_GAIN_READ_LIMIT > edge) {
    fprintf(stderr, "cm_model: gain command at edge %lld meets the decision of edge %lld\n",
            (long long)edge, (long long)block.last_decide);
  }
  cmm_gain_loop_command(&block.loop, reload, clear);
  for (ch = 0; ch < CMM_GAIN_CHANNELS; ch++) {
    if (((reload | clear) >> ch) & 1) {
      entry_push(ch, edge, 1, 0, 0);
    }
  }
}

// ============================================================================
// Block model calls
// ============================================================================
void cmm_gain_reset(void) {
  int ch;

  memset(&block, 0, sizeof(block));
  cmm_gain_loop_reset(&block.loop);
  block.now         = -1;
  block.last_decide = GAIN_PAST;
  for (ch = 0; ch < CMM_GAIN_CHANNELS; ch++) {
    block.chan[ch].limit_dropped = GAIN_NO_LIMIT;
    block.chan[ch].limit_clear   = GAIN_PAST;
    block.chan[ch].step_decide   = -1;
    entry_push(ch, GAIN_PAST, 1, 0, 0);
  }
}

void cmm_gain_now(int64_t edge) {
  block.now = edge;
}

int32_t cmm_gain_at(int ch, int64_t edge) {
  if (ch < 0 || ch >= CMM_GAIN_CHANNELS) {
    return 0;
  }
  return entry_find(ch, edge - CMM_GAIN_UPDATE, edge - 1)->gain;
}

int cmm_gain_decision(int ch, int class_id, int32_t energy, int64_t decide) {
  gain_channel_t   *chan;
  cmm_gain_effect_t effect;

  if (ch < 0 || ch >= CMM_GAIN_CHANNELS) {
    return 0;
  }
  if (decide <= block.last_decide) {
    fprintf(stderr, "cm_model: gain decision of edge %lld after edge %lld\n", (long long)decide,
            (long long)block.last_decide);
  }
  block.last_decide = decide;
  cmm_gain_loop_decide(&block.loop, ch, class_id, energy, &effect);
  if (!effect.counted) {
    return 0;
  }
  chan = &block.chan[ch];
  entry_push(ch, decide, 0, effect.direction, effect.limit);
  if (effect.direction) {
    chan->step_decide    = decide;
    chan->step_direction = effect.direction;
    if (effect.direction > 0) {
      chan->up++;
    } else {
      chan->down++;
    }
  }
  return effect.limit;
}

void cmm_gain_base(int ch, int base, int64_t edge) {
  if (ch < 0 || ch >= CMM_GAIN_CHANNELS) {
    return;
  }
  block.loop.base[ch] = base & 0xFFFF;
  command(1u << ch, 0, edge);
}

int cmm_gain_irq_clear(int64_t edge, int64_t known) {
  int ch;

  for (ch = 0; ch < CMM_GAIN_CHANNELS; ch++) {
    gain_channel_t *chan = &block.chan[ch];
    int             age;
    for (age = 0; age < chan->count; age++) {
      const gain_entry_t *entry = entry_at(chan, age);
      if (!entry->command && entry->limit && entry->edge >= edge - (CMM_GAIN_CLEAR_LIMIT - 1) &&
          entry->edge <= known) {
        return 1;
      }
    }
  }
  return 0;
}

// ============================================================================
// Registers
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

static uint32_t setting(int addr) {
  const cmm_gain_cfg_t *cfg = &block.loop.cfg;

  switch (addr) {
    case GAIN_CTRL:      return cfg->enable;
    case GAIN_EDGE:      return (uint32_t)cfg->edge_energy & 0x1FFFFF;
    case GAIN_HALF:      return (uint32_t)cfg->half_width;
    case GAIN_WEIGHT:    return (uint32_t)cfg->low_weight | ((uint32_t)cfg->high_weight << 8);
    case GAIN_THRESHOLD: return (uint32_t)cfg->threshold;
    case GAIN_STEP:      return (uint32_t)cfg->step | ((uint32_t)cfg->limit << 16);
    default:             return 0;
  }
}

// Edge energy and half width inside the 21-bit energy range
static int windows_fit(int64_t edge, int64_t half) {
  return edge - half >= -(1 << 20) && edge + half <= (1 << 20) - 1;
}

static int refuse(void) {
  block.cfg_error = 1;
  return 1;
}

int cmm_gain_mapped(int addr) {
  if (addr & 3) {
    return 0;
  }
  return (addr >= GAIN_CTRL && addr <= GAIN_LIMIT) || (addr >= GAIN_LIVE && addr < GAIN_END);
}

int cmm_gain_write(int addr, uint32_t data, int strb, int64_t edge, int idle) {
  cmm_gain_cfg_t *cfg = &block.loop.cfg;
  uint32_t        value;
  int32_t         low, high, larger;
  int             ch;

  block.cfg_error = 0;
  if (!cmm_gain_mapped(addr) || addr >= GAIN_LIVE) {
    return 1;
  }

  // Sticky limit bits, writable at any time
  if (addr == GAIN_LIMIT) {
    value = merge(0, data, strb) & 0xFFFF;
    for (ch = 0; ch < CMM_GAIN_CHANNELS; ch++) {
      if ((value >> ch) & 1) {
        block.chan[ch].limit_clear = edge;
      }
    }
    return 0;
  }

  if (!idle) {
    return refuse();
  }
  value = merge(setting(addr), data, strb);
  switch (addr) {
    case GAIN_CTRL:
      value &= 0xFFFF;
      command(0, value & ~cfg->enable, edge);
      cfg->enable = value;
      return 0;

    case GAIN_EDGE:
      if (!windows_fit(sign21((int32_t)value), cfg->half_width)) {
        return refuse();
      }
      cfg->edge_energy = sign21((int32_t)value);
      break;

    case GAIN_HALF:
      value &= 0x1FFFFF;
      if (value == 0 || !windows_fit(cfg->edge_energy, value)) {
        return refuse();
      }
      cfg->half_width = (int32_t)value;
      break;

    case GAIN_WEIGHT:
      low    = (int32_t)(value & 0xFF);
      high   = (int32_t)((value >> 8) & 0xFF);
      larger = low > high ? low : high;
      if (low == 0 || high == 0 || larger > cfg->threshold) {
        return refuse();
      }
      cfg->low_weight  = low;
      cfg->high_weight = high;
      break;

    case GAIN_THRESHOLD:
      value &= 0xFFFF;
      larger = cfg->low_weight > cfg->high_weight ? cfg->low_weight : cfg->high_weight;
      if ((int32_t)value < larger || value > 32767) {
        return refuse();
      }
      cfg->threshold = (int32_t)value;
      break;

    default:
      if ((value & 0xFFFF) == 0) {
        return refuse();
      }
      cfg->step  = (int32_t)(value & 0xFFFF);
      cfg->limit = (int32_t)(value >> 16);
      return 0;
  }

  // A change of window or weight clears every A
  command(0, 0xFFFF, edge);
  return 0;
}

int cmm_gain_cfg_error(void) {
  return block.cfg_error;
}

int cmm_gain_read(int addr, int64_t done, uint32_t *data) {
  const gain_entry_t *gain, *accum;
  uint32_t            bits = 0;
  int                 ch;

  *data = 0;
  if (!cmm_gain_mapped(addr)) {
    return 0;
  }
  if (addr >= GAIN_LIVE) {
    ch    = (addr - GAIN_LIVE) >> 2;
    gain  = entry_find(ch, done - CMM_GAIN_READ_GAIN, done - 1);
    accum = entry_find(ch, done - CMM_GAIN_READ_ACCUM, done - 1);
    *data = ((uint32_t)gain->gain & 0xFFFF) | ((uint32_t)accum->accum << 16);
    return 1;
  }
  if (addr == GAIN_LIMIT) {
    for (ch = 0; ch < CMM_GAIN_CHANNELS; ch++) {
      bits |= (uint32_t)limit_bit(ch, done - CMM_GAIN_READ_LIMIT) << ch;
    }
    *data = bits;
    return 1;
  }
  *data = setting(addr);
  return 1;
}

// ============================================================================
// Top-level tests
// ============================================================================
void cm_model_gain_state(int ch, int *gain, int *accum, int *limit_flag) {
  const gain_entry_t *entry;

  *gain       = 0;
  *accum      = 0;
  *limit_flag = 0;
  if (ch < 0 || ch >= CMM_GAIN_CHANNELS) {
    return;
  }
  entry       = entry_find(ch, block.now, INT64_MAX);
  *gain       = entry->gain;
  *accum      = entry->accum;
  *limit_flag = limit_bit(ch, block.now);
}

void cm_model_gain_step_count(int ch, int *up, int *down) {
  gain_channel_t *chan;
  int             age;

  *up   = 0;
  *down = 0;
  if (ch < 0 || ch >= CMM_GAIN_CHANNELS) {
    return;
  }
  chan  = &block.chan[ch];
  *up   = (int)chan->up;
  *down = (int)chan->down;
  for (age = 0; age < chan->count; age++) {
    const gain_entry_t *entry = entry_at(chan, age);
    if (entry->command || entry->edge <= block.now) {
      break;
    }
    *up   -= entry->direction > 0;
    *down -= entry->direction < 0;
  }
}

void cm_model_gain_last_step(int ch, int64_t *decide, int *direction) {
  *decide    = -1;
  *direction = 0;
  if (ch < 0 || ch >= CMM_GAIN_CHANNELS) {
    return;
  }
  *decide    = block.chan[ch].step_decide;
  *direction = block.chan[ch].step_direction;
}
