// ============================================================================
// cm_model_gain.c : gain tracking loop reference model
// ============================================================================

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
