// ============================================================================
// cm_model_selftest.c : directed checks of the reference model
// ============================================================================

#include <stdio.h>

#include "cm_model.h"
#include "cm_model_selftest.h"

static int failures;
static int checks;

void check(int ok, const char *name, long long got, long long expected) {
  checks++;
  if (ok) {
    printf("PASS %-44s %lld\n", name, got);
  } else {
    failures++;
    printf("FAIL %-44s got %lld expected %lld\n", name, got, expected);
  }
}

// ============================================================================
// Stimulus
// ============================================================================
// Pulse heights above the baseline, starting at sample PULSE_AT
#define BASE_CODE  1000
static const int pulse_shape[] = {0, 200, 400, 300, 250, 200, 150, 100, 80, 60, 40, 20, 10};

#define SHAPE_LEN  ((int64_t)(sizeof(pulse_shape) / sizeof(pulse_shape[0])))

// Extra pulses and a DC step of the trigger-state cases
#define EXTRA_MAX  4
static int64_t extra_at[EXTRA_MAX];
static int     extra_count;
static int64_t step_at = -1;
static int     step_height;

static int shape_at(int64_t offset) {
  return offset >= 0 && offset < SHAPE_LEN ? pulse_shape[offset] : 0;
}

int pulse_code(int64_t m) {
  int code = BASE_CODE + shape_at(m - PULSE_AT);
  int index;

  if (step_at >= 0) {
    code = BASE_CODE + (m >= step_at ? step_height : 0);
  }
  for (index = 0; index < extra_count; index++) {
    code += shape_at(m - extra_at[index]);
  }
  return code;
}

void waveform(int64_t step, int height, int count, const int64_t *pulses) {
  int index;

  step_at     = step;
  step_height = height;
  extra_count = count;
  for (index = 0; index < count; index++) {
    extra_at[index] = pulses[index];
  }
}

// Channel ch gets sample m at edge 2m + 1 + delay[ch], for every edge up to last.
void run_samples(const int *delay, uint32_t channels, int64_t last) {
  int64_t edge;
  int     ch;

  for (edge = 1; edge <= last; edge++) {
    for (ch = 0; ch < 16; ch++) {
      int64_t m2 = edge - 1 - delay[ch];
      if ((channels >> ch) & 1 && m2 >= 0 && (m2 & 1) == 0) {
        cm_model_sample(ch, edge, pulse_code(m2 / 2));
      }
    }
    cm_model_advance(edge);
  }
}

uint64_t word64(const uint32_t *words, int index) {
  return ((uint64_t)words[2 * index + 1] << 32) | words[2 * index];
}

int32_t field21(uint64_t word, int lsb) {
  uint32_t raw = (uint32_t)(word >> lsb) & 0x1FFFFF;
  return (int32_t)(raw << 11) >> 11;
}

// One tree: root node `root`, every other node always right, so the score is
// -1 for a left root branch and +1 for a right one.
void load_root_tree(uint32_t root) {
  int h, p;

  CHECK_EQ("model window root write", cm_model_apb_write(0x8000, root, 0xF, 0, 1), 0);
  for (h = 1; h < 63; h++) {
    // Threshold -2^20 on feature 0: always taken right
    cm_model_apb_write(0x8000 + 4 * h, 0x00100000, 0xF, 0, 1);
  }
  for (p = 0; p < 32; p++) {
    uint32_t pair = 0;
    if (p == 15) {
      pair = 0xFFFFu << 16;
    } else if (p == 31) {
      pair = 0x0001u << 16;
    }
    cm_model_apb_write(0x8000 + 0x100 + 4 * p, pair, 0xF, 0, 1);
  }
  cm_model_apb_write(0x018, 1, 0xF, 0, 1);
}

int main(void) {
  case_registers();
  case_latency();
  case_ratio();
  case_pulse();
  case_round_robin();
  case_sync();
  case_trigger_states();
  case_front_pair_offsets();
  case_front_step_threshold();
  case_front_zero_threshold();
  case_front_hidden();
  case_front_seed();
  case_front_timeout_write();
  case_front_threshold_write();
  case_front_fall_pulse();
  case_front_near_threshold();
  case_front_repeat_rise();
  case_front_slow_start();
  case_front_step_edge();
  case_banks();
  case_bank_transfers();
  case_class_registers();
  case_class_decision();
  case_class_records();
  case_wave_fates();
  case_msr_reset();
  case_msr_same_edge();
  case_msr_gate_one();
  case_msr_sixteen();
  case_msr_deepest();
  case_msr_stop_filling();
  case_msr_saturation();
  case_msr_refusals();
  case_msr_transfers();
  case_tof_reset();
  case_tof_pairs();
  case_tof_wide();
  case_tof_saturation();
  case_tof_refusals();
  case_tof_transfers();
  case_tof_bound();
  case_tof_later_role();
  case_tof_model();
  case_tof_early();
  case_gain_windows();
  case_gain_excess();
  case_gain_bounds();
  case_gain_registers();
  case_gain_lags();
  case_gain_commands();
  case_gain_pulses();
  case_gain_load_edge();
  printf("%d checks, %d failures\n", checks, failures);
  return failures ? 1 : 0;
}
