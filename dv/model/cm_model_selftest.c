// ============================================================================
// cm_model_selftest.c : directed checks of the reference model
// ============================================================================

#include <inttypes.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cm_model.h"
#include "cm_model_gain.h"
#include "cm_model_msr.h"
#include "cm_model_tof.h"

static int failures;
static int checks;

static void check(int ok, const char *name, long long got, long long expected) {
  checks++;
  if (ok) {
    printf("PASS %-44s %lld\n", name, got);
  } else {
    failures++;
    printf("FAIL %-44s got %lld expected %lld\n", name, got, expected);
  }
}

// Each argument is evaluated once, because some are calls that pop a queue.
#define CHECK_EQ(name, got, expected)                 \
  do {                                                \
    long long got_value      = (long long)(got);      \
    long long expected_value = (long long)(expected); \
    check(got_value == expected_value, name, got_value, expected_value); \
  } while (0)

// ============================================================================
// Stimulus
// ============================================================================
// Pulse heights above the baseline, starting at sample PULSE_AT
#define PULSE_AT   100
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

static int pulse_code(int64_t m) {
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

static void waveform(int64_t step, int height, int count, const int64_t *pulses) {
  int index;

  step_at     = step;
  step_height = height;
  extra_count = count;
  for (index = 0; index < count; index++) {
    extra_at[index] = pulses[index];
  }
}

// Channel ch gets sample m at edge 2m + 1 + delay[ch], for every edge up to last.
static void run_samples(const int *delay, uint32_t channels, int64_t last) {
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

static uint64_t word64(const uint32_t *words, int index) {
  return ((uint64_t)words[2 * index + 1] << 32) | words[2 * index];
}

static int32_t field21(uint64_t word, int lsb) {
  uint32_t raw = (uint32_t)(word >> lsb) & 0x1FFFFF;
  return (int32_t)(raw << 11) >> 11;
}

// One tree: root node `root`, every other node always right, so the score is
// -1 for a left root branch and +1 for a right one.
static void load_root_tree(uint32_t root) {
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

static uint32_t ratio_node(int i, int j, int k, int c) {
  return (1u << 24) | ((uint32_t)i << 21) | ((uint32_t)j << 18) | ((uint32_t)k << 14) |
         ((uint32_t)c << 2);
}

static int eval_branch(const int *features) {
  int score;
  cm_model_eval(features, 0, &score);
  return score;
}

// ============================================================================
// Cases
// ============================================================================
static void case_registers(void) {
  uint32_t value;

  cm_model_reset();
  cm_model_apb_read(0x000, &value);
  CHECK_EQ("ID", value, 0x43505344);
  cm_model_apb_read(0x014, &value);
  CHECK_EQ("LATENCY_MIN after reset", value, 49);
  cm_model_apb_read(0x400 + 0x14, &value);
  CHECK_EQ("CH_DEAD_TIME_EFF after reset", value, 64);
  cm_model_apb_read(0x400 + 0x18, &value);
  CHECK_EQ("CH_GATE0 reset", value, 0x08401008);

  CHECK_EQ("unmapped 0x008C refused", cm_model_apb_write(0x08C, 1, 0xF, 0, 1), 1);
  CHECK_EQ("unmapped ring offset 0x20 refused", cm_model_apb_write(0x120, 1, 0xF, 0, 1), 1);
  CHECK_EQ("write to ID refused", cm_model_apb_write(0x000, 1, 0xF, 0, 1), 1);
  CHECK_EQ("MODEL T = 0 refused", cm_model_apb_write(0x018, 0, 0xF, 0, 1), 1);
  CHECK_EQ("MODEL T = 65 refused", cm_model_apb_write(0x018, 65, 0xF, 0, 1), 1);
  CHECK_EQ("MODEL while busy refused", cm_model_apb_write(0x018, 2, 0xF, 0, 0), 1);
  cm_model_apb_read(0x018, &value);
  CHECK_EQ("MODEL unchanged", value, 1);
  CHECK_EQ("REARM above THR refused", cm_model_apb_write(0x408, 0x00650064, 0xF, 0, 1), 1);
  CHECK_EQ("model window with PSTRB 0x7 refused", cm_model_apb_write(0x8000, 0, 0x7, 0, 1), 1);
  CHECK_EQ("model window word 63 unmapped", cm_model_apb_write(0x80FC, 0, 0xF, 0, 1), 1);
  CHECK_EQ("model window read while busy errs", cm_model_apb_read_error(0x8000, 0), 1);
  CHECK_EQ("counter write clears, accepted", cm_model_apb_write(0x430, 5, 0xF, 0, 0), 0);
  CHECK_EQ("CH_SINKS while busy accepted", cm_model_apb_write(0x42C, 0x249, 0xF, 0, 0), 0);

  // Gate rule at run start: TAIL1 >= LONG
  cm_model_apb_write(0x400, 0x241, 0xF, 0, 1);
  cm_model_apb_write(0x41C, 0x80001840, 0xF, 0, 1);
  CHECK_EQ("RUN refused with TAIL1 = LONG", cm_model_apb_write(0x008, 1, 0xF, 1, 1), 1);
  cm_model_apb_write(0x41C, 0x80001810, 0xF, 1, 1);
  CHECK_EQ("RUN accepted with legal gates", cm_model_apb_write(0x008, 1, 0xF, 2, 1), 0);
}

static void case_latency(void) {
  uint32_t value;

  cm_model_reset();
  CHECK_EQ("MODEL above TREE_MAX refused", cm_model_apb_write(0x018, 32, 0xF, 0, 1), 1);
  cm_model_apb_write(0x064, 32, 0xF, 0, 1);
  cm_model_apb_write(0x018, 32, 0xF, 0, 1);
  cm_model_apb_write(0x400, 0x241, 0xF, 0, 1);
  cm_model_apb_read(0x014, &value);
  CHECK_EQ("L_min at T = 32, LONG 64, PRE 8", value, 789);
  cm_model_apb_read(0x400 + 0x14, &value);
  CHECK_EQ("DT at T = 32, L = 1024", value, 256);
  CHECK_EQ("LATENCY 788 refused", cm_model_apb_write(0x010, 788, 0xF, 0, 1), 1);
  CHECK_EQ("LATENCY 789 accepted", cm_model_apb_write(0x010, 789, 0xF, 0, 1), 0);
  cm_model_apb_write(0x064, 64, 0xF, 0, 1);
  CHECK_EQ("RUN refused with L below L_min", cm_model_apb_write(0x008, 1, 0xF, 0, 1), 1);
}

static void case_ratio(void) {
  int features[8];

  cm_model_reset();

  // f_i = -2^20, k = 15, f_j = 1, c = 1: -2^35 >= 1 is false
  load_root_tree(ratio_node(0, 1, 15, 1));
  memset(features, 0, sizeof(features));
  features[0] = -1048576;
  features[1] = 1;
  CHECK_EQ("ratio -2^20 * 2^15 >= 1 * 1 goes left", eval_branch(features), -1);

  // f_i = 2^20 - 1, k = 15, f_j = -2^20, c = 4095: true
  load_root_tree(ratio_node(0, 1, 15, 4095));
  features[0] = 1048575;
  features[1] = -1048576;
  CHECK_EQ("ratio (2^20-1) 2^15 >= -2^20 * 4095 right", eval_branch(features), 1);

  // Equality branches right
  load_root_tree(ratio_node(2, 1, 0, 4095));
  features[2] = 4095;
  features[1] = 1;
  CHECK_EQ("ratio equality goes right", eval_branch(features), 1);
  features[2] = 4094;
  CHECK_EQ("ratio one below goes left", eval_branch(features), -1);
}

static void case_pulse(void) {
  static const int delay[16] = {0};
  uint32_t words[10];
  int64_t  hold, issue, edge;
  uint64_t word;
  int      ch, class_id;

  cm_model_reset();
  cm_model_apb_write(0x400, 0x241, 0xF, 0, 1);
  load_root_tree(0x00400064);  // tail1 >= 100
  CHECK_EQ("RUN at edge 0", cm_model_apb_write(0x008, 1, 0xF, 0, 1), 0);
  run_samples(delay, 1, 1600);

  CHECK_EQ("one record", cm_model_next_record(words, &hold, &issue), 1);
  CHECK_EQ("holding edge", hold, 418);
  CHECK_EQ("issue edge", issue, 419);
  word = word64(words, 0);
  CHECK_EQ("record channel", word & 0xF, 0);
  CHECK_EQ("record class neutron", (word >> 4) & 3, 1);
  CHECK_EQ("record sequence", (word >> 8) & 0xFFFF, 0);
  CHECK_EQ("record score", (word >> 24) & 0xFFFFFF, 1);
  CHECK_EQ("record stamp", (word >> 48) & 0x1FFF, 203);
  CHECK_EQ("record model class 0", (word >> 61) & 3, 0);
  word = word64(words, 1);
  CHECK_EQ("CFD fraction", word & 0xF, 15);
  CHECK_EQ("time base", word >> 4, 201);
  word = word64(words, 2);
  CHECK_EQ("short", field21(word, 0), 1680);
  CHECK_EQ("long", field21(word, 21), 1810);
  CHECK_EQ("tail1", field21(word, 42), 130);
  word = word64(words, 3);
  CHECK_EQ("tail2", field21(word, 0), 0);
  CHECK_EQ("peak", field21(word, 21), 400);
  CHECK_EQ("rise", field21(word, 42), 1);
  word = word64(words, 4);
  CHECK_EQ("energy", field21(word, 0), 1810);
  CHECK_EQ("flags", field21(word, 21), 0);
  CHECK_EQ("baseline", (word >> 42) & 0x3FFF, 1000);
  CHECK_EQ("no second record", cm_model_next_record(words, &hold, &issue), 0);

  CHECK_EQ("one strobe", cm_model_next_strobe(&ch, &class_id, &edge), 1);
  CHECK_EQ("strobe edge = port edge + L", edge, 203 + 1024);
  CHECK_EQ("strobe class", class_id, 1);
  CHECK_EQ("triggers counted", cm_model_counter(0, 0), 1);
  CHECK_EQ("no loss", cm_model_counter(0, 1), 0);
  CHECK_EQ("no underrun", cm_model_counter(0, 3), 0);
}

static void case_round_robin(void) {
  // Odd channels see each sample one edge later, so every even channel holds
  // at edge 418 and every odd one at 419.
  static const int delay[16] = {0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1};
  uint32_t words[10];
  int64_t  hold, issue, edge;
  int      index, ch, class_id, order_ok = 1, issue_ok = 1, strobe_ok = 1;

  cm_model_reset();
  for (ch = 0; ch < 16; ch++) {
    cm_model_apb_write(0x400 + 0x40 * ch, 0x241, 0xF, 0, 1);
  }
  load_root_tree(0x00400064);
  cm_model_apb_write(0x064, 32, 0xF, 0, 1);
  cm_model_apb_write(0x018, 32, 0xF, 0, 1);
  CHECK_EQ("RUN with sixteen channels at T = 32", cm_model_apb_write(0x008, 1, 0xF, 0, 1), 0);
  run_samples(delay, 0xFFFF, 2000);

  for (index = 0; index < 16; index++) {
    if (!cm_model_next_record(words, &hold, &issue)) {
      order_ok = 0;
      break;
    }
    if ((int)(words[0] & 0xF) != index || hold != 418 + (index & 1)) {
      order_ok = 0;
    }
    if (issue != 419 + 32 * index) {
      issue_ok = 0;
    }
  }
  CHECK_EQ("issue order 0 .. 15 after reset", order_ok, 1);
  CHECK_EQ("issue edges 419 + 32 n", issue_ok, 1);

  for (index = 0; index < 16; index++) {
    if (!cm_model_next_strobe(&ch, &class_id, &edge) || ch != 2 * (index % 8) + index / 8 ||
        edge != 203 + index / 8 + 1024) {
      strobe_ok = 0;
    }
  }
  CHECK_EQ("strobes at port edge + L, ties by channel", strobe_ok, 1);
}

static void case_sync(void) {
  static const int delay[16] = {0};
  uint32_t words[10];
  int64_t  hold, issue, edge;
  int      ch, class_id;

  cm_model_reset();
  cm_model_apb_write(0x400, 0x241, 0xF, 0, 1);
  load_root_tree(0x00400064);
  cm_model_apb_write(0x020, 0xFFFFFFF0u, 0xF, 0, 1);
  cm_model_apb_write(0x024, 0xFFFF, 0xF, 0, 1);
  cm_model_apb_write(0x008, 1, 0xF, 0, 1);
  cm_model_sync(150);

  // A write at the sync edge itself is too late for that load
  cm_model_apb_write(0x020, 0, 0xF, 150, 0);
  run_samples(delay, 1, 1600);

  CHECK_EQ("record after sync", cm_model_next_record(words, &hold, &issue), 1);
  // TS(154) = 2^48 - 16, so TS(203) wraps to 33 and the base is 31
  CHECK_EQ("time base after sync load and wrap", (word64(words, 1) >> 4), 31);
  CHECK_EQ("stamp unchanged by sync", (word64(words, 0) >> 48) & 0x1FFF, 203);
  CHECK_EQ("strobe unchanged by sync", cm_model_next_strobe(&ch, &class_id, &edge) && edge == 1227,
           1);
}


// ============================================================================
// Trigger states and dead-period losses
// ============================================================================
// Channel 0 with T = 1 and L = 1024, so DT = 64. Sample m arrives at edge
// 2m + 1, so a trigger at sample m has stamp 2m + 1.
static void start_channel(uint32_t trigger, uint32_t pileup, uint32_t dead_time) {
  cm_model_reset();
  cm_model_apb_write(0x400, 0x241, 0xF, 0, 1);
  cm_model_apb_write(0x408, trigger, 0xF, 0, 1);
  cm_model_apb_write(0x40C, pileup, 0xF, 0, 1);
  cm_model_apb_write(0x410, dead_time, 0xF, 0, 1);
  load_root_tree(0x00400064);
  cm_model_apb_write(0x008, 1, 0xF, 0, 1);
}

static void drain_records(int64_t *stamps, int max, int *count) {
  uint32_t words[10];
  int64_t  hold, issue;

  *count = 0;
  while (cm_model_next_record(words, &hold, &issue)) {
    if (*count < max) {
      stamps[*count] = (int64_t)((word64(words, 0) >> 48) & 0x1FFF);
    }
    (*count)++;
  }
}

static void case_trigger_states(void) {
  static const int delay[16] = {0};
  static const int64_t tail_pulse[]   = {104};
  static const int64_t late_edge[]    = {130};
  static const int64_t step_pulses[]  = {300, 500};
  static const int64_t wait_pulses[]  = {200, 286, 700};
  static const int64_t rearm_pulse[]  = {287};
  int64_t stamps[4];
  int     count;

  // Second pulse at +4: y never falls below REARM, the rising edge at 105 is
  // still a loss
  waveform(-1, 0, 1, tail_pulse);
  start_channel(0x00320064, 100, 0);
  run_samples(delay, 1, 2000);
  CHECK_EQ("tail pulse in DEAD: triggers", cm_model_counter(0, 0), 1);
  CHECK_EQ("tail pulse in DEAD: losses", cm_model_counter(0, 1), 1);
  drain_records(stamps, 4, &count);
  CHECK_EQ("tail pulse in DEAD: records", count, 1);

  // PU_THR 250: the first pulse's own edge is sample 102, after its trigger
  // at 101, and is not a loss; the edge at 131 is
  waveform(-1, 0, 1, late_edge);
  start_channel(0x00320064, 250, 0);
  run_samples(delay, 1, 2000);
  CHECK_EQ("own edge after trigger: triggers", cm_model_counter(0, 0), 1);
  CHECK_EQ("own edge after trigger: losses", cm_model_counter(0, 1), 1);
  drain_records(stamps, 4, &count);
  CHECK_EQ("own edge after trigger: stamp", stamps[0], 203);

  // DC step of 60 at sample 100 with REARM_TIMEOUT 0: one trigger, the step
  // is its own edge, and the channel stays in WAIT_REARM, so both pulses on
  // the step are losses
  waveform(100, 60, 2, step_pulses);
  start_channel(0x00190032, 40, 0);
  run_samples(delay, 1, 2400);
  CHECK_EQ("step, no timeout: triggers", cm_model_counter(0, 0), 1);
  CHECK_EQ("step, no timeout: losses", cm_model_counter(0, 1), 2);
  drain_records(stamps, 4, &count);
  CHECK_EQ("step, no timeout: stamp of the step", stamps[0], 201);

  // REARM_TIMEOUT 100: DEAD 101 .. 163, WAIT_REARM 164 .. 263, RECOVER from
  // 264, the tracker moves from 272 and y falls to 23 at 287, so sample 288 is
  // ARMED. A pulse at 200 (WAIT_REARM) and one at 286, whose edge at 287
  // keeps y above REARM, are losses; the pulse at 700 triggers.
  waveform(100, 60, 3, wait_pulses);
  start_channel(0x00190032, 40, 100 << 16);
  run_samples(delay, 1, 3000);
  CHECK_EQ("step, timeout 100: triggers", cm_model_counter(0, 0), 2);
  CHECK_EQ("step, timeout 100: losses", cm_model_counter(0, 1), 2);
  drain_records(stamps, 4, &count);
  CHECK_EQ("step, timeout 100: records", count, 2);
  CHECK_EQ("step, timeout 100: stamp after recovery", stamps[1], 2 * 701 + 1);

  // The same step with a pulse at 287: ARMED at 288, trigger at 288
  waveform(100, 60, 1, rearm_pulse);
  start_channel(0x00190032, 40, 100 << 16);
  run_samples(delay, 1, 2400);
  CHECK_EQ("step, first armed sample: triggers", cm_model_counter(0, 0), 2);
  CHECK_EQ("step, first armed sample: losses", cm_model_counter(0, 1), 0);
  drain_records(stamps, 4, &count);
  CHECK_EQ("step, first armed sample: stamp", stamps[1], 2 * 288 + 1);

  // Timeout field decoded and read back
  {
    uint32_t value;
    cm_model_apb_read(0x410, &value);
    CHECK_EQ("CH_DEAD_TIME with REARM_TIMEOUT 100", value, 100 << 16);
  }
  waveform(-1, 0, 0, NULL);
}


// ============================================================================
// Model banks
// ============================================================================
static uint32_t swap_reg(int addr, int64_t edge) {
  uint32_t value = 0;
  cm_model_swap_read(addr, edge, edge, &value);
  return value;
}

static void case_banks(void) {
  uint32_t value;
  int64_t  edge;
  int64_t  first, last;
  int      features[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  int      score;

  // Both pages while idle, bank 1 through BANK_SEL
  cm_model_reset();
  CHECK_EQ("TREE_MAX 4", cm_model_apb_write(0x064, 4, 0xF, 0, 1), 0);
  cm_model_apb_write(0x8000, 0x00100000, 0xF, 0, 1);
  cm_model_apb_write(0x8100, 0x00070005, 0xF, 0, 1);
  cm_model_apb_write(0x01C, 100, 0xF, 0, 1);
  CHECK_EQ("BANK_SEL 1", cm_model_apb_write(0x068, 1, 0xF, 0, 1), 0);
  cm_model_apb_write(0x8000, 0x00100000, 0xF, 0, 1);
  cm_model_apb_write(0x8100, 0xFFFF0009, 0xF, 0, 1);
  CHECK_EQ("bank 1 MODEL 3", cm_model_apb_write(0x018, 3, 0xF, 0, 1), 0);
  CHECK_EQ("TREE_MAX below bank 1's T_b refused", cm_model_apb_write(0x064, 2, 0xF, 0, 1), 1);
  CHECK_EQ("bank 1 MODEL 5 above TREE_MAX refused", cm_model_apb_write(0x018, 5, 0xF, 0, 1), 1);
  cm_model_apb_write(0x01C, 0xFFFF, 0xF, 0, 1);
  cm_model_apb_write(0x428, 0xFFFFFF, 0xF, 0, 1);
  cm_model_apb_read(0x018, &value);
  CHECK_EQ("MODEL reads bank 1", value, 3);
  cm_model_apb_write(0x068, 0, 0xF, 0, 1);
  cm_model_apb_read(0x018, &value);
  CHECK_EQ("MODEL reads bank 0", value, 1);
  cm_model_apb_read(0x428, &value);
  CHECK_EQ("threshold of bank 0", value, 0);
  cm_model_apb_read(0x8100, &value);
  CHECK_EQ("leaf pair of bank 0", value, 0x00070005);

  // Every node branches right, so each tree adds the high leaf of pair 31
  // (unwritten, 0) except tree 0, whose pair 0 is never reached.
  CHECK_EQ("bank 0 eval class", cm_model_eval_bank(features, 0, 0, &score), 1);
  CHECK_EQ("bank 0 score is its base", score, 100);
  cm_model_eval_bank(features, 0, 1, &score);
  CHECK_EQ("bank 1 score is its base", score, -1);
  CHECK_EQ("bank 1 class against threshold -1", cm_model_eval_bank(features, 0, 1, &score), 1);

  // Arm at edge 100 for S = 1000: swap edge 1000
  CHECK_EQ("SWAP_LO", cm_model_apb_write(0x070, 1000, 0xF, 90, 1), 0);
  CHECK_EQ("ARM", cm_model_apb_write(0x06C, 1, 0xF, 100, 1), 0);
  CHECK_EQ("ARM reads 0 at the write edge", swap_reg(0x06C, 100), 0);
  CHECK_EQ("ARM reads 1 after it", swap_reg(0x06C, 101), 1);
  CHECK_EQ("SWAP_LO refused while armed", cm_model_apb_write(0x070, 5, 0xF, 200, 1), 1);
  for (edge = 0; edge < 1010; edge++) {
    cm_model_advance(edge);
  }
  CHECK_EQ("swap count", cm_model_swap_count(), 1);
  CHECK_EQ("swap edge at S", cm_model_swap_edge(0), 1000);
  CHECK_EQ("pulse at S - 1 is bank 0", cm_model_pulse_bank(999), 0);
  CHECK_EQ("pulse at S is bank 1", cm_model_pulse_bank(1000), 1);
  CHECK_EQ("ARM reads 1 at e_s + 2", swap_reg(0x06C, 1002), 1);
  CHECK_EQ("ARM reads 0 at e_s + 3", swap_reg(0x06C, 1003), 0);
  CHECK_EQ("BANK_STATUS at e_s + 2", swap_reg(0x078, 1002), 0x10);
  CHECK_EQ("BANK_STATUS at e_s + 3, idle all along", swap_reg(0x078, 1003), 0x61);
  CHECK_EQ("BANK_STATUS at e_s + 4, idle all along", swap_reg(0x078, 1004), 0x41);
  CHECK_EQ("drain ended by idle", cm_model_drain_end(0, &first, &last), 2);
  CHECK_EQ("first STANDBY edge", last, 1004);
  CHECK_EQ("BANK_DRAINED", cm_model_drained(1004, 1004), 1);

  // A disarm whose next edge is the swap edge is too late
  cm_model_apb_write(0x070, 2000, 0xF, 1100, 1);
  cm_model_apb_write(0x06C, 1, 0xF, 1200, 1);
  CHECK_EQ("disarm at e_s - 1 accepted", cm_model_apb_write(0x06C, 0, 0xF, 1999, 1), 0);
  CHECK_EQ("disarm at e_s - 1 is too late", cm_model_last_disarm(&edge), 3);
  CHECK_EQ("swap made", cm_model_swap_count(), 2);
  CHECK_EQ("pulse at 2000 is bank 0 again", cm_model_pulse_bank(2000), 0);

  // A disarm two edges ahead cancels
  cm_model_apb_write(0x070, 3000, 0xF, 2100, 1);
  cm_model_apb_write(0x06C, 1, 0xF, 2200, 1);
  CHECK_EQ("disarm at e_s - 2 accepted", cm_model_apb_write(0x06C, 0, 0xF, 2998, 1), 0);
  CHECK_EQ("disarm at e_s - 2 cancels", cm_model_last_disarm(&edge), 4);
  CHECK_EQ("ARM reads 1 at x + 1", swap_reg(0x06C, 2999), 1);
  CHECK_EQ("ARM reads 0 at x + 2", swap_reg(0x06C, 3000), 0);
  CHECK_EQ("no third swap", cm_model_swap_count(), 2);

  // A swap time more than 2^47 ahead is taken as passed
  cm_model_apb_write(0x070, 0x00002000, 0xF, 3100, 1);
  cm_model_apb_write(0x074, 0x8000, 0xF, 3100, 1);
  cm_model_apb_write(0x06C, 1, 0xF, 3200, 1);
  for (edge = 1010; edge < 3300; edge++) {
    cm_model_advance(edge);
  }
  CHECK_EQ("passed swap time swaps at x + 1", cm_model_swap_edge(2), 3201);

  // While running: the active bank's page is refused, and ARM is refused
  // while the old bank drains
  cm_model_reset();
  cm_model_apb_write(0x400, 0x241, 0xF, 0, 1);
  CHECK_EQ("RUN", cm_model_apb_write(0x008, 1, 0xF, 10, 1), 0);
  CHECK_EQ("bank 0 page refused while running", cm_model_apb_write(0x01C, 1, 0xF, 20, 0), 1);
  cm_model_apb_write(0x068, 1, 0xF, 30, 0);
  CHECK_EQ("standby bank 1 page accepted", cm_model_apb_write(0x01C, 1, 0xF, 40, 0), 0);
  CHECK_EQ("standby bank 1 window read allowed", cm_model_apb_read_error(0x8000, 0), 0);
  cm_model_apb_write(0x070, 500, 0xF, 50, 0);
  cm_model_apb_write(0x06C, 1, 0xF, 60, 0);
  CHECK_EQ("bank 1 page refused while armed", cm_model_apb_write(0x01C, 2, 0xF, 70, 0), 1);
  for (edge = 0; edge < 600; edge++) {
    cm_model_advance(edge);
  }
  CHECK_EQ("BANK_STATUS while draining", swap_reg(0x078, 600), 0x61);
  CHECK_EQ("ARM refused while bank 0 drains", cm_model_apb_write(0x06C, 1, 0xF, 610, 0), 1);
  cm_model_apb_write(0x068, 0, 0xF, 620, 0);
  CHECK_EQ("draining bank 0 window read refused", cm_model_apb_read_error(0x8000, 0), 1);
  for (; edge < 1600; edge++) {
    cm_model_advance(edge);
  }
  CHECK_EQ("running drain ends after L edges", cm_model_drain_end(0, &first, &last), 1);
  CHECK_EQ("first STANDBY edge e_s + L + 3", last, 500 + 1024 + 3);
  CHECK_EQ("BANK_STATUS after the drain", swap_reg(0x078, 1527), 0x41);
  CHECK_EQ("BANK_DRAINED after the drain", cm_model_drained(1527, 1527), 1);
  CHECK_EQ("BANK_DRAINED not before", cm_model_drained(1526, 1526), 0);
}

// Writes whose transfers meet a change of bank state, ARM or IDLE. Either
// outcome the block gives is taken when an edge of the transfer allows it.
static int64_t bank_edge;

static void bank_until(int64_t edge) {
  for (; bank_edge < edge; bank_edge++) {
    cm_model_advance(bank_edge);
  }
}

static int bank_seen_write(int addr, uint32_t data, int64_t setup, int64_t done, int error,
                           int idle) {
  bank_until(done);
  cm_model_apb_transfer(setup, error, 0);
  return cm_model_apb_write(addr, data, 0xF, done, idle);
}

static void case_bank_transfers(void) {
  uint32_t value;

  // Running, bank 1 selected and armed for S = 500: ARM reads 0 and bank 0
  // drains from 503, and bank 0 is STANDBY from 1527
  cm_model_reset();
  bank_edge = 0;
  cm_model_apb_write(0x400, 0x241, 0xF, 0, 1);
  CHECK_EQ("RUN", cm_model_apb_write(0x008, 1, 0xF, 10, 1), 0);
  cm_model_apb_write(0x068, 1, 0xF, 30, 0);
  cm_model_apb_write(0x070, 500, 0xF, 50, 0);
  CHECK_EQ("ARM", cm_model_apb_write(0x06C, 1, 0xF, 60, 0), 0);

  // ARM = 1 at the swap edge: changes nothing before 503, refused from it
  CHECK_EQ("ARM over 497 to 500, refused by the block, accepted",
           bank_seen_write(0x06C, 1, 497, 500, 1, 0), 0);
  CHECK_EQ("ARM over 500 to 503, refused by the block", bank_seen_write(0x06C, 1, 500, 503, 1, 0),
           1);
  CHECK_EQ("ARM over 500 to 503, accepted by the block", bank_seen_write(0x06C, 1, 500, 503, 0, 0),
           0);
  CHECK_EQ("the accepted ARM changes nothing", swap_reg(0x06C, 504), 0);
  CHECK_EQ("ARM over 503 to 506, accepted by the block, refused",
           bank_seen_write(0x06C, 1, 503, 506, 0, 0), 1);
  CHECK_EQ("one swap", cm_model_swap_count(), 1);

  // SWAP_LO at the swap edge, refused while ARM reads 1
  CHECK_EQ("SWAP_LO over 499 to 502, accepted by the block, refused",
           bank_seen_write(0x070, 700, 499, 502, 0, 0), 1);
  cm_model_apb_read(0x070, &value);
  CHECK_EQ("SWAP_LO kept", value, 500);

  // The new bank's page at the swap edge: ARM reads 1, then it is ACTIVE
  CHECK_EQ("bank 1 BASE_SCORE over 501 to 504, accepted by the block, refused",
           bank_seen_write(0x01C, 7, 501, 504, 0, 0), 1);

  // Bank 0's page at the end of the drain
  cm_model_apb_write(0x068, 0, 0xF, 1000, 0);
  CHECK_EQ("SWAP_LO far ahead", cm_model_apb_write(0x070, 0x100000, 0xF, 1010, 0), 0);
  CHECK_EQ("bank 0 BASE_SCORE over 1523 to 1526, accepted by the block, refused",
           bank_seen_write(0x01C, 5, 1523, 1526, 0, 0), 1);
  CHECK_EQ("bank 0 BASE_SCORE over 1524 to 1527, refused by the block",
           bank_seen_write(0x01C, 5, 1524, 1527, 1, 0), 1);
  cm_model_apb_read(0x01C, &value);
  CHECK_EQ("BASE_SCORE unchanged by the block's refusal", value, 0);
  CHECK_EQ("bank 0 BASE_SCORE over 1524 to 1527, accepted by the block",
           bank_seen_write(0x01C, 5, 1524, 1527, 0, 0), 0);
  cm_model_apb_read(0x01C, &value);
  CHECK_EQ("BASE_SCORE written", value, 5);
  CHECK_EQ("bank 0 MODEL 0 over 1524 to 1527 is a range error",
           bank_seen_write(0x018, 0, 1524, 1527, 1, 0), 1);

  // ARM = 1 at the end of the drain arms only when accepted
  CHECK_EQ("ARM over 1524 to 1527, refused by the block", bank_seen_write(0x06C, 1, 1524, 1527, 1, 0),
           1);
  CHECK_EQ("the refused ARM leaves ARM 0", swap_reg(0x06C, 1528), 0);
  CHECK_EQ("ARM over 1524 to 1527, accepted by the block",
           bank_seen_write(0x06C, 1, 1524, 1527, 0, 0), 0);
  CHECK_EQ("the accepted ARM arms from 1528", swap_reg(0x06C, 1528), 1);
  CHECK_EQ("SWAP_LO over 1530 to 1533, accepted by the block, refused",
           bank_seen_write(0x070, 5, 1530, 1533, 0, 0), 1);
  CHECK_EQ("disarm", cm_model_apb_write(0x06C, 0, 0xF, 1540, 0), 0);
  CHECK_EQ("ARM reads 0 from x + 2", swap_reg(0x06C, 1542), 0);

  // IDLE set after RUN = 0 at 1600: the active bank 1's page
  cm_model_apb_write(0x068, 1, 0xF, 1560, 0);
  CHECK_EQ("bank 1 BASE_SCORE over 1587 to 1590, RUN set, refused",
           bank_seen_write(0x01C, 9, 1587, 1590, 0, CMM_IDLE_RISING), 1);
  CHECK_EQ("RUN = 0", cm_model_apb_write(0x008, 0, 0xF, 1600, 0), 0);
  CHECK_EQ("bank 1 BASE_SCORE over 1603 to 1606 with IDLE clear, accepted by the block, refused",
           bank_seen_write(0x01C, 9, 1603, 1606, 0, CMM_IDLE_CLEAR), 1);
  CHECK_EQ("bank 1 BASE_SCORE over 1608 to 1611, IDLE rising, refused by the block",
           bank_seen_write(0x01C, 9, 1608, 1611, 1, CMM_IDLE_RISING), 1);
  CHECK_EQ("bank 1 BASE_SCORE over 1613 to 1616, IDLE rising, accepted by the block",
           bank_seen_write(0x01C, 9, 1613, 1616, 0, CMM_IDLE_RISING), 0);
  cm_model_apb_read(0x01C, &value);
  CHECK_EQ("bank 1 BASE_SCORE written", value, 9);
  bank_until(1620);
  cm_model_idle(1620);
  CHECK_EQ("bank 1 BASE_SCORE over 1625 to 1628 after IDLE seen, refused by the block, accepted",
           bank_seen_write(0x01C, 3, 1625, 1628, 1, CMM_IDLE_RISING), 0);

  // A drain ended by IDLE after RUN = 0 at 2100: swap to bank 0 at 2000
  CHECK_EQ("RUN again", cm_model_apb_write(0x008, 1, 0xF, 1700, 1), 0);
  cm_model_apb_write(0x070, 2000, 0xF, 1710, 0);
  CHECK_EQ("ARM for 2000", cm_model_apb_write(0x06C, 1, 0xF, 1720, 0), 0);
  CHECK_EQ("SWAP_LO far ahead again", bank_seen_write(0x070, 0x200000, 2047, 2050, 0, 0), 0);
  CHECK_EQ("ARM over 2080 to 2083 while running, accepted by the block, refused",
           bank_seen_write(0x06C, 1, 2080, 2083, 0, CMM_IDLE_RISING), 1);
  CHECK_EQ("RUN = 0 in the drain", bank_seen_write(0x008, 0, 2097, 2100, 0, 0), 0);
  CHECK_EQ("ARM over 2150 to 2153, drain end not placed, accepted by the block",
           bank_seen_write(0x06C, 1, 2150, 2153, 0, CMM_IDLE_RISING), 0);
  CHECK_EQ("armed from 2154", swap_reg(0x06C, 2154), 1);
  CHECK_EQ("disarm after the IDLE drain", cm_model_apb_write(0x06C, 0, 0xF, 2160, 0), 0);
  CHECK_EQ("two swaps", cm_model_swap_count(), 2);
}


// ============================================================================
// Model classes
// ============================================================================
// Every node of these trees branches right, so tree t adds its one leaf
// (the high half of pair 31) whatever the features
static void load_sum_tree(int tree, int leaf) {
  uint32_t window = 0x8000 + 0x200 * (uint32_t)tree;
  int      h;

  for (h = 0; h < 63; h++) {
    cm_model_apb_write((int)(window + 4 * h), 0x00100000, 0xF, 0, 1);
  }
  cm_model_apb_write((int)(window + 0x100 + 4 * 31), (uint32_t)(leaf & 0xFFFF) << 16, 0xF, 0, 1);
}

static void load_sum_model(const int *leaves, int trees, uint32_t classes, const int *base,
                           int threshold) {
  static const int base_addr[4] = {0x01C, 0x080, 0x084, 0x088};
  int              tree, k;

  cm_model_apb_write(0x064, 8, 0xF, 0, 1);
  for (tree = 0; tree < trees; tree++) {
    load_sum_tree(tree, leaves[tree]);
  }
  CHECK_EQ("MODEL of the class model", cm_model_apb_write(0x018, (uint32_t)trees, 0xF, 0, 1), 0);
  CHECK_EQ("CLASSES of the class model", cm_model_apb_write(0x07C, classes, 0xF, 0, 1), 0);
  for (k = 0; k < 4; k++) {
    cm_model_apb_write(base_addr[k], (uint32_t)base[k] & 0xFFFF, 0xF, 0, 1);
  }
  cm_model_apb_write(0x428, (uint32_t)threshold & 0xFFFFFF, 0xF, 0, 1);
}

static int decide(int flags, int *margin, int *model_class) {
  int features[8] = {0, 0, 0, 0, 0, 0, 0, 0};

  features[7] = flags;
  return cm_model_eval_multi(features, 0, 0, margin, model_class);
}

static void set_threshold(int threshold) {
  cm_model_apb_write(0x428, (uint32_t)threshold & 0xFFFFFF, 0xF, 0, 1);
}

static void case_class_registers(void) {
  uint32_t value;
  int      bank, k;

  cm_model_reset();
  cm_model_apb_read(0x004, &value);
  CHECK_EQ("VERSION", value, 0x00060000);
  for (bank = 0; bank < 2; bank++) {
    cm_model_apb_write(0x068, (uint32_t)bank, 0xF, 0, 1);
    cm_model_apb_read(0x07C, &value);
    CHECK_EQ(bank ? "bank 1 CLASSES reset" : "bank 0 CLASSES reset", value, 0x00002101);
    for (k = 0; k < 3; k++) {
      cm_model_apb_read(0x080 + 4 * k, &value);
      CHECK_EQ("BASE_SCORE_k reset", value, 0);
    }
  }
  cm_model_apb_write(0x068, 0, 0xF, 0, 1);

  // Range refusals while idle, nothing changed
  CHECK_EQ("CLASSES N = 0 refused", cm_model_apb_write(0x07C, 0x00002100, 0xF, 0, 1), 1);
  CHECK_EQ("CLASSES N = 5 refused", cm_model_apb_write(0x07C, 0x00002105, 0xF, 0, 1), 1);
  CHECK_EQ("CLASSES N = 7 refused", cm_model_apb_write(0x07C, 0x00002107, 0xF, 0, 1), 1);
  CHECK_EQ("CLASSES MAP_0 = 3 refused", cm_model_apb_write(0x07C, 0x00002301, 0xF, 0, 1), 1);
  CHECK_EQ("CLASSES MAP_2 = 3 refused", cm_model_apb_write(0x07C, 0x00003101, 0xF, 0, 1), 1);
  CHECK_EQ("CLASSES MAP_3 = 3 beyond N refused", cm_model_apb_write(0x07C, 0x0000E101, 0xF, 0, 1),
           1);
  cm_model_apb_read(0x07C, &value);
  CHECK_EQ("CLASSES unchanged after refusals", value, 0x00002101);

  // Unused bits ignored, strobes merged before the range check
  CHECK_EQ("CLASSES N = 4 with unused bits set", cm_model_apb_write(0x07C, 0xFFFF5AFC, 0xF, 0, 1),
           0);
  cm_model_apb_read(0x07C, &value);
  CHECK_EQ("CLASSES reads N and maps only", value, 0x00005A04);
  CHECK_EQ("CLASSES byte 0 write N = 2", cm_model_apb_write(0x07C, 0x00000002, 0x1, 0, 1), 0);
  cm_model_apb_read(0x07C, &value);
  CHECK_EQ("CLASSES after byte 0 write", value, 0x00005A02);
  CHECK_EQ("CLASSES byte 1 write of MAP_0 = 3 refused", cm_model_apb_write(0x07C, 0x0300, 0x2, 0, 1),
           1);
  cm_model_apb_read(0x07C, &value);
  CHECK_EQ("CLASSES after refused byte write", value, 0x00005A02);

  // Base scores are 16 bits, per bank
  cm_model_apb_write(0x080, 0x12348001, 0xF, 0, 1);
  cm_model_apb_write(0x084, 0x00007FFF, 0xF, 0, 1);
  cm_model_apb_write(0x088, 0x0000FFFF, 0xF, 0, 1);
  cm_model_apb_read(0x080, &value);
  CHECK_EQ("BASE_SCORE_1 readback", value, 0x8001);
  cm_model_apb_read(0x084, &value);
  CHECK_EQ("BASE_SCORE_2 readback", value, 0x7FFF);
  cm_model_apb_read(0x088, &value);
  CHECK_EQ("BASE_SCORE_3 readback", value, 0xFFFF);
  cm_model_apb_write(0x068, 1, 0xF, 0, 1);
  cm_model_apb_read(0x080, &value);
  CHECK_EQ("bank 1 BASE_SCORE_1 untouched", value, 0);
  cm_model_apb_read(0x07C, &value);
  CHECK_EQ("bank 1 CLASSES untouched", value, 0x00002101);
  CHECK_EQ("unmapped 0x008C read errs", cm_model_apb_read_error(0x08C, 1), 1);
  CHECK_EQ("CLASSES read while busy accepted", cm_model_apb_read_error(0x07C, 0), 0);

  // While running only the standby bank's page is written
  cm_model_reset();
  cm_model_apb_write(0x400, 0x241, 0xF, 0, 1);
  CHECK_EQ("RUN", cm_model_apb_write(0x008, 1, 0xF, 10, 1), 0);
  CHECK_EQ("active bank CLASSES refused", cm_model_apb_write(0x07C, 0x00002102, 0xF, 20, 0), 1);
  CHECK_EQ("active bank BASE_SCORE_3 refused", cm_model_apb_write(0x088, 5, 0xF, 20, 0), 1);
  cm_model_apb_read(0x07C, &value);
  CHECK_EQ("active bank CLASSES unchanged", value, 0x00002101);
  cm_model_apb_read(0x088, &value);
  CHECK_EQ("active bank BASE_SCORE_3 unchanged", value, 0);
  cm_model_apb_write(0x068, 1, 0xF, 30, 0);
  CHECK_EQ("standby bank CLASSES accepted", cm_model_apb_write(0x07C, 0x00002103, 0xF, 40, 0), 0);
  CHECK_EQ("standby bank CLASSES N = 0 refused", cm_model_apb_write(0x07C, 0x2100, 0xF, 50, 0), 1);
  cm_model_apb_read(0x07C, &value);
  CHECK_EQ("standby bank CLASSES readback", value, 0x00002103);
}

static void case_class_decision(void) {
  static const int one_leaves[3]   = {100, -30, 5};
  static const int one_base[4]     = {10, 0, 0, 0};
  static const int two_leaves[5]   = {100, 200, -50, 30, 7};
  static const int two_base[4]     = {0, -20, 0, 0};
  static const int short_leaves[2] = {40, 10};
  static const int short_base[4]   = {0, 5, 60, 0};
  static const int tie_leaves[3]   = {10, 25, 25};
  static const int even_leaves[3]  = {25, 25, 3};
  static const int zero_base[4]    = {0, 0, 0, 0};
  static const int four_leaves[7]  = {10, 20, 30, 40, 5, 15, -40};
  static const int four_base[4]    = {1, 2, 3, -4};
  int              margin, model_class;

  // n = 1, T = 3: s_0 = 10 + 100 - 30 + 5 = 85
  cm_model_reset();
  load_sum_model(one_leaves, 3, 0x00002101, one_base, 85);
  CHECK_EQ("n 1: m at threshold is neutron", decide(0, &margin, &model_class), 1);
  CHECK_EQ("n 1: margin is s_0", margin, 85);
  CHECK_EQ("n 1: model class 0", model_class, 0);
  set_threshold(86);
  CHECK_EQ("n 1: m one below threshold is gamma", decide(0, &margin, &model_class), 0);
  CHECK_EQ("n 1: gamma is model class 1", model_class, 1);
  CHECK_EQ("n 1: eval_bank score is m", cm_model_eval_bank((int[8]){0}, 0, 0, &margin), 0);
  CHECK_EQ("n 1: eval_bank margin", margin, 85);

  // n = 2, T = 5: s_0 = 100 - 50 + 7 = 57, s_1 = -20 + 200 + 30 = 210
  cm_model_reset();
  load_sum_model(two_leaves, 5, 0x00002102, two_base, -153);
  CHECK_EQ("n 2, T 5: m at threshold", decide(0, &margin, &model_class), 1);
  CHECK_EQ("n 2, T 5: margin s_0 - s_1", margin, -153);
  CHECK_EQ("n 2, T 5: model class 0", model_class, 0);
  set_threshold(-152);
  CHECK_EQ("n 2, T 5: m one below is gamma", decide(0, &margin, &model_class), 0);
  CHECK_EQ("n 2, T 5: model class 1", model_class, 1);

  // n = 3, T = 2: class 2 has no tree and keeps its base, s = 40, 15, 60
  cm_model_reset();
  load_sum_model(short_leaves, 2, 0x00002103, short_base, 0);
  CHECK_EQ("n 3, T 2: class 2 wins, pile-up by the map", decide(0, &margin, &model_class), 2);
  CHECK_EQ("n 3, T 2: margin 40 - 60", margin, -20);
  CHECK_EQ("n 3, T 2: model class 2", model_class, 2);

  // n = 3 ties: s = 10, 25, 25 goes to class 1, s = 25, 25, 3 to class 0
  cm_model_reset();
  load_sum_model(tie_leaves, 3, 0x00002103, zero_base, 0);
  CHECK_EQ("n 3 tie of 1 and 2: gamma", decide(0, &margin, &model_class), 0);
  CHECK_EQ("n 3 tie of 1 and 2: margin", margin, -15);
  CHECK_EQ("n 3 tie of 1 and 2: lowest class", model_class, 1);
  cm_model_reset();
  load_sum_model(even_leaves, 3, 0x00002103, zero_base, 0);
  CHECK_EQ("n 3 tie of 0 and 1: neutron", decide(0, &margin, &model_class), 1);
  CHECK_EQ("n 3 tie of 0 and 1: margin 0", margin, 0);
  CHECK_EQ("n 3 tie of 0 and 1: model class 0", model_class, 0);

  // n = 4, T = 7, map 0 gamma, 1 pile-up, 2 neutron, 3 neutron:
  // s_0 = 1 + 10 + 5 = 16, s_1 = 2 + 20 + 15 = 37, s_2 = 3 + 30 - 40 = -7,
  // s_3 = -4 + 40 = 36
  cm_model_reset();
  load_sum_model(four_leaves, 7, 0x00005804, four_base, -21);
  CHECK_EQ("n 4, T 7: m at threshold, gamma by the map", decide(0, &margin, &model_class), 0);
  CHECK_EQ("n 4, T 7: margin 16 - 37", margin, -21);
  CHECK_EQ("n 4, T 7: model class 0", model_class, 0);
  set_threshold(-20);
  CHECK_EQ("n 4, T 7: class 1 wins, pile-up by the map", decide(0, &margin, &model_class), 2);
  CHECK_EQ("n 4, T 7: model class 1", model_class, 1);
  CHECK_EQ("n 4, T 7: saturated flag", decide(1, &margin, &model_class), 3);
  CHECK_EQ("n 4, T 7: saturated keeps model class", model_class, 1);
  CHECK_EQ("n 4, T 7: saturated keeps margin", margin, -21);
  CHECK_EQ("n 4, T 7: pile-up flag", decide(2, &margin, &model_class), 2);
  CHECK_EQ("n 4, T 7: pile-up keeps model class", model_class, 1);
  cm_model_apb_write(0x088, (uint32_t)-3 & 0xFFFF, 0xF, 0, 1);
  CHECK_EQ("n 4 tie of 1 and 3: pile-up", decide(0, &margin, &model_class), 2);
  CHECK_EQ("n 4 tie of 1 and 3: lowest class", model_class, 1);
  cm_model_apb_write(0x088, (uint32_t)-2 & 0xFFFF, 0xF, 0, 1);
  CHECK_EQ("n 4, s_3 = 38: neutron by the map", decide(0, &margin, &model_class), 1);
  CHECK_EQ("n 4, s_3 = 38: model class 3", model_class, 3);
  CHECK_EQ("n 4, s_3 = 38: margin 16 - 38", margin, -22);

  // Bank 1 keeps its own classes: T = 1 on reset settings
  CHECK_EQ("bank 1 one-score model", cm_model_eval_multi((int[8]){0}, 0, 1, &margin, &model_class),
           1);
  CHECK_EQ("bank 1 model class 0", model_class, 0);
}

// One pulse (and one at sample 3000, after the histogram's reset clear) on a
// three-class model: s = 47, 10, 3 and threshold 50, so m = 37 and class 1
// wins, neutron by the map
static void run_class_pulses(uint32_t saturation, int64_t second) {
  static const int delay[16]  = {0};
  static const int leaves[3]  = {47, 10, 3};
  static const int base[4]    = {0, 0, 0, 0};
  const int64_t    pulses[1]  = {second};

  waveform(-1, 0, second > 0 ? 1 : 0, pulses);
  cm_model_reset();
  cm_model_apb_write(0x400, 0x241, 0xF, 0, 1);
  cm_model_apb_write(0x404, saturation, 0xF, 0, 1);
  cm_model_apb_write(0x42C, 0x003F0FFF, 0xF, 0, 1);
  load_sum_model(leaves, 3, 0x00002403, base, 50);
  CHECK_EQ("RUN with the class model", cm_model_apb_write(0x008, 1, 0xF, 0, 1), 0);
  run_samples(delay, 1, 8000);
  waveform(-1, 0, 0, NULL);
}

static void case_class_records(void) {
  uint32_t words[10];
  uint32_t wave[132];
  int64_t  hold, issue;
  uint64_t word;
  int      count;

  // Clean pulses
  run_class_pulses(0x3FFF0000, 3000);
  CHECK_EQ("class record", cm_model_next_record(words, &hold, &issue), 1);
  word = word64(words, 0);
  CHECK_EQ("class record decision neutron", (word >> 4) & 3, 1);
  CHECK_EQ("class record score is m", (word >> 24) & 0xFFFFFF, 37);
  CHECK_EQ("class record model class", (word >> 61) & 3, 1);
  CHECK_EQ("class record bit 63 clear", word >> 63, 0);
  CHECK_EQ("class record bits 60:48 stamp", (word >> 48) & 0x1FFF, 203);
  CHECK_EQ("class record flags clear", field21(word64(words, 4), 21) & 3, 0);
  CHECK_EQ("waveform entry", cm_model_next_wave(wave, &count), 1);
  word = word64(wave, 0);
  CHECK_EQ("waveform header model class", (word >> 61) & 3, 1);
  CHECK_EQ("waveform header N", (word >> 48) & 0x1FF, 64);
  CHECK_EQ("waveform header score is m", (word >> 24) & 0xFFFFFF, 37);
  CHECK_EQ("second class record", cm_model_next_record(words, &hold, &issue), 1);
  CHECK_EQ("second record after the clear", issue > 4096, 1);
  CHECK_EQ("histogram bins m = 37, E clamped to 63", cm_model_hist_bin(64 * 37 + 63), 1);
  CHECK_EQ("histogram does not bin s_0 = 47", cm_model_hist_bin(64 * 47 + 63), 0);

  // Saturated pulse, SAT_HIGH 1350 below the peak code 1400
  run_class_pulses(0x05460000, 0);
  CHECK_EQ("saturated record", cm_model_next_record(words, &hold, &issue), 1);
  word = word64(words, 0);
  CHECK_EQ("saturated record flag", field21(word64(words, 4), 21) & 1, 1);
  CHECK_EQ("saturated record decision", (word >> 4) & 3, 3);
  CHECK_EQ("saturated record model class", (word >> 61) & 3, 1);
  CHECK_EQ("saturated record score is m", (word >> 24) & 0xFFFFFF, 37);
  CHECK_EQ("saturated waveform entry", cm_model_next_wave(wave, &count), 1);
  CHECK_EQ("saturated waveform header model class", (word64(wave, 0) >> 61) & 3, 1);

  // Pile-up pulse, a second rising edge 20 samples into the long gate
  run_class_pulses(0x3FFF0000, PULSE_AT + 20);
  CHECK_EQ("pile-up record", cm_model_next_record(words, &hold, &issue), 1);
  word = word64(words, 0);
  CHECK_EQ("pile-up record flags", field21(word64(words, 4), 21) & 3, 2);
  CHECK_EQ("pile-up record decision", (word >> 4) & 3, 2);
  CHECK_EQ("pile-up record model class", (word >> 61) & 3, 1);
  CHECK_EQ("pile-up waveform entry", cm_model_next_wave(wave, &count), 1);
  CHECK_EQ("pile-up waveform header model class", (word64(wave, 0) >> 61) & 3, 1);
}

// ============================================================================
// Multiplicity analyzer
// ============================================================================
#define MSR_TS_BASE  1000
#define MSR_MAX      ((((uint64_t)1) << 48) - 1)
#define MSR_TRIGGERS 128
#define MSR_RA_SUM   129
#define MSR_A_SUM    130
#define MSR_EDGES    131
#define MSR_START_TS 132

// Edges are given in order, each with TS(k) = k + MSR_TS_BASE
static int64_t msr_next;

static void msr_reset(void) {
  cm_model_reset();
  msr_next = 0;
}

static void msr_until(int64_t last) {
  for (; msr_next <= last; msr_next++) {
    cm_msr_edge(msr_next, 0, 0, 0, 0, (uint64_t)(msr_next + MSR_TS_BASE));
  }
}

static void msr_strobes(int64_t edge, uint32_t neutron, uint32_t gamma, uint32_t pileup,
                        uint32_t saturated) {
  msr_until(edge - 1);
  cm_msr_edge(edge, neutron, gamma, pileup, saturated, (uint64_t)(edge + MSR_TS_BASE));
  msr_next = edge + 1;
}

static void msr_neutrons(int64_t edge, uint32_t channels) {
  msr_strobes(edge, channels, 0, 0, 0);
}

// A write through the block model that completes at `edge`
static int msr_write(int addr, uint32_t data, int strb, int64_t edge) {
  msr_until(edge);
  return cm_model_apb_write(addr, data, strb, edge, 1);
}

// The same write over edges setup to edge, with the PSLVERR the block gave
static int msr_seen_write(int addr, uint32_t data, int64_t setup, int64_t edge, int error) {
  msr_until(edge);
  cm_model_apb_transfer(setup, error, 0);
  return cm_model_apb_write(addr, data, 0xF, edge, 1);
}

static void msr_check_run(const char *name, int64_t n0, int64_t c0, int64_t u, int runs) {
  int64_t got_n0, got_c0, got_u;
  int     got_runs;
  char    label[64];

  cm_msr_run(&got_n0, &got_c0, &got_u, &got_runs);
  snprintf(label, sizeof(label), "%s: n0", name);
  CHECK_EQ(label, got_n0, n0);
  snprintf(label, sizeof(label), "%s: c0", name);
  CHECK_EQ(label, got_c0, c0);
  snprintf(label, sizeof(label), "%s: u", name);
  CHECK_EQ(label, got_u, u);
  snprintf(label, sizeof(label), "%s: runs", name);
  CHECK_EQ(label, got_runs, runs);
}

// Both histograms and the totals against the expected values, every bin named
// in `ra` and `a` as bin, count pairs ending with -1 and every other bin 0
static void msr_check_results(const char *name, const int64_t *ra, const int64_t *a,
                              const int64_t *totals) {
  int64_t expected[133];
  char    label[64];
  int     r;

  memset(expected, 0, sizeof(expected));
  for (; *ra >= 0; ra += 2) {
    expected[ra[0]] = ra[1];
  }
  for (; *a >= 0; a += 2) {
    expected[64 + a[0]] = a[1];
  }
  for (r = 0; r < 5; r++) {
    expected[128 + r] = totals[r];
  }
  for (r = 0; r < 133; r++) {
    if (r < 64) {
      snprintf(label, sizeof(label), "%s: R+A bin %d", name, r);
    } else if (r < 128) {
      snprintf(label, sizeof(label), "%s: A bin %d", name, r - 64);
    } else {
      static const char *const total_names[5] = {"TRIGGERS", "RA_SUM", "A_SUM", "EDGES",
                                                 "START_TS"};
      snprintf(label, sizeof(label), "%s: %s", name, total_names[r - 128]);
    }
    CHECK_EQ(label, cm_msr_result(r), expected[r]);
  }
}

static uint32_t msr_read(int addr, int *known) {
  uint32_t value;
  *known = cm_model_apb_read(addr, &value);
  return value;
}

// MSR_STATUS read by a transfer over edges setup to done, which returned
// `seen`
static uint32_t msr_seen_status(int64_t setup, int64_t done, uint32_t seen, int *known) {
  uint32_t value;

  msr_until(done - 1);
  cm_model_apb_transfer(setup, 0, seen);
  *known = cm_model_apb_read(0x204, &value);
  return value;
}

static void case_msr_reset(void) {
  uint32_t value;
  int      known;

  // Reset sweep from edge 0 to edge 79
  msr_reset();
  msr_read(0x204, &known);
  CHECK_EQ("MSR_STATUS before any edge not known", known, 0);
  CHECK_EQ("MSR_STATUS at edge 0", cm_msr_status(0), 0x003);
  CHECK_EQ("MSR_STATUS at edge 79", cm_msr_status(79), 0x003);
  CHECK_EQ("MSR_STATUS at edge 80", cm_msr_status(80), 0x000);
  CHECK_EQ("BUSY over edges 0 to 79", cm_msr_busy_window(0, 79), 1);
  CHECK_EQ("BUSY over edges 79 to 80", cm_msr_busy_window(79, 80), -1);
  CHECK_EQ("BUSY over edges 80 to 5000", cm_msr_busy_window(80, 5000), 0);

  // Register reset values and the map
  CHECK_EQ("MSR_CTRL reads 0", msr_read(0x200, &known), 0);
  CHECK_EQ("MSR_SELECT reset", msr_read(0x208, &known), 0x0002FFFF);
  CHECK_EQ("MSR_GATE reset", msr_read(0x20C, &known), 0x00400008);
  CHECK_EQ("MSR_DELAY reset", msr_read(0x210, &known), 0x00000800);
  CHECK_EQ("MSR_COUNT_LO reset", msr_read(0x214, &known), 0);
  CHECK_EQ("MSR_COUNT_HI reset", msr_read(0x218, &known), 0);
  CHECK_EQ("read 0x0200 mapped", cm_model_apb_read_error(0x200, 0), 0);
  CHECK_EQ("read 0x0218 mapped", cm_model_apb_read_error(0x218, 0), 0);
  CHECK_EQ("read 0x021C unmapped", cm_model_apb_read_error(0x21C, 0), 1);
  CHECK_EQ("read 0x03FC unmapped", cm_model_apb_read_error(0x3FC, 1), 1);
  CHECK_EQ("read 0x0800 mapped", cm_model_apb_read_error(0x800, 0), 0);
  CHECK_EQ("read 0x0C24 mapped", cm_model_apb_read_error(0xC24, 0), 0);
  CHECK_EQ("read 0x0C28 unmapped", cm_model_apb_read_error(0xC28, 1), 1);
  CHECK_EQ("read 0x3FFC unmapped", cm_model_apb_read_error(0x3FFC, 1), 1);
  CHECK_EQ("read 0x0202 unaligned", cm_model_apb_read_error(0x202, 1), 1);
  CHECK_EQ("IRQ_ENABLE write of every bit", cm_model_apb_write(0x034, 0xFFFFFFFF, 0xF, 0, 1), 0);
  cm_model_apb_read(0x034, &value);
  CHECK_EQ("IRQ_ENABLE has GAIN_LIMIT at bit 15", value, 0xFFFF);

  // Refusals of the sweep and read-only addresses
  CHECK_EQ("START over edges 78 to 79 refused", msr_write(0x200, 1, 0xF, 79), 1);
  CHECK_EQ("START in the sweep raises CFG_ERROR", cm_msr_cfg_error(), 1);
  CHECK_EQ("MSR_STATUS write refused", cm_model_apb_write(0x204, 0, 0xF, 81, 1), 1);
  CHECK_EQ("MSR_STATUS write raises no CFG_ERROR", cm_msr_cfg_error(), 0);
  CHECK_EQ("window low word write refused", cm_model_apb_write(0x800, 1, 0xF, 81, 1), 1);
  CHECK_EQ("window high word write refused", cm_model_apb_write(0xC24, 1, 0xF, 81, 1), 1);
  CHECK_EQ("write 0x021C refused", cm_model_apb_write(0x21C, 1, 0xF, 81, 1), 1);
  CHECK_EQ("no run after the refusal", cm_msr_status(82), 0);

  // First start, at reset settings, stopped while FILLING
  CHECK_EQ("START over edges 81 to 82 accepted", msr_write(0x200, 1, 0xF, 82), 0);
  CHECK_EQ("START accepted raises no CFG_ERROR", cm_msr_cfg_error(), 0);
  msr_check_run("run after reset", 83, 83 + 2048 + 64, -1, 1);
  CHECK_EQ("MSR_STATUS at the start edge", cm_msr_status(82), 0x000);
  CHECK_EQ("MSR_STATUS at n0", cm_msr_status(83), 0x005);
  CHECK_EQ("STOP while FILLING accepted", msr_write(0x200, 2, 0xF, 100), 0);
  msr_check_run("stopped run after reset", 83, 2195, 101, 1);
  msr_until(148);
  CHECK_EQ("DRAINING at u + 47", cm_msr_status(148), 0x011);
  CHECK_EQ("no MSR_DONE at u + 47", cm_msr_done_count(), 0);
  msr_until(149);
  CHECK_EQ("IDLE and DONE at u + 48", cm_msr_status(149), 0x100);
  CHECK_EQ("MSR_DONE at u + 48", cm_msr_done_count(), 1);
  CHECK_EQ("no edge counted", cm_msr_result(MSR_EDGES), 0);
  msr_until(160);
  CHECK_EQ("MSR_STATUS read while idle", msr_read(0x204, &known), 0x100);
  CHECK_EQ("MSR_STATUS read while idle known", known, 1);

  // A 48-bit count time
  CHECK_EQ("MSR_COUNT_LO 5", msr_write(0x214, 5, 0xF, 170), 0);
  CHECK_EQ("MSR_COUNT_HI 0x12345 keeps 16 bits", msr_write(0x218, 0x12345, 0xF, 172), 0);
  CHECK_EQ("MSR_COUNT_HI readback", msr_read(0x218, &known), 0x2345);
  CHECK_EQ("START with a 48-bit count", msr_write(0x200, 1, 0xF, 174), 0);
  msr_check_run("48-bit count", 175, 175 + 2112, 175 + 2112 + ((int64_t)0x2345 << 32) + 5, 2);
  CHECK_EQ("STOP while COUNTING", msr_write(0x200, 2, 0xF, 2300), 0);
  msr_check_run("48-bit count stopped", 175, 2287, 2301, 2);
  msr_until(2400);
  CHECK_EQ("EDGES of the stopped run", cm_msr_result(MSR_EDGES), 2300 - 2287 + 1);
  CHECK_EQ("START_TS of the stopped run", cm_msr_result(MSR_START_TS), 2287 + MSR_TS_BASE);
}

static void case_msr_same_edge(void) {
  static const int64_t ra[] = {1, 2, 2, 3, 3, 1, -1};
  static const int64_t a[]  = {0, 1, 1, 5, -1};
  static const int64_t totals[5] = {6, 11, 5, 10, 109 + MSR_TS_BASE};
  int                  known;

  // P = 0, G = 3, D = 5, ten edges, channels 0 to 7, gamma and neutron
  msr_reset();
  CHECK_EQ("MSR_GATE P = 0, G = 3", msr_write(0x20C, 0x00030000, 0xF, 90), 0);
  CHECK_EQ("MSR_DELAY 5", msr_write(0x210, 5, 0xF, 92), 0);
  CHECK_EQ("MSR_COUNT_LO 10", msr_write(0x214, 10, 0xF, 94), 0);
  CHECK_EQ("MSR_SELECT", msr_write(0x208, 0xFFF300FF, 0xF, 96), 0);
  CHECK_EQ("MSR_SELECT readback", msr_read(0x208, &known), 0x000300FF);
  CHECK_EQ("START at edge 100", msr_write(0x200, 1, 0xF, 100), 0);
  msr_check_run("same-edge run", 101, 109, 119, 1);

  // Events at n0 are never inside a gate; ch 8, pile-up and saturated do not count
  msr_strobes(101, 0x0001, 0x0002, 0x0004, 0);
  msr_strobes(102, 0x0108, 0, 0, 0);
  msr_until(108);
  CHECK_EQ("FILLING at c0 - 1", cm_msr_status(108), 0x005);
  msr_strobes(109, 0x0003, 0x0004, 0x0020, 0x0010);
  CHECK_EQ("COUNTING at c0", cm_msr_status(109), 0x009);
  msr_strobes(111, 0, 0x0080, 0, 0);
  msr_strobes(118, 0x0060, 0, 0, 0);
  CHECK_EQ("COUNTING at the last counted edge", cm_msr_status(118), 0x009);
  msr_neutrons(119, 0x000F);
  CHECK_EQ("DRAINING at u", cm_msr_status(119), 0x011);
  msr_check_results("same edge", ra, a, totals);

  // Results at earlier edges
  CHECK_EQ("TRIGGERS up to edge 108", cm_msr_result_at(MSR_TRIGGERS, 108), 0);
  CHECK_EQ("TRIGGERS up to edge 109", cm_msr_result_at(MSR_TRIGGERS, 109), 3);
  CHECK_EQ("TRIGGERS up to edge 117", cm_msr_result_at(MSR_TRIGGERS, 117), 4);
  CHECK_EQ("TRIGGERS up to edge 118", cm_msr_result_at(MSR_TRIGGERS, 118), 6);
  CHECK_EQ("EDGES up to edge 109", cm_msr_result_at(MSR_EDGES, 109), 1);
  CHECK_EQ("R+A bin 3 up to edge 110", cm_msr_result_at(3, 110), 0);
  CHECK_EQ("R+A bin 3 up to edge 111", cm_msr_result_at(3, 111), 1);
  CHECK_EQ("START_TS up to edge 108", cm_msr_result_at(MSR_START_TS, 108), 0);

  // Window reads, exact only once IDLE
  msr_until(166);
  CHECK_EQ("DRAINING at u + 47", cm_msr_status(166), 0x011);
  CHECK_EQ("BUSY from n0 to u + 47", cm_msr_busy_window(101, 166), 1);
  CHECK_EQ("BUSY clear at the start edge", cm_msr_busy_window(100, 100), 0);
  CHECK_EQ("BUSY ends at u + 48", cm_msr_busy_window(166, 167), -1);
  msr_read(0xC00, &known);
  CHECK_EQ("TRIGGERS read while DRAINING not known", known, 0);
  msr_until(167);
  CHECK_EQ("IDLE and DONE at u + 48", cm_msr_status(167), 0x100);
  msr_until(180);
  CHECK_EQ("TRIGGERS low word", msr_read(0xC00, &known), 6);
  CHECK_EQ("TRIGGERS low word known", known, 1);
  CHECK_EQ("TRIGGERS high word", msr_read(0xC04, &known), 0);
  CHECK_EQ("TRIGGERS high word known", known, 1);
  CHECK_EQ("R+A bin 2 low word", msr_read(0x810, &known), 3);
  CHECK_EQ("A bin 1 low word", msr_read(0x800 + 8 * 65, &known), 5);
  CHECK_EQ("START_TS low word", msr_read(0xC20, &known), 109 + MSR_TS_BASE);
}

static void case_msr_gate_one(void) {
  static const int64_t ra_one[] = {0, 3, 1, 3, 2, 1, -1};
  static const int64_t a_one[]  = {0, 1, 1, 1, 2, 3, 3, 2, -1};
  static const int64_t totals_one[5] = {7, 5, 13, 5, 105 + MSR_TS_BASE};
  static const int64_t ra_two[] = {0, 6, 1, 6, 2, 2, -1};
  static const int64_t a_two[]  = {0, 2, 1, 2, 2, 6, 3, 4, -1};
  static const int64_t totals_two[5] = {14, 10, 26, 10, 165 + MSR_TS_BASE};
  static const int64_t none[]   = {-1};
  int                  run;

  // G = 1 and D = P + G = 3, counted until a stop
  msr_reset();
  CHECK_EQ("MSR_GATE P = 2, G = 1", msr_write(0x20C, 0x00010002, 0xF, 90), 0);
  CHECK_EQ("MSR_DELAY 3 = P + G", msr_write(0x210, 3, 0xF, 92), 0);
  for (run = 0; run < 2; run++) {
    int64_t shift = 60 * run;
    CHECK_EQ("START", msr_write(0x200, 1, 0xF, 100 + shift), 0);
    CHECK_EQ(run ? "DONE at the second start edge" : "no DONE at the first start edge",
             cm_msr_status(100 + shift), run ? 0x100 : 0x000);
    CHECK_EQ("FILLING at n0 clears DONE", cm_msr_status(101 + shift), 0x005);
    msr_neutrons(102 + shift, 0x0001);
    msr_neutrons(103 + shift, 0x0003);
    msr_neutrons(105 + shift, 0x0004);
    msr_neutrons(106 + shift, 0x0070);
    msr_neutrons(107 + shift, 0x8000);
    msr_neutrons(109 + shift, 0x0300);
    CHECK_EQ("STOP at edge 109 while COUNTING", msr_write(0x200, 2, 0xF, 109 + shift), 0);
    msr_neutrons(110 + shift, 0x001F);
    CHECK_EQ("DRAINING at the edge after the stop", cm_msr_status(110 + shift), 0x011);
    msr_until(158 + shift);
    CHECK_EQ("IDLE at u + 48", cm_msr_status(158 + shift), 0x100);
    CHECK_EQ("MSR_DONE count", cm_msr_done_count(), run + 1);
  }
  int64_t cleared[5] = {0, 0, 0, 0, 0};

  msr_check_run("second run", 161, 165, 170, 2);
  msr_check_results("two runs", ra_two, a_two, totals_two);
  CHECK_EQ("TRIGGERS after the first run", cm_msr_result_at(MSR_TRIGGERS, 160), totals_one[0]);
  CHECK_EQ("RA_SUM after the first run", cm_msr_result_at(MSR_RA_SUM, 160), totals_one[1]);
  CHECK_EQ("A_SUM after the first run", cm_msr_result_at(MSR_A_SUM, 160), totals_one[2]);
  CHECK_EQ("A bin 2 after the first run", cm_msr_result_at(64 + 2, 160), a_one[5]);
  CHECK_EQ("R+A bin 0 after the first run", cm_msr_result_at(0, 160), ra_one[1]);
  CHECK_EQ("START_TS after the first run", cm_msr_result_at(MSR_START_TS, 160), totals_one[4]);

  // Clear, with its sweep from x + 1 to x + 80
  CHECK_EQ("CLEAR at edge 230", msr_write(0x200, 4, 0xF, 230), 0);
  cleared[4] = totals_two[4];
  msr_check_results("after the clear, START_TS kept", none, none, cleared);
  CHECK_EQ("TRIGGERS up to the clear edge", cm_msr_result_at(MSR_TRIGGERS, 230), 14);
  CHECK_EQ("TRIGGERS from the sweep", cm_msr_result_at(MSR_TRIGGERS, 231), 0);
  CHECK_EQ("DONE at the clear edge", cm_msr_status(230), 0x100);
  CHECK_EQ("CLEARING at x + 1", cm_msr_status(231), 0x003);
  CHECK_EQ("CLEARING at x + 80", cm_msr_status(310), 0x003);
  CHECK_EQ("IDLE at x + 81", cm_msr_status(311), 0x000);
  CHECK_EQ("BUSY from x + 1 to x + 80", cm_msr_busy_window(231, 310), 1);
  CHECK_EQ("BUSY starts at x + 1", cm_msr_busy_window(230, 231), -1);
  CHECK_EQ("BUSY ends at x + 81", cm_msr_busy_window(310, 311), -1);
  CHECK_EQ("BUSY clear at x + 81", cm_msr_busy_window(311, 311), 0);
  CHECK_EQ("START over x + 79 and x + 80 refused", msr_write(0x200, 1, 0xF, 310), 1);
  CHECK_EQ("START over x + 82 and x + 83 accepted", msr_write(0x200, 1, 0xF, 313), 0);
  msr_check_run("run after the clear", 314, 318, -1, 3);
}

static void case_msr_sixteen(void) {
  static const int64_t ra[] = {15, 32, 31, 32, 47, 32, 62, 15, 63, 32, -1};
  static const int64_t a[]  = {0, 80, 63, 63, -1};
  static const int64_t totals[5] = {143, 6178, 4800, 17, 117 + MSR_TS_BASE};
  int64_t              edge;

  // P = 0, G = 8, D = 8, seventeen edges
  msr_reset();
  CHECK_EQ("MSR_GATE P = 0, G = 8", msr_write(0x20C, 0x00080000, 0xF, 90), 0);
  CHECK_EQ("MSR_DELAY 8", msr_write(0x210, 8, 0xF, 92), 0);
  CHECK_EQ("MSR_COUNT_LO 17", msr_write(0x214, 17, 0xF, 94), 0);
  CHECK_EQ("START", msr_write(0x200, 1, 0xF, 100), 0);
  msr_check_run("sixteen-event run", 101, 117, 134, 1);

  // R+A 15, 31, 47, 63 and 79, then 15, 31, 47 and 62 with A of 80 and 64
  for (edge = 117; edge <= 121; edge++) {
    msr_neutrons(edge, 0xFFFF);
  }
  for (edge = 130; edge <= 132; edge++) {
    msr_neutrons(edge, 0xFFFF);
  }
  msr_neutrons(133, 0x7FFF);
  msr_neutrons(134, 0xFFFF);
  msr_until(200);
  msr_check_results("sixteen events", ra, a, totals);
}

static void case_msr_deepest(void) {
  static const int64_t ra[] = {2, 1, -1};
  static const int64_t a[]  = {1, 1, -1};
  static const int64_t totals[5] = {1, 2, 1, 1, 12387 + MSR_TS_BASE};

  // P = 1023, G = 4095, D = 8191, which takes MSR_DELAY first
  msr_reset();
  CHECK_EQ("MSR_GATE above D refused", msr_write(0x20C, 0x0FFF03FF, 0xF, 84), 1);
  CHECK_EQ("MSR_GATE above D raises CFG_ERROR", cm_msr_cfg_error(), 1);
  CHECK_EQ("MSR_DELAY 8191", msr_write(0x210, 8191, 0xF, 86), 0);
  CHECK_EQ("MSR_GATE P = 1023, G = 4095", msr_write(0x20C, 0x0FFF03FF, 0xF, 88), 0);
  CHECK_EQ("MSR_COUNT_LO 1", msr_write(0x214, 1, 0xF, 90), 0);
  CHECK_EQ("START", msr_write(0x200, 1, 0xF, 100), 0);
  msr_check_run("deepest run", 101, 12387, 12388, 1);

  // Edges 102 to 4196 in the A gate of c0, edges 7270 to 11364 in its R+A gate
  msr_neutrons(101, 0x0001);
  msr_neutrons(102, 0x0002);
  msr_neutrons(4197, 0x0004);
  msr_neutrons(7269, 0x0008);
  msr_neutrons(7270, 0x0010);
  msr_neutrons(11364, 0x0020);
  msr_neutrons(11365, 0x0040);
  msr_until(12386);
  CHECK_EQ("FILLING at c0 - 1", cm_msr_status(12386), 0x005);
  msr_neutrons(12387, 0x0080);
  msr_neutrons(12388, 0x0100);
  CHECK_EQ("DRAINING at u", cm_msr_status(12388), 0x011);
  msr_until(12436);
  CHECK_EQ("IDLE at u + 48", cm_msr_status(12436), 0x100);
  msr_check_results("deepest gates", ra, a, totals);
}

static void case_msr_stop_filling(void) {
  // A run of one edge sets START_TS
  msr_reset();
  CHECK_EQ("MSR_COUNT_LO 1", msr_write(0x214, 1, 0xF, 90), 0);
  CHECK_EQ("first START", msr_write(0x200, 1, 0xF, 100), 0);
  msr_check_run("one-edge run", 101, 2213, 2214, 1);
  msr_neutrons(2213, 0x0003);
  CHECK_EQ("STOP while DRAINING changes nothing", msr_write(0x200, 2, 0xF, 2220), 0);
  msr_check_run("one-edge run after a late stop", 101, 2213, 2214, 1);
  msr_until(2262);
  CHECK_EQ("IDLE at u + 48", cm_msr_status(2262), 0x100);
  CHECK_EQ("one-edge run EDGES", cm_msr_result(MSR_EDGES), 1);
  CHECK_EQ("one-edge run TRIGGERS", cm_msr_result(MSR_TRIGGERS), 2);
  CHECK_EQ("one-edge run R+A bin 0, P = 8", cm_msr_result(0), 2);
  CHECK_EQ("one-edge run START_TS", cm_msr_result(MSR_START_TS), 2213 + MSR_TS_BASE);

  // A stop on the last FILLING edge counts nothing
  CHECK_EQ("MSR_COUNT_LO 0", msr_write(0x214, 0, 0xF, 2270), 0);
  CHECK_EQ("second START", msr_write(0x200, 1, 0xF, 2280), 0);
  msr_check_run("stopped fill", 2281, 4393, -1, 2);
  msr_neutrons(2282, 0xFFFF);
  msr_neutrons(4392, 0x00FF);
  CHECK_EQ("STOP at c0 - 1", msr_write(0x200, 2, 0xF, 4392), 0);
  msr_neutrons(4393, 0x00FF);
  msr_check_run("stopped fill", 2281, 4393, 4393, 2);
  CHECK_EQ("FILLING at the stop edge", cm_msr_status(4392), 0x005);
  CHECK_EQ("DRAINING at c0", cm_msr_status(4393), 0x011);
  msr_until(4441);
  CHECK_EQ("IDLE at u + 48", cm_msr_status(4441), 0x100);
  CHECK_EQ("MSR_DONE for both runs", cm_msr_done_count(), 2);
  CHECK_EQ("stopped fill EDGES unchanged", cm_msr_result(MSR_EDGES), 1);
  CHECK_EQ("stopped fill TRIGGERS unchanged", cm_msr_result(MSR_TRIGGERS), 2);
  CHECK_EQ("stopped fill START_TS unchanged", cm_msr_result(MSR_START_TS), 2213 + MSR_TS_BASE);

  // A stop while IDLE changes nothing
  CHECK_EQ("STOP while IDLE", msr_write(0x200, 2, 0xF, 4450), 0);
  CHECK_EQ("DONE kept after a stop while IDLE", cm_msr_status(4451), 0x100);
  msr_check_run("after a stop while IDLE", 2281, 4393, 4393, 2);
}

static void case_msr_saturation(void) {
  int known;

  // P = 0, G = 1, D = 1, ten edges, from presets near 2^48 - 1
  msr_reset();
  CHECK_EQ("MSR_GATE P = 0, G = 1", msr_write(0x20C, 0x00010000, 0xF, 90), 0);
  CHECK_EQ("MSR_DELAY 1", msr_write(0x210, 1, 0xF, 92), 0);
  CHECK_EQ("MSR_COUNT_LO 10", msr_write(0x214, 10, 0xF, 94), 0);
  cm_msr_preset(MSR_TRIGGERS, MSR_MAX - 2);
  cm_msr_preset(MSR_EDGES, MSR_MAX - 5);
  cm_msr_preset(0, MSR_MAX - 1);
  CHECK_EQ("START", msr_write(0x200, 1, 0xF, 100), 0);
  msr_check_run("saturating run", 101, 103, 113, 1);

  // TRIGGERS reaches 2^48 - 1 at edge 103 and would pass it at edge 105
  msr_neutrons(103, 0x0003);
  CHECK_EQ("TRIGGERS reaches the limit", cm_msr_result(MSR_TRIGGERS), MSR_MAX);
  CHECK_EQ("no SATURATED at the limit", cm_msr_status(103), 0x009);
  msr_until(104);
  CHECK_EQ("no SATURATED at edge 104", cm_msr_status(104), 0x009);
  msr_neutrons(105, 0x0004);
  CHECK_EQ("SATURATED from the edge that passes", cm_msr_status(105), 0x209);

  // SATURATED may follow the passing update by up to 32 edges, and the run
  // drains from 113 to 160
  msr_until(135);
  msr_read(0x204, &known);
  CHECK_EQ("MSR_STATUS within 32 edges of the saturating edge not known", known, 0);
  CHECK_EQ("DRAINING without SATURATED over 136 and 137 allowed",
           msr_seen_status(136, 137, 0x011, &known), 0x011);
  CHECK_EQ("DRAINING without SATURATED over 138 and 139 not allowed",
           msr_seen_status(138, 139, 0x011, &known), 0x211);
  CHECK_EQ("DRAINING with SATURATED over 140 and 141 allowed",
           msr_seen_status(140, 141, 0x211, &known), 0x211);
  msr_until(142);
  CHECK_EQ("MSR_STATUS from 32 edges after the saturating edge", msr_read(0x204, &known), 0x211);
  CHECK_EQ("MSR_STATUS from 32 edges after the saturating edge known", known, 1);

  msr_until(161);
  CHECK_EQ("DONE and SATURATED at u + 48", cm_msr_status(161), 0x300);
  CHECK_EQ("TRIGGERS held", cm_msr_result(MSR_TRIGGERS), MSR_MAX);
  CHECK_EQ("EDGES held", cm_msr_result(MSR_EDGES), MSR_MAX);
  CHECK_EQ("R+A bin 0 at the limit", cm_msr_result(0), MSR_MAX);
  CHECK_EQ("R+A bin 1", cm_msr_result(1), 2);
  CHECK_EQ("A bin 0", cm_msr_result(64), 3);
  CHECK_EQ("RA_SUM", cm_msr_result(MSR_RA_SUM), 2);
  CHECK_EQ("A_SUM", cm_msr_result(MSR_A_SUM), 0);
  CHECK_EQ("EDGES one short of the limit", cm_msr_result_at(MSR_EDGES, 106), MSR_MAX - 1);
  CHECK_EQ("EDGES at the limit", cm_msr_result_at(MSR_EDGES, 107), MSR_MAX);

  // Window reads of a 48-bit value
  msr_until(230);
  CHECK_EQ("TRIGGERS low word", msr_read(0xC00, &known), 0xFFFFFFFF);
  CHECK_EQ("TRIGGERS high word", msr_read(0xC04, &known), 0xFFFF);
  CHECK_EQ("A bin 0 low word", msr_read(0x800 + 8 * 64, &known), 3);
  CHECK_EQ("high word of the last low word read", msr_read(0xC04, &known), 0);
  CHECK_EQ("MSR_STATUS read", msr_read(0x204, &known), 0x300);
  CHECK_EQ("MSR_STATUS read known", known, 1);

  // SATURATED stays over runs until a clear
  CHECK_EQ("second START", msr_write(0x200, 1, 0xF, 240), 0);
  CHECK_EQ("SATURATED kept while FILLING", cm_msr_status(241), 0x205);
  CHECK_EQ("STOP", msr_write(0x200, 2, 0xF, 242), 0);
  CHECK_EQ("CLEAR while DRAINING refused", msr_write(0x200, 4, 0xF, 290), 1);
  CHECK_EQ("CLEAR over u + 48 and u + 49", msr_write(0x200, 4, 0xF, 292), 0);
  CHECK_EQ("SATURATED at the clear edge", cm_msr_status(292), 0x300);
  CHECK_EQ("SATURATED cleared by the clear", cm_msr_status(293), 0x003);
  CHECK_EQ("TRIGGERS cleared", cm_msr_result(MSR_TRIGGERS), 0);
  msr_read(0xC00, &known);
  CHECK_EQ("TRIGGERS read while CLEARING not known", known, 0);
  msr_read(0xC04, &known);
  CHECK_EQ("high word after an unknown capture not known", known, 0);
}

static void case_msr_refusals(void) {
  int known;

  msr_reset();

  // MSR_CTRL with more than one command
  CHECK_EQ("START and STOP refused", msr_write(0x200, 0x3, 0xF, 100), 1);
  CHECK_EQ("START and STOP raise CFG_ERROR", cm_msr_cfg_error(), 1);
  CHECK_EQ("START and CLEAR refused", msr_write(0x200, 0x5, 0xF, 102), 1);
  CHECK_EQ("STOP and CLEAR refused", msr_write(0x200, 0x6, 0xF, 104), 1);
  CHECK_EQ("all three refused", msr_write(0x200, 0x7, 0xF, 106), 1);
  CHECK_EQ("all three raise CFG_ERROR", cm_msr_cfg_error(), 1);
  CHECK_EQ("START in byte 1 is no command", msr_write(0x200, 0x0101, 0x2, 108), 0);
  msr_check_run("after the refused commands", -1, -1, -1, 0);
  CHECK_EQ("still IDLE", cm_msr_status(110), 0);

  // MSR_GATE and MSR_DELAY ranges, after the strobes are merged
  CHECK_EQ("MSR_GATE byte 2 makes G = 0, refused", msr_write(0x20C, 0, 0x4, 110), 1);
  CHECK_EQ("MSR_GATE G = 0 raises CFG_ERROR", cm_msr_cfg_error(), 1);
  CHECK_EQ("MSR_GATE G = 0 refused", msr_write(0x20C, 0x00000008, 0xF, 112), 1);
  CHECK_EQ("MSR_GATE P + G = D + 1 refused", msr_write(0x20C, 0x040203FF, 0xF, 114), 1);
  CHECK_EQ("MSR_GATE unchanged", msr_read(0x20C, &known), 0x00400008);
  CHECK_EQ("MSR_GATE P + G = D accepted", msr_write(0x20C, 0xF40103FF, 0xF, 116), 0);
  CHECK_EQ("accepted write raises no CFG_ERROR", cm_msr_cfg_error(), 0);
  CHECK_EQ("MSR_GATE readback", msr_read(0x20C, &known), 0x040103FF);
  CHECK_EQ("MSR_DELAY below P + G refused", msr_write(0x210, 2047, 0xF, 118), 1);
  CHECK_EQ("MSR_DELAY below P + G raises CFG_ERROR", cm_msr_cfg_error(), 1);
  CHECK_EQ("MSR_DELAY unchanged", msr_read(0x210, &known), 2048);
  CHECK_EQ("MSR_DELAY keeps 13 bits", msr_write(0x210, 0xFFFFFFFF, 0xF, 120), 0);
  CHECK_EQ("MSR_DELAY readback", msr_read(0x210, &known), 8191);

  // Every busy refusal while FILLING
  CHECK_EQ("START", msr_write(0x200, 1, 0xF, 130), 0);
  msr_check_run("run for the refusals", 131, 131 + 8191 + 1025, -1, 1);
  CHECK_EQ("MSR_SELECT while BUSY refused", msr_write(0x208, 0x0001FFFF, 0xF, 140), 1);
  CHECK_EQ("MSR_SELECT while BUSY raises CFG_ERROR", cm_msr_cfg_error(), 1);
  CHECK_EQ("MSR_SELECT while BUSY, no strobe, refused", msr_write(0x208, 0, 0x0, 142), 1);
  CHECK_EQ("MSR_GATE while BUSY refused", msr_write(0x20C, 0x00400008, 0xF, 144), 1);
  CHECK_EQ("MSR_DELAY while BUSY refused", msr_write(0x210, 8000, 0xF, 146), 1);
  CHECK_EQ("MSR_COUNT_LO while BUSY refused", msr_write(0x214, 5, 0xF, 148), 1);
  CHECK_EQ("MSR_COUNT_HI while BUSY refused", msr_write(0x218, 5, 0xF, 150), 1);
  CHECK_EQ("MSR_COUNT_HI while BUSY raises CFG_ERROR", cm_msr_cfg_error(), 1);
  CHECK_EQ("START while BUSY refused", msr_write(0x200, 1, 0xF, 152), 1);
  CHECK_EQ("CLEAR while BUSY refused", msr_write(0x200, 4, 0xF, 154), 1);
  CHECK_EQ("CLEAR while BUSY raises CFG_ERROR", cm_msr_cfg_error(), 1);
  CHECK_EQ("MSR_SELECT unchanged", msr_read(0x208, &known), 0x0002FFFF);
  CHECK_EQ("MSR_GATE unchanged", msr_read(0x20C, &known), 0x040103FF);
  CHECK_EQ("MSR_DELAY unchanged", msr_read(0x210, &known), 8191);
  CHECK_EQ("MSR_COUNT_LO unchanged", msr_read(0x214, &known), 0);
  CHECK_EQ("MSR_COUNT_HI unchanged", msr_read(0x218, &known), 0);
  msr_check_run("run unchanged by the refusals", 131, 9347, -1, 1);
  CHECK_EQ("STOP while BUSY accepted", msr_write(0x200, 2, 0xF, 160), 0);
  CHECK_EQ("STOP raises no CFG_ERROR", cm_msr_cfg_error(), 0);

  // The end of BUSY at u + 48 = 209
  CHECK_EQ("MSR_SELECT over u + 45 and u + 46 refused", msr_write(0x208, 0x0001FFFF, 0xF, 207), 1);
  CHECK_EQ("MSR_SELECT over u + 47 and u + 48, refused by the block",
           msr_seen_write(0x208, 0x0001FFFF, 208, 209, 1), 1);
  CHECK_EQ("the block's refusal raises CFG_ERROR", cm_msr_cfg_error(), 1);
  CHECK_EQ("MSR_SELECT unchanged by the block's refusal", msr_read(0x208, &known), 0x0002FFFF);
  CHECK_EQ("MSR_SELECT over u + 49 and u + 50 accepted", msr_write(0x208, 0x0001FFFF, 0xF, 211), 0);
  CHECK_EQ("START over u + 51 and u + 52 accepted", msr_write(0x200, 1, 0xF, 213), 0);
  CHECK_EQ("BUSY window across the start edge", cm_msr_busy_window(213, 214), -1);
  CHECK_EQ("BUSY window at the start edge", cm_msr_busy_window(213, 213), 0);
}

// Writes and status reads whose transfers meet the end of the reset sweep
// (IDLE from edge 80) or the end of a drain. Either outcome the block gives is
// taken when an edge of the transfer allows it.
static void case_msr_transfers(void) {
  int known;

  // Refused by the block over the end of the sweep
  msr_reset();
  CHECK_EQ("MSR_COUNT_LO in the sweep, accepted by the block, refused",
           msr_seen_write(0x214, 7, 76, 77, 0), 1);
  CHECK_EQ("MSR_COUNT_LO over 79 and 80, refused by the block", msr_seen_write(0x214, 7, 79, 80, 1),
           1);
  CHECK_EQ("the block's refusal raises CFG_ERROR", cm_msr_cfg_error(), 1);
  CHECK_EQ("MSR_COUNT_LO unchanged by both refusals", msr_read(0x214, &known), 0);
  CHECK_EQ("MSR_COUNT_LO after the sweep, refused by the block, accepted",
           msr_seen_write(0x214, 7, 81, 82, 1), 0);
  CHECK_EQ("MSR_COUNT_LO written", msr_read(0x214, &known), 7);

  // Accepted by the block over the same edges, then a stop at 100
  msr_reset();
  CHECK_EQ("START over 79 and 80, accepted by the block", msr_seen_write(0x200, 1, 79, 80, 0), 0);
  CHECK_EQ("START accepted by the block raises no CFG_ERROR", cm_msr_cfg_error(), 0);
  msr_check_run("run started over the end of the sweep", 81, 81 + 2048 + 64, -1, 1);
  CHECK_EQ("STOP at 100", msr_seen_write(0x200, 2, 99, 100, 0), 0);
  msr_check_run("run stopped at 100", 81, 2193, 101, 1);

  // 64 wait states over the end of the drain at 149
  CHECK_EQ("MSR_GATE over 120 to 185, accepted by the block",
           msr_seen_write(0x20C, 0x00400010, 120, 185, 0), 0);
  CHECK_EQ("MSR_GATE written", msr_read(0x20C, &known), 0x00400010);
  CHECK_EQ("START over 186 and 187 accepted", msr_seen_write(0x200, 1, 186, 187, 0), 0);
  msr_check_run("second run", 188, 188 + 2048 + 64, -1, 2);

  // Status reads over the end of the sweep
  msr_reset();
  msr_until(78);
  CHECK_EQ("MSR_STATUS over 78 and 79", msr_read(0x204, &known), 0x003);
  CHECK_EQ("MSR_STATUS over 78 and 79 known", known, 1);
  msr_until(79);
  msr_read(0x204, &known);
  CHECK_EQ("MSR_STATUS over 79 and 80 not known", known, 0);
  CHECK_EQ("CLEARING read over 70 to 90", msr_seen_status(70, 90, 0x003, &known), 0x003);
  CHECK_EQ("IDLE read over 70 to 90", msr_seen_status(70, 90, 0x000, &known), 0x000);
  CHECK_EQ("FILLING read over 70 to 90 not allowed", msr_seen_status(70, 90, 0x005, &known), 0x000);
  CHECK_EQ("a told read is known", known, 1);
  CHECK_EQ("CLEARING read over 30 to 95, 64 wait states", msr_seen_status(30, 95, 0x003, &known),
           0x003);
  CHECK_EQ("a setup 66 edges back taken as the shortest transfer",
           msr_seen_status(29, 95, 0x003, &known), 0x000);
}

// ============================================================================
// Time of flight
// ============================================================================
#define TOF_CTRL       0x300
#define TOF_STATUS     0x304
#define TOF_SLOT(s)    (0x320 + 8 * (s))
#define TOF_WINDOW(s)  (0x324 + 8 * (s))

#define TOF_GAMMA      0
#define TOF_NEUTRON    1

#define TOF_IDLE       0x000
#define TOF_CLEARING   0x003
#define TOF_PAIRING    0x005
#define TOF_DRAINING   0x009
#define TOF_SATURATED  0x100

// Edges are given in order, straight to the unit's model
static int64_t tof_next;

static void tof_reset(void) {
  cm_tof_reset();
  tof_next = 0;
}

static void tof_until(int64_t last) {
  for (; tof_next <= last; tof_next++) {
    cm_tof_edge(tof_next);
  }
}

static void tof_strobe(int64_t edge, int channel, int class_id, int fine) {
  tof_until(edge - 1);
  cm_tof_strobe(edge, channel, class_id, fine);
}

// A start on one channel and a stop on the next at one edge
static void tof_both(int64_t edge, int start, int start_fine, int stop_fine) {
  tof_strobe(edge, start, TOF_GAMMA, start_fine);
  tof_strobe(edge, start + 1, TOF_NEUTRON, stop_fine);
}

// A write completing at `edge`, checked two edges before it
static int tof_write(int addr, uint32_t data, int strb, int64_t edge) {
  tof_until(edge - 1);
  return cm_tof_write(addr, data, strb, edge, edge - 2);
}

static uint32_t tof_slot_word(int start, int stop, int start_classes, int stop_classes) {
  return (uint32_t)start | ((uint32_t)stop << 4) | ((uint32_t)start_classes << 8) |
         ((uint32_t)stop_classes << 12) | (1u << 16);
}

static uint32_t tof_window_word(int start, int shift) {
  return ((uint32_t)start & 0xFFFFu) | ((uint32_t)shift << 16);
}

// The bins named in `bins` as bin, count pairs ending with -1, and every
// other bin 0
static void tof_check_bins(const char *name, int slot, const int64_t *bins) {
  int64_t expected[128];
  char    label[80];
  int     bin, others = 0;

  memset(expected, 0, sizeof(expected));
  for (; *bins >= 0; bins += 2) {
    expected[bins[0]] = bins[1];
    snprintf(label, sizeof(label), "%s: slot %d bin %d", name, slot, (int)bins[0]);
    CHECK_EQ(label, cm_tof_bin(slot, (int)bins[0]), bins[1]);
  }
  for (bin = 0; bin < 128; bin++) {
    others += !expected[bin] && cm_tof_bin(slot, bin) != 0;
  }
  snprintf(label, sizeof(label), "%s: slot %d other bins 0", name, slot);
  CHECK_EQ(label, others, 0);
}

static void case_tof_reset(void) {
  uint32_t slot0 = tof_slot_word(0, 1, 1, 2);

  tof_reset();
  CHECK_EQ("TOF_STATUS reset value", cm_tof_register(TOF_STATUS), TOF_CLEARING);
  CHECK_EQ("TOF_STATUS at edge 0", cm_tof_status(0), TOF_CLEARING);
  CHECK_EQ("TOF_STATUS at edge 135", cm_tof_status(135), TOF_CLEARING);
  CHECK_EQ("TOF_STATUS at edge 136", cm_tof_status(136), TOF_IDLE);
  CHECK_EQ("TOF_CTRL reset", cm_tof_register(TOF_CTRL), 0);
  CHECK_EQ("TOF_SLOT 0 reset", cm_tof_register(TOF_SLOT(0)), 0x00002110);
  CHECK_EQ("TOF_SLOT 3 reset", cm_tof_register(TOF_SLOT(3)), 0x00002176);
  CHECK_EQ("TOF_SLOT 7 reset", cm_tof_register(TOF_SLOT(7)), 0x000021FE);
  CHECK_EQ("TOF_WINDOW 7 reset", cm_tof_register(TOF_WINDOW(7)), 0);
  CHECK_EQ("bin 0 of slot 0 after reset", cm_tof_bin(0, 0), 0);
  CHECK_EQ("bin 127 of slot 7 after reset", cm_tof_bin(7, 127), 0);
  CHECK_EQ("TOF_CTRL mapped", cm_tof_mapped(TOF_CTRL), 1);
  CHECK_EQ("0x308 unmapped", cm_tof_mapped(0x308), 0);
  CHECK_EQ("TOF_WINDOW 7 mapped", cm_tof_mapped(TOF_WINDOW(7)), 1);
  CHECK_EQ("0x360 unmapped", cm_tof_mapped(0x360), 0);

  // The reset sweep refuses every busy write, checked two edges back
  CHECK_EQ("refusal over edges 0 to 135", cm_tof_refuse_window(TOF_SLOT(0), slot0, 0xF, 0, 135), 1);
  CHECK_EQ("refusal over edges 134 to 137", cm_tof_refuse_window(TOF_SLOT(0), slot0, 0xF, 134, 137),
           -1);
  CHECK_EQ("refusal over edges 136 to 4000", cm_tof_refuse_window(TOF_SLOT(0), slot0, 0xF, 136, 4000),
           0);
  CHECK_EQ("TOF_SLOT checked at edge 135 refused", tof_write(TOF_SLOT(0), slot0, 0xF, 137), 1);
  CHECK_EQ("TOF_SLOT in the sweep raises CFG_ERROR", cm_tof_cfg_error(), 1);
  CHECK_EQ("TOF_WINDOW checked at edge 135 refused", tof_write(TOF_WINDOW(0), 0, 0xF, 137), 1);
  CHECK_EQ("ENABLE checked at edge 135 refused", tof_write(TOF_CTRL, 1, 0xF, 137), 1);
  CHECK_EQ("CLEAR checked at edge 135 refused", tof_write(TOF_CTRL, 2, 0xF, 137), 1);
  CHECK_EQ("CLEAR in the sweep raises CFG_ERROR", cm_tof_cfg_error(), 1);
  CHECK_EQ("TOF_SLOT unchanged by the refusal", cm_tof_register(TOF_SLOT(0)), 0x00002110);
  CHECK_EQ("no pairing after the refused ENABLE", cm_tof_status(140), TOF_IDLE);
  CHECK_EQ("TOF_SLOT checked at edge 136 accepted", tof_write(TOF_SLOT(0), slot0, 0xF, 138), 0);
  CHECK_EQ("accepted write raises no CFG_ERROR", cm_tof_cfg_error(), 0);
  CHECK_EQ("TOF_SLOT readback", cm_tof_register(TOF_SLOT(0)), 0x00012110);

  // Read-only, unmapped and unaligned words refuse without CFG_ERROR
  CHECK_EQ("TOF_STATUS write refused", tof_write(TOF_STATUS, 0, 0xF, 140), 1);
  CHECK_EQ("TOF_STATUS write raises no CFG_ERROR", cm_tof_cfg_error(), 0);
  CHECK_EQ("0x308 write refused", tof_write(0x308, 0, 0xF, 142), 1);
  CHECK_EQ("0x308 write raises no CFG_ERROR", cm_tof_cfg_error(), 0);
  CHECK_EQ("unaligned TOF_CTRL write refused", tof_write(TOF_CTRL + 1, 1, 0xF, 144), 1);
  CHECK_EQ("unaligned write raises no CFG_ERROR", cm_tof_cfg_error(), 0);
  CHECK_EQ("still IDLE", cm_tof_status(146), TOF_IDLE);
}

// Slots 0 and 1 both pair gamma starts on channel 0 with neutron stops on
// channel 1, slot 0 in [0, 128) and slot 1 in [-128, 0), both at W = 0.
// T = c_stop - c_start with c = 8 edge + f.
static void case_tof_pairs(void) {
  static const int64_t slot0_bins[] = {29, 1, 4, 1, 0, 1, 127, 1, -1};
  static const int64_t slot1_bins[] = {68, 1, 32, 1, 127, 1, 0, 1, 124, 1, 64, 2, 48, 1, 56, 1, -1};

  tof_reset();
  CHECK_EQ("slot 0 channels 0 and 1", tof_write(TOF_SLOT(0), tof_slot_word(0, 1, 1, 2), 0xF, 200), 0);
  CHECK_EQ("slot 1 channels 0 and 1", tof_write(TOF_SLOT(1), tof_slot_word(0, 1, 1, 2), 0xF, 202), 0);
  CHECK_EQ("slot 1 window T0 = -128", tof_write(TOF_WINDOW(1), tof_window_word(-128, 0), 0xF, 204),
           0);
  CHECK_EQ("slot 1 window readback", cm_tof_register(TOF_WINDOW(1)), 0x0000FF80);

  // ENABLE completing at 206: the strobe of 206 is no event, those from 207 are
  tof_strobe(206, 1, TOF_NEUTRON, 0);
  CHECK_EQ("ENABLE while IDLE accepted", tof_write(TOF_CTRL, 1, 0xF, 206), 0);
  CHECK_EQ("TOF_STATUS at the ENABLE edge", cm_tof_status(206), TOF_IDLE);
  CHECK_EQ("PAIRING from the next edge", cm_tof_status(207), TOF_PAIRING);
  CHECK_EQ("TOF_CTRL reads ENABLE", cm_tof_register(TOF_CTRL), 1);

  // 207: start alone with no earlier stop event, so no pair
  tof_strobe(207, 0, TOF_GAMMA, 0);
  tof_until(207);
  CHECK_EQ("start with no earlier stop forms no pair", cm_tof_pairs(0), 0);

  // 210: stop alone, f = 5, with the start of 207: T = 24 + 5 = 29
  tof_strobe(210, 1, TOF_NEUTRON, 5);
  tof_until(210);
  CHECK_EQ("stop alone pairs with the latest start", cm_tof_bin(0, 29), 1);
  CHECK_EQ("bin 29 before the pair's edge", cm_tof_bin_at(0, 29, 209), 0);
  CHECK_EQ("bin 29 at the pair's edge", cm_tof_bin_at(0, 29, 210), 1);

  // 220: a same-edge pair, f 16 and 20: T = 4
  tof_both(220, 0, 16, 20);

  // 230: start alone, f = 0, with the stop of 220: T = 1760 + 20 - 1840 = -60,
  // bin 68 of slot 1
  tof_strobe(230, 0, TOF_GAMMA, 0);

  // 240: classes outside the masks, and other channels, are no events
  tof_strobe(240, 0, TOF_NEUTRON, 0);
  tof_strobe(240, 1, TOF_GAMMA, 0);
  tof_strobe(240, 2, TOF_GAMMA, 0);
  tof_strobe(240, 3, TOF_NEUTRON, 0);
  tof_until(240);
  CHECK_EQ("pairs after the unselected strobes", cm_tof_pairs(0), 3);

  // 250: stop alone, f = -256, with the start of 230: T = 80 - 256 = -96, bin 32
  tof_strobe(250, 1, TOF_NEUTRON, -256);

  // Window ends at W = 0 from same-edge pairs: T = 0, 127, 128, -1, -128, -129
  tof_both(260, 0, 0, 0);
  tof_both(262, 0, -100, 27);
  tof_both(264, 0, -100, 28);
  tof_both(266, 0, 10, 9);
  tof_both(268, 0, 100, -28);
  tof_both(270, 0, 100, -29);

  // ENABLE while PAIRING changes nothing and keeps the stored start of 270
  // (f = 100). 282: stop alone, T = 96 - 100 = -4, bin 124 of slot 1.
  CHECK_EQ("ENABLE while PAIRING accepted", tof_write(TOF_CTRL, 1, 0xF, 280), 0);
  CHECK_EQ("ENABLE while PAIRING raises no CFG_ERROR", cm_tof_cfg_error(), 0);
  tof_strobe(282, 1, TOF_NEUTRON, 0);

  // ENABLE = 0 completing at 290: the start of 290 is an event (with the stop
  // of 282, T = -64, bin 64), the stop of 291 is not
  tof_strobe(290, 0, TOF_GAMMA, 0);
  CHECK_EQ("ENABLE = 0", tof_write(TOF_CTRL, 0, 0xF, 290), 0);
  tof_strobe(291, 1, TOF_NEUTRON, 0);
  tof_until(291);
  CHECK_EQ("pairs up to the last PAIRING edge", cm_tof_pairs(1), 12);
  CHECK_EQ("PAIRING at y", cm_tof_status(290), TOF_PAIRING);
  CHECK_EQ("DRAINING at y + 1", cm_tof_status(291), TOF_DRAINING);
  CHECK_EQ("DRAINING at y + 16", cm_tof_status(306), TOF_DRAINING);
  CHECK_EQ("IDLE at y + 17", cm_tof_status(307), TOF_IDLE);
  CHECK_EQ("TOF_CTRL reads 0 after ENABLE = 0", cm_tof_register(TOF_CTRL), 0);
  CHECK_EQ("ENABLE = 0 while DRAINING accepted", tof_write(TOF_CTRL, 0, 0xF, 300), 0);
  CHECK_EQ("the drain ends as before", cm_tof_status(307), TOF_IDLE);

  // ENABLE refused while DRAINING, then accepted once IDLE two edges back
  CHECK_EQ("ENABLE checked at y + 14 refused", tof_write(TOF_CTRL, 1, 0xF, 306), 1);
  CHECK_EQ("ENABLE while DRAINING raises CFG_ERROR", cm_tof_cfg_error(), 1);
  CHECK_EQ("ENABLE checked at y + 16 refused", tof_write(TOF_CTRL, 1, 0xF, 308), 1);
  CHECK_EQ("ENABLE checked at y + 17 accepted", tof_write(TOF_CTRL, 1, 0xF, 309), 0);
  CHECK_EQ("PAIRING again from 310", cm_tof_status(310), TOF_PAIRING);

  // The pairing start empties the stored start of 290: the stop of 312 forms
  // no pair, and the start of 320 pairs with it (T = -64, bin 64 again)
  tof_strobe(312, 1, TOF_NEUTRON, 0);
  tof_until(312);
  CHECK_EQ("no pair across a pairing start", cm_tof_pairs(1), 12);
  tof_strobe(320, 0, TOF_GAMMA, 0);
  tof_until(320);
  CHECK_EQ("bin 64 before the second pair", cm_tof_bin_at(1, 64, 319), 1);
  CHECK_EQ("bin 64 after the second pair", cm_tof_bin_at(1, 64, 320), 2);

  // A run start at 325 empties the start of 320: the stop of 330 forms no
  // pair, and the start of 340 pairs with it (T = -80, bin 48)
  tof_until(324);
  cm_tof_run_start(325);
  tof_strobe(330, 1, TOF_NEUTRON, 0);
  tof_until(330);
  CHECK_EQ("no pair across a run start", cm_tof_pairs(1), 13);
  tof_strobe(340, 0, TOF_GAMMA, 0);

  // A run start at the edge of an event: the start of 340 is at or before
  // it, so the stop of 341 forms no pair, and the start of 350 pairs with
  // that stop (T = -72, bin 56)
  cm_tof_run_start(340);
  tof_strobe(341, 1, TOF_NEUTRON, 0);
  tof_until(341);
  CHECK_EQ("no pair across a run start at an event's edge", cm_tof_pairs(1), 14);
  tof_strobe(350, 0, TOF_GAMMA, 0);

  CHECK_EQ("ENABLE = 0 at the end", tof_write(TOF_CTRL, 0, 0xF, 360), 0);
  tof_until(400);
  CHECK_EQ("IDLE after the drain", cm_tof_status(377), TOF_IDLE);
  tof_check_bins("pairs", 0, slot0_bins);
  tof_check_bins("pairs", 1, slot1_bins);
  CHECK_EQ("slot 0 pairs", cm_tof_pairs(0), 15);
  CHECK_EQ("slot 0 counted", cm_tof_counted(0), 4);
  CHECK_EQ("slot 1 pairs", cm_tof_pairs(1), 15);
  CHECK_EQ("slot 1 counted", cm_tof_counted(1), 9);
  CHECK_EQ("disabled slot 2 forms no pair", cm_tof_pairs(2), 0);
}

// Windows at W = 7: slot 2 in [-16384, 0) and slot 3 in [0, 16384), both
// pairing gamma starts on channel 2 with neutron stops on channel 3. Pairs
// 2,048 edges apart are isolated by run starts.
static void case_tof_wide(void) {
  static const int64_t slot2_bins[] = {0, 2, 1, 1, 126, 1, 127, 2, -1};
  static const int64_t slot3_bins[] = {0, 2, 1, 1, 127, 1, -1};

  tof_reset();
  tof_write(TOF_SLOT(2), tof_slot_word(2, 3, 1, 2), 0xF, 200);
  CHECK_EQ("T0 = -16384 at W = 7 accepted",
           tof_write(TOF_WINDOW(2), tof_window_word(-16384, 7), 0xF, 202), 0);
  tof_write(TOF_SLOT(3), tof_slot_word(2, 3, 1, 2), 0xF, 204);
  CHECK_EQ("T0 = 1 at W = 7 refused", tof_write(TOF_WINDOW(3), tof_window_word(1, 7), 0xF, 206), 1);
  CHECK_EQ("T0 = 0 at W = 7 accepted", tof_write(TOF_WINDOW(3), tof_window_word(0, 7), 0xF, 208), 0);
  tof_write(TOF_CTRL, 1, 0xF, 210);

  // Stop at 300, start at 2348: T = -16384, slot 2 bin 0
  tof_strobe(300, 3, TOF_NEUTRON, 0);
  tof_strobe(2348, 2, TOF_GAMMA, 0);
  tof_until(2349);
  cm_tof_run_start(2350);

  // Stop at 2400, start at 4448 with f = 1: T = -16385, outside
  tof_strobe(2400, 3, TOF_NEUTRON, 0);
  tof_strobe(4448, 2, TOF_GAMMA, 1);
  tof_until(4449);
  cm_tof_run_start(4450);

  // Start at 4500 with f = 1, stop at 6548: T = 16383, slot 3 bin 127
  tof_strobe(4500, 2, TOF_GAMMA, 1);
  tof_strobe(6548, 3, TOF_NEUTRON, 0);
  tof_until(6549);
  cm_tof_run_start(6550);

  // Start at 6600, stop at 8648: T = 16384, outside
  tof_strobe(6600, 2, TOF_GAMMA, 0);
  tof_strobe(8648, 3, TOF_NEUTRON, 0);
  tof_until(8649);
  cm_tof_run_start(8650);

  // Same-edge pairs: T = -1 and -128 in slot 2 bin 127, -129 in bin 126,
  // 0 and 127 in slot 3 bin 0, 128 in bin 1
  tof_both(8700, 2, 0, -1);
  tof_both(8710, 2, 0, 0);
  tof_both(8720, 2, 0, -128);
  tof_both(8730, 2, 0, -129);
  tof_both(8740, 2, 0, 127);
  tof_both(8750, 2, 0, 128);
  tof_until(8759);
  cm_tof_run_start(8760);

  // Stop at 8800, start at 10848 with f = -127: T = -16384 + 127, bin 0.
  // Stop at 10900, start at 12948 with f = -128: T = -16384 + 128, bin 1.
  tof_strobe(8800, 3, TOF_NEUTRON, 0);
  tof_strobe(10848, 2, TOF_GAMMA, -127);
  tof_until(10849);
  cm_tof_run_start(10850);
  tof_strobe(10900, 3, TOF_NEUTRON, 0);
  tof_strobe(12948, 2, TOF_GAMMA, -128);
  tof_write(TOF_CTRL, 0, 0xF, 13000);
  tof_until(13100);

  tof_check_bins("W = 7", 2, slot2_bins);
  tof_check_bins("W = 7", 3, slot3_bins);
  CHECK_EQ("W = 7 pairs", cm_tof_pairs(2), 12);
  CHECK_EQ("W = 7 counted, slot 2", cm_tof_counted(2), 6);
  CHECK_EQ("W = 7 counted, slot 3", cm_tof_counted(3), 4);
}

// Slot 4 pairs channels 8 and 9 in [0, 128) with bin 5 preset to 2^32 - 2
static void case_tof_saturation(void) {
  uint32_t status = 0;

  tof_reset();
  tof_write(TOF_SLOT(4), 0x00012198, 0xF, 200);
  tof_until(201);
  cm_tof_preset(4, 5, 0xFFFFFFFEu);
  tof_write(TOF_CTRL, 1, 0xF, 204);

  // T = 5 at 210 reaches 2^32 - 1 without passing it, T = 5 at 220 passes it
  tof_both(210, 8, 0, 5);
  tof_until(210);
  CHECK_EQ("bin at 2^32 - 1", cm_tof_bin(4, 5), 0xFFFFFFFFu);
  CHECK_EQ("no SATURATED at the limit", cm_tof_status(210), TOF_PAIRING);
  tof_both(220, 8, 0, 5);
  tof_until(251);
  CHECK_EQ("bin held at 2^32 - 1", cm_tof_bin(4, 5), 0xFFFFFFFFu);
  CHECK_EQ("no SATURATED before the passing pair", cm_tof_status(219), TOF_PAIRING);
  CHECK_EQ("SATURATED from the passing pair", cm_tof_status(220), TOF_PAIRING | TOF_SATURATED);
  CHECK_EQ("status within 8 edges of the pair not known",
           cm_tof_status_window(222, 227, &status), 0);
  CHECK_EQ("status from 8 edges after the pair known",
           cm_tof_status_window(228, 236, &status), 1);
  CHECK_EQ("status read after the pair", status, TOF_PAIRING | TOF_SATURATED);
  CHECK_EQ("PAIRING without SATURATED allowed within 8 edges of the pair",
           cm_tof_status_allowed(222, 227, TOF_PAIRING), 1);
  CHECK_EQ("PAIRING with SATURATED allowed within 8 edges of the pair",
           cm_tof_status_allowed(222, 227, TOF_PAIRING | TOF_SATURATED), 1);
  CHECK_EQ("PAIRING without SATURATED not allowed from 8 edges after the pair",
           cm_tof_status_allowed(228, 236, TOF_PAIRING), 0);
  CHECK_EQ("both pairs counted", cm_tof_counted(4), 2);

  // The flag stays through the drain and IDLE, and a clear ends it
  tof_write(TOF_CTRL, 0, 0xF, 300);
  tof_until(330);
  CHECK_EQ("SATURATED while DRAINING", cm_tof_status(310), TOF_DRAINING | TOF_SATURATED);
  CHECK_EQ("SATURATED while IDLE", cm_tof_status(317), TOF_SATURATED);
  CHECK_EQ("CLEAR while IDLE accepted", tof_write(TOF_CTRL, 2, 0xF, 340), 0);
  CHECK_EQ("TOF_CTRL reads 0 after CLEAR", cm_tof_register(TOF_CTRL), 0);
  CHECK_EQ("SATURATED at the clear edge", cm_tof_status(340), TOF_SATURATED);
  CHECK_EQ("CLEARING from x + 1", cm_tof_status(341), TOF_CLEARING);
  CHECK_EQ("CLEARING at x + 136", cm_tof_status(476), TOF_CLEARING);
  CHECK_EQ("IDLE from x + 137", cm_tof_status(477), TOF_IDLE);
  CHECK_EQ("bin cleared", cm_tof_bin(4, 5), 0);
  tof_until(341);
  CHECK_EQ("bin at the clear edge", cm_tof_bin_at(4, 5, 340), 0xFFFFFFFFu);
  CHECK_EQ("bin after the clear edge", cm_tof_bin_at(4, 5, 341), 0);
  tof_until(500);
}

// Every refusal of the register table, at the state two edges back
static void case_tof_refusals(void) {
  uint32_t slot = tof_slot_word(0, 1, 1, 2);

  tof_reset();

  // TOF_CTRL while IDLE: CLEAR and ENABLE together
  CHECK_EQ("CLEAR and ENABLE refused", tof_write(TOF_CTRL, 3, 0xF, 200), 1);
  CHECK_EQ("CLEAR and ENABLE raise CFG_ERROR", cm_tof_cfg_error(), 1);
  CHECK_EQ("no state change after CLEAR and ENABLE", cm_tof_status(201), TOF_IDLE);
  CHECK_EQ("ENABLE in byte 1 is no command", tof_write(TOF_CTRL, 0x100, 0x2, 202), 0);
  CHECK_EQ("still IDLE", cm_tof_status(203), TOF_IDLE);

  // While PAIRING
  tof_write(TOF_CTRL, 1, 0xF, 210);
  CHECK_EQ("CLEAR while PAIRING refused", tof_write(TOF_CTRL, 2, 0xF, 220), 1);
  CHECK_EQ("CLEAR while PAIRING raises CFG_ERROR", cm_tof_cfg_error(), 1);
  CHECK_EQ("TOF_SLOT while PAIRING refused", tof_write(TOF_SLOT(0), slot, 0xF, 222), 1);
  CHECK_EQ("TOF_SLOT while PAIRING raises CFG_ERROR", cm_tof_cfg_error(), 1);
  CHECK_EQ("TOF_SLOT while PAIRING, no strobe, refused", tof_write(TOF_SLOT(0), slot, 0x0, 224), 1);
  CHECK_EQ("TOF_WINDOW while PAIRING refused", tof_write(TOF_WINDOW(0), 1, 0xF, 226), 1);
  CHECK_EQ("TOF_SLOT unchanged", cm_tof_register(TOF_SLOT(0)), 0x00002110);
  CHECK_EQ("TOF_WINDOW unchanged", cm_tof_register(TOF_WINDOW(0)), 0);

  // While DRAINING (231 to 246)
  tof_write(TOF_CTRL, 0, 0xF, 230);
  CHECK_EQ("CLEAR while DRAINING refused", tof_write(TOF_CTRL, 2, 0xF, 240), 1);
  CHECK_EQ("ENABLE while DRAINING refused", tof_write(TOF_CTRL, 1, 0xF, 242), 1);
  CHECK_EQ("TOF_SLOT while DRAINING refused", tof_write(TOF_SLOT(0), slot, 0xF, 244), 1);
  CHECK_EQ("TOF_WINDOW while DRAINING refused", tof_write(TOF_WINDOW(0), 1, 0xF, 246), 1);
  CHECK_EQ("TOF_WINDOW while DRAINING raises CFG_ERROR", cm_tof_cfg_error(), 1);
  CHECK_EQ("refusal across the drain's end", cm_tof_refuse_window(TOF_SLOT(0), slot, 0xF, 246, 247),
           -1);
  CHECK_EQ("TOF_SLOT checked at y + 16 refused", tof_write(TOF_SLOT(0), slot, 0xF, 248), 1);
  CHECK_EQ("TOF_SLOT checked at y + 17 accepted", tof_write(TOF_SLOT(0), slot, 0xF, 249), 0);

  // While CLEARING (252 to 387)
  CHECK_EQ("CLEAR checked while IDLE accepted", tof_write(TOF_CTRL, 2, 0xF, 251), 0);
  CHECK_EQ("ENABLE while CLEARING refused", tof_write(TOF_CTRL, 1, 0xF, 260), 1);
  CHECK_EQ("ENABLE while CLEARING raises CFG_ERROR", cm_tof_cfg_error(), 1);
  CHECK_EQ("CLEAR while CLEARING refused", tof_write(TOF_CTRL, 2, 0xF, 262), 1);
  CHECK_EQ("TOF_SLOT while CLEARING refused", tof_write(TOF_SLOT(1), slot, 0xF, 264), 1);
  CHECK_EQ("TOF_WINDOW while CLEARING refused", tof_write(TOF_WINDOW(1), 1, 0xF, 266), 1);
  CHECK_EQ("ENABLE = 0 while CLEARING accepted", tof_write(TOF_CTRL, 0, 0xF, 268), 0);
  CHECK_EQ("ENABLE checked at x + 136 refused", tof_write(TOF_CTRL, 1, 0xF, 389), 1);
  CHECK_EQ("ENABLE checked at x + 137 accepted", tof_write(TOF_CTRL, 1, 0xF, 390), 0);
  CHECK_EQ("PAIRING after the sweep", cm_tof_status(391), TOF_PAIRING);
  tof_write(TOF_CTRL, 0, 0xF, 400);

  // TOF_SLOT values while IDLE, after the strobed bytes are merged. Slot 5
  // resets to START 10 and STOP 11.
  CHECK_EQ("START = STOP refused", tof_write(TOF_SLOT(0), 0x00012255, 0xF, 420), 1);
  CHECK_EQ("START = STOP raises CFG_ERROR", cm_tof_cfg_error(), 1);
  CHECK_EQ("byte 0 making START = STOP refused", tof_write(TOF_SLOT(5), 0xBB, 0x1, 422), 1);
  CHECK_EQ("slot 5 unchanged", cm_tof_register(TOF_SLOT(5)), 0x000021BA);
  CHECK_EQ("byte 0 swapping START and STOP", tof_write(TOF_SLOT(5), 0xAB, 0x1, 424), 0);
  CHECK_EQ("byte 1 of every class", tof_write(TOF_SLOT(5), 0xFF00, 0x2, 426), 0);
  CHECK_EQ("slot 5 readback", cm_tof_register(TOF_SLOT(5)), 0x0000FFAB);
  CHECK_EQ("unused slot bits ignored", tof_write(TOF_SLOT(5), 0xFFFF21BA, 0xF, 428), 0);
  CHECK_EQ("slot 5 readback with ENABLE", cm_tof_register(TOF_SLOT(5)), 0x000121BA);

  // TOF_WINDOW ranges
  CHECK_EQ("T0 = -16385 refused", tof_write(TOF_WINDOW(6), tof_window_word(-16385, 0), 0xF, 430), 1);
  CHECK_EQ("T0 = -16385 raises CFG_ERROR", cm_tof_cfg_error(), 1);
  CHECK_EQ("T0 = -16384 accepted", tof_write(TOF_WINDOW(6), tof_window_word(-16384, 0), 0xF, 432), 0);
  CHECK_EQ("T0 = 16257 at W = 0 refused",
           tof_write(TOF_WINDOW(6), tof_window_word(16257, 0), 0xF, 434), 1);
  CHECK_EQ("T0 = 16256 at W = 0 accepted",
           tof_write(TOF_WINDOW(6), tof_window_word(16256, 0), 0xF, 436), 0);
  CHECK_EQ("W = 7 in byte 2 over T0 = 16256 refused", tof_write(TOF_WINDOW(6), 0x70000, 0x4, 438), 1);
  CHECK_EQ("window 6 unchanged", cm_tof_register(TOF_WINDOW(6)), 0x00003F80);
  CHECK_EQ("unused window bits ignored", tof_write(TOF_WINDOW(6), 0xFFF83F80, 0xF, 440), 0);
  CHECK_EQ("window 6 readback", cm_tof_register(TOF_WINDOW(6)), 0x00003F80);
  CHECK_EQ("T0 = -16384 at W = 7 keeps the window", tof_write(TOF_WINDOW(6), 0x7C000, 0xF, 442), 0);
  CHECK_EQ("window 6 at W = 7", cm_tof_register(TOF_WINDOW(6)), 0x0007C000);
}

// A write through the block model over edges setup to done, with the PSLVERR
// the block gave. The edges reach the unit's model straight, as in the cases
// above.
static int tof_seen_write(int addr, uint32_t data, int64_t setup, int64_t done, int error) {
  tof_until(done - 1);
  cm_model_apb_transfer(setup, error, 0);
  return cm_model_apb_write(addr, data, 0xF, done, 0);
}

// TOF_STATUS read through the block model over edges setup to done, which
// returned `seen`
static uint32_t tof_seen_status(int64_t setup, int64_t done, uint32_t seen, int *known) {
  uint32_t value;

  tof_until(done - 1);
  cm_model_apb_transfer(setup, 0, seen);
  *known = cm_model_apb_read(TOF_STATUS, &value);
  return value;
}

static void tof_model_reset(void) {
  cm_model_reset();
  tof_next = 0;
}

// Writes and status reads whose transfers meet the end of the reset sweep
// (IDLE from edge 136) or the end of a drain. Either outcome the block gives
// is taken when an edge of the transfer allows it.
static void case_tof_transfers(void) {
  uint32_t slot = tof_slot_word(0, 1, 1, 2);
  uint32_t value;
  int      known;

  // Refused by the block over the end of the sweep
  tof_model_reset();
  CHECK_EQ("TOF_WINDOW in the sweep, accepted by the block, refused",
           tof_seen_write(TOF_WINDOW(0), 0x10, 10, 11, 0), 1);
  CHECK_EQ("TOF_SLOT over 135 and 136, refused by the block",
           tof_seen_write(TOF_SLOT(0), slot, 135, 136, 1), 1);
  CHECK_EQ("the block's refusal raises CFG_ERROR", cm_tof_cfg_error(), 1);
  CHECK_EQ("TOF_SLOT unchanged by the refusal", cm_tof_register(TOF_SLOT(0)), 0x00002110);
  CHECK_EQ("TOF_WINDOW unchanged by the refusal", cm_tof_register(TOF_WINDOW(0)), 0);
  CHECK_EQ("TOF_WINDOW after the sweep, refused by the block, accepted",
           tof_seen_write(TOF_WINDOW(0), 0x10, 140, 141, 1), 0);
  CHECK_EQ("TOF_WINDOW written", cm_tof_register(TOF_WINDOW(0)), 0x10);

  // Accepted by the block over the same edges, and 64 wait states
  tof_model_reset();
  CHECK_EQ("TOF_SLOT over 135 and 136, accepted by the block",
           tof_seen_write(TOF_SLOT(0), slot, 135, 136, 0), 0);
  CHECK_EQ("the block's acceptance raises no CFG_ERROR", cm_tof_cfg_error(), 0);
  CHECK_EQ("TOF_SLOT written", cm_tof_register(TOF_SLOT(0)), slot);
  CHECK_EQ("TOF_WINDOW over 137 to 202, accepted by the block",
           tof_seen_write(TOF_WINDOW(0), 0x10, 137, 202, 0), 0);

  // ENABLE over the end of a drain, y = 210 and y = 240
  CHECK_EQ("ENABLE at 205", tof_seen_write(TOF_CTRL, 1, 204, 205, 0), 0);
  CHECK_EQ("ENABLE = 0 at 210", tof_seen_write(TOF_CTRL, 0, 209, 210, 0), 0);
  CHECK_EQ("ENABLE over y + 16 and y + 17, accepted by the block",
           tof_seen_write(TOF_CTRL, 1, 226, 227, 0), 0);
  CHECK_EQ("PAIRING after the accepted ENABLE", cm_tof_status(228), TOF_PAIRING);
  CHECK_EQ("ENABLE = 0 at 240", tof_seen_write(TOF_CTRL, 0, 239, 240, 0), 0);
  CHECK_EQ("ENABLE over y + 16 and y + 17, refused by the block",
           tof_seen_write(TOF_CTRL, 1, 256, 257, 1), 1);
  CHECK_EQ("the refused ENABLE raises CFG_ERROR", cm_tof_cfg_error(), 1);
  CHECK_EQ("IDLE after the refused ENABLE", cm_tof_status(258), TOF_IDLE);
  CHECK_EQ("TOF_CTRL reads 0", cm_tof_register(TOF_CTRL), 0);

  // Status reads over the end of the sweep
  tof_model_reset();
  tof_until(134);
  CHECK_EQ("TOF_STATUS over 134 and 135 known", cm_model_apb_read(TOF_STATUS, &value), 1);
  CHECK_EQ("TOF_STATUS over 134 and 135", value, TOF_CLEARING);
  tof_until(135);
  CHECK_EQ("TOF_STATUS over 135 and 136 not known", cm_model_apb_read(TOF_STATUS, &value), 0);
  CHECK_EQ("CLEARING read over 130 to 140", tof_seen_status(130, 140, TOF_CLEARING, &known),
           TOF_CLEARING);
  CHECK_EQ("IDLE read over 130 to 140", tof_seen_status(130, 140, TOF_IDLE, &known), TOF_IDLE);
  CHECK_EQ("PAIRING read over 130 to 140 not allowed", tof_seen_status(130, 140, TOF_PAIRING, &known),
           TOF_IDLE);
  CHECK_EQ("a told read is known", known, 1);
  CHECK_EQ("CLEARING read over 135 to 200, 64 wait states",
           tof_seen_status(135, 200, TOF_CLEARING, &known), TOF_CLEARING);
  CHECK_EQ("a setup 66 edges back taken as the shortest transfer",
           tof_seen_status(134, 200, TOF_CLEARING, &known), TOF_IDLE);
}

// Design review case: T = 32, DT = 256 samples, W = 4, T0 = 2,000. A1 at
// edge 0 (f = 64), A2 at 511 (f = 0), B at 512 (f = 0), here 1,000 edges
// later. B pairs with A2 (T = 8, outside [2000, 4048)), never with A1
// (T = 4096 - 64 = 4032, bin 127). With PRE = 8 and PEAK_WINDOW = 16,
// S = 16 x 14 + 15 + 128 = 367 and E = 8 x 511 - 367 = 3721, so that window
// lies beyond the bound, and slot 1 in [1600, 3648) lies inside it.
static void case_tof_bound(void) {
  static const int64_t slot0_bins[] = {88, 1, -1};
  static const int64_t slot1_bins[] = {113, 1, -1};

  tof_reset();
  tof_write(TOF_SLOT(0), tof_slot_word(0, 1, 1, 2), 0xF, 200);
  tof_write(TOF_WINDOW(0), tof_window_word(2000, 4), 0xF, 202);
  tof_write(TOF_SLOT(1), tof_slot_word(0, 1, 1, 2), 0xF, 204);
  tof_write(TOF_WINDOW(1), tof_window_word(1600, 4), 0xF, 206);
  tof_write(TOF_CTRL, 1, 0xF, 208);

  tof_strobe(1000, 0, TOF_GAMMA, 64);
  tof_strobe(1511, 0, TOF_GAMMA, 0);
  tof_strobe(1512, 1, TOF_NEUTRON, 0);
  tof_until(1512);
  CHECK_EQ("bound case: one pair", cm_tof_pairs(0), 1);
  CHECK_EQ("bound case: not counted", cm_tof_counted(0), 0);
  CHECK_EQ("bound case: no count in bin 127", cm_tof_bin(0, 127), 0);

  // A3 at 2100 (f = 64) pairs with B (T = 12096 - 16864 = -4768, outside),
  // B2 at 2550 (f = -128) with A3: T = 3600 - 192 = 3408, bin 88 of slot 0
  // and bin 113 of slot 1
  tof_strobe(2100, 0, TOF_GAMMA, 64);
  tof_strobe(2550, 1, TOF_NEUTRON, -128);
  tof_write(TOF_CTRL, 0, 0xF, 2600);
  tof_until(2700);
  tof_check_bins("bound", 0, slot0_bins);
  tof_check_bins("bound", 1, slot1_bins);
  CHECK_EQ("bound: slot 1 pairs", cm_tof_pairs(1), 3);
  CHECK_EQ("bound: slot 1 counted", cm_tof_counted(1), 1);
}

// Beyond the bound only an event of the earlier event's role between the two
// prevents a pair. Window [-512, 512) at w = 3. The start of 1000 pairs with
// the stops of 1020 (T = 160, bin 84) and 1040 (T = 320, bin 104), the
// starts of 1050 (T = -80, bin 54) and 1060 (T = -160, bin 44) both with the
// stop of 1040, and the stop of 1070 with the start of 1060 only (T = 80,
// bin 74), never with that of 1050.
static void case_tof_later_role(void) {
  static const int64_t slot0_bins[] = {84, 1, 104, 1, 54, 1, 44, 1, 74, 1, -1};

  tof_reset();
  tof_write(TOF_SLOT(0), tof_slot_word(0, 1, 1, 2), 0xF, 200);
  tof_write(TOF_WINDOW(0), tof_window_word(-512, 3), 0xF, 202);
  tof_write(TOF_CTRL, 1, 0xF, 204);

  tof_strobe(1000, 0, TOF_GAMMA, 0);
  tof_strobe(1020, 1, TOF_NEUTRON, 0);
  tof_strobe(1040, 1, TOF_NEUTRON, 0);
  tof_strobe(1050, 0, TOF_GAMMA, 0);
  tof_strobe(1060, 0, TOF_GAMMA, 0);
  tof_strobe(1070, 1, TOF_NEUTRON, 0);
  tof_write(TOF_CTRL, 0, 0xF, 1100);
  tof_until(1200);
  tof_check_bins("later role", 0, slot0_bins);
  CHECK_EQ("later role: pairs", cm_tof_pairs(0), 5);
  CHECK_EQ("later role: counted", cm_tof_counted(0), 5);
}

// As run_samples, over edges first to last only
static void tof_model_samples(const int *delay, uint32_t channels, int64_t first, int64_t last) {
  int64_t edge;
  int     ch;

  for (edge = first; edge <= last; edge++) {
    for (ch = 0; ch < 16; ch++) {
      int64_t m2 = edge - 1 - delay[ch];
      if ((channels >> ch) & 1 && m2 >= 0 && (m2 & 1) == 0) {
        cm_model_sample(ch, edge, pulse_code(m2 / 2));
      }
    }
    cm_model_advance(edge);
  }
}

// Two channels through the whole model: the pulse of case_pulse on channel
// 0, and the same pulse 10 edges later on channel 1. Both release as
// neutrons with o = -1 and q = 15, so f = -1 (time base 201 = TS(203) + 2 o).
// The strobes are at 203 + 1024 and 213 + 1024, and T = 80.
static void case_tof_model(void) {
  static const int     delay[16]       = {0, 10};
  static const int64_t second_pulse[1] = {900};
  uint32_t value;
  int      fine = 0;

  cm_model_reset();
  cm_model_apb_write(0x400, 0x241, 0xF, 0, 1);
  cm_model_apb_write(0x440, 0x241, 0xF, 0, 1);
  load_root_tree(0x00400064);
  CHECK_EQ("RUN at edge 0", cm_model_apb_write(0x008, 1, 0xF, 0, 1), 0);
  CHECK_EQ("TOF_SLOT in the reset sweep refused",
           cm_model_apb_write(TOF_SLOT(0), 0x00012210, 0xF, 135, 0), 1);
  CHECK_EQ("TOF_SLOT through the model",
           cm_model_apb_write(TOF_SLOT(0), 0x00012210, 0xF, 140, 0), 0);
  CHECK_EQ("ENABLE through the model", cm_model_apb_write(TOF_CTRL, 1, 0xF, 144, 0), 0);

  CHECK_EQ("TOF_CTRL read error", cm_model_apb_read_error(TOF_CTRL, 0), 0);
  CHECK_EQ("TOF_WINDOW 7 read error", cm_model_apb_read_error(TOF_WINDOW(7), 0), 0);
  CHECK_EQ("0x308 unmapped", cm_model_apb_read_error(0x308, 0), 1);
  CHECK_EQ("0x360 unmapped", cm_model_apb_read_error(0x360, 0), 1);
  CHECK_EQ("first bin mapped", cm_model_apb_read_error(0x1000, 0), 0);
  CHECK_EQ("last bin mapped", cm_model_apb_read_error(0x1FFC, 0), 0);
  CHECK_EQ("0x2000 unmapped", cm_model_apb_read_error(0x2000, 0), 1);
  CHECK_EQ("TOF_SLOT read", cm_model_apb_read(TOF_SLOT(0), &value) && value == 0x00012210, 1);

  run_samples(delay, 0x3, 1300);
  CHECK_EQ("fine field of channel 0", cm_model_strobe_fine(0, 1227, &fine), 1);
  CHECK_EQ("f of channel 0", fine, -1);
  CHECK_EQ("fine field of channel 1", cm_model_strobe_fine(1, 1237, &fine), 1);
  CHECK_EQ("f of channel 1", fine, -1);
  CHECK_EQ("no strobe of channel 0 at 1237", cm_model_strobe_fine(0, 1237, &fine), 0);
  CHECK_EQ("TOF_STATUS read while PAIRING", cm_model_apb_read(TOF_STATUS, &value), 1);
  CHECK_EQ("TOF_STATUS value while PAIRING", value, TOF_PAIRING);
  CHECK_EQ("bin read while PAIRING not known", cm_model_apb_read(0x1000 + 4 * 80, &value), 0);
  CHECK_EQ("bin 80 from the model's strobes", cm_tof_bin(0, 80), 1);
  CHECK_EQ("one pair", cm_tof_pairs(0), 1);

  // A second run with channel 0 off and a pulse from sample 900 on channel 1
  // alone, triggering at sample 901 (port edge 1813): its stop at 2837 would
  // pair with the start of 1227 (T = 12880) had the run start at 1404 not
  // emptied the stored events
  CHECK_EQ("RUN = 0", cm_model_apb_write(0x008, 0, 0xF, 1302, 0), 0);
  tof_model_samples(delay, 0x3, 1301, 1400);
  cm_model_apb_write(0x400, 0x240, 0xF, 1402, 1);
  CHECK_EQ("second RUN", cm_model_apb_write(0x008, 1, 0xF, 1404, 1), 0);
  waveform(-1, 0, 1, second_pulse);
  tof_model_samples(delay, 0x3, 1401, 2900);
  waveform(-1, 0, 0, NULL);
  CHECK_EQ("stop of the second run", cm_model_strobe_fine(1, 2837, &fine), 1);
  CHECK_EQ("no pair across the second run start", cm_tof_pairs(0), 1);

  CHECK_EQ("ENABLE = 0 through the model", cm_model_apb_write(TOF_CTRL, 0, 0xF, 2902, 0), 0);
  tof_model_samples(delay, 0x3, 2901, 2930);
  CHECK_EQ("bin read when IDLE known", cm_model_apb_read(0x1000 + 4 * 80, &value), 1);
  CHECK_EQ("bin 80 read", value, 1);
  CHECK_EQ("bin 79 read", cm_model_apb_read(0x1000 + 4 * 79, &value) && value == 0, 1);
  CHECK_EQ("TOF_STATUS read when IDLE", cm_model_apb_read(TOF_STATUS, &value) && value == 0, 1);
  CHECK_EQ("bin write refused", cm_model_apb_write(0x1000 + 4 * 80, 0, 0xF, 2932, 0), 1);
  CHECK_EQ("bin unchanged by the write", cm_tof_bin(0, 80), 1);
  CHECK_EQ("TOF_STATUS write refused", cm_model_apb_write(TOF_STATUS, 0, 0xF, 2934, 0), 1);
}

// An early crossing: a step of 90 codes from sample 95, below the trigger
// threshold of 100, under the pulse of sample 100, with PRE = 4 and a CFD
// fraction of 32/256. The trigger is sample 101 (port edge 203), the gate
// starts at sample 97 on the step, and the CFD level (about 60 codes) is
// below it, so o = -PRE, q = 0 and f = -64, with the time base at
// TS(203) - 8 = 195.
static void case_tof_early(void) {
  static const int     delay[16] = {0};
  static const int64_t pulse[1]  = {100};
  uint32_t words[10];
  int64_t  hold, issue;
  int      fine = 0;

  cm_model_reset();
  cm_model_apb_write(0x400, 0x241, 0xF, 0, 1);
  cm_model_apb_write(0x418, 0x08401004, 0xF, 0, 1);
  cm_model_apb_write(0x41C, 0x20001810, 0xF, 0, 1);
  load_root_tree(0x00400064);
  CHECK_EQ("early crossing: RUN", cm_model_apb_write(0x008, 1, 0xF, 0, 1), 0);
  waveform(95, 90, 1, pulse);
  run_samples(delay, 1, 1300);
  waveform(-1, 0, 0, NULL);
  CHECK_EQ("early crossing: one record", cm_model_next_record(words, &hold, &issue), 1);
  CHECK_EQ("early crossing: flag bit 3", (field21(word64(words, 4), 21) >> 3) & 1, 1);
  CHECK_EQ("early crossing: fraction", word64(words, 1) & 0xF, 0);
  CHECK_EQ("early crossing: time base", word64(words, 1) >> 4, 195);
  CHECK_EQ("early crossing: strobe", cm_model_strobe_fine(0, 1227, &fine), 1);
  CHECK_EQ("early crossing: f = -16 PRE", fine, -64);
}

// ============================================================================
// Gain tracking
// ============================================================================
#define GAIN_CTRL_REG      0x180
#define GAIN_EDGE_REG      0x184
#define GAIN_HALF_REG      0x188
#define GAIN_WEIGHT_REG    0x18C
#define GAIN_THRESHOLD_REG 0x190
#define GAIN_STEP_REG      0x194
#define GAIN_LIMIT_REG     0x198
#define GAIN_LIVE_REG      0x1C0
#define ENERGY_MAX         ((1 << 20) - 1)
#define ENERGY_MIN         (-(1 << 20))

static int unit_gain(int ch) {
  int gain, accum;
  cm_gain_unit_state(ch, &gain, &accum);
  return gain;
}

static int unit_accum(int ch) {
  int gain, accum;
  cm_gain_unit_state(ch, &gain, &accum);
  return accum;
}

// Channel 0 tracked with the weights given, its G_0 loaded and A cleared
static void unit_setup(int edge, int half, int low, int high, int threshold, int step, int limit,
                       int base) {
  cm_gain_unit_reset();
  cm_gain_unit_config(1, edge, half, low, high, threshold, step, limit);
  cm_gain_unit_base(0, base);
  cm_gain_unit_command(1, 0);
}

// A decision of one class and energy from A = 0, giving the new A
static int window_addend(int class_id, int energy) {
  cm_gain_unit_command(0, 0xFFFF);
  cm_gain_unit_decision(0, class_id, energy);
  return unit_accum(0);
}

static void case_gain_windows(void) {
  unit_setup(1000, 100, 1, 1, 2, 1, 64, 256);
  CHECK_EQ("E_c - H - 1 outside", window_addend(0, 899), 0);
  CHECK_EQ("E_c - H low window", window_addend(0, 900), 1);
  CHECK_EQ("E_c - 1 low window", window_addend(0, 999), 1);
  CHECK_EQ("E_c high window", window_addend(0, 1000), -1);
  CHECK_EQ("E_c + H - 1 high window", window_addend(0, 1099), -1);
  CHECK_EQ("E_c + H outside", window_addend(0, 1100), 0);
  CHECK_EQ("neutron not counted", window_addend(1, 950), 0);
  CHECK_EQ("pile-up not counted", window_addend(2, 950), 0);
  CHECK_EQ("saturated not counted", window_addend(3, 950), 0);
  cm_gain_unit_command(0, 0xFFFF);
  CHECK_EQ("untracked channel not counted", cm_gain_unit_decision(1, 0, 950), 0);
  CHECK_EQ("untracked channel A", unit_accum(1), 0);

  // Windows at both ends of the energy range
  unit_setup(-1, ENERGY_MAX, 1, 1, 2, 1, 64, 256);
  CHECK_EQ("energy -2^20 in the low window", window_addend(0, ENERGY_MIN), 1);
  CHECK_EQ("energy -2 in the low window", window_addend(0, -2), 1);
  CHECK_EQ("energy -1 in the high window", window_addend(0, -1), -1);
  CHECK_EQ("energy 2^20 - 3 in the high window", window_addend(0, ENERGY_MAX - 2), -1);
  CHECK_EQ("energy 2^20 - 2 outside", window_addend(0, ENERGY_MAX - 1), 0);
  CHECK_EQ("energy 2^20 - 1 outside", window_addend(0, ENERGY_MAX), 0);
}

static void case_gain_excess(void) {
  int triple, limits = 0;

  // a = 3, K = 4: the excess is kept, so three of four lows step
  unit_setup(1000, 100, 3, 1, 4, 1, 64, 256);
  cm_gain_unit_decision(0, 0, 950);
  CHECK_EQ("a = 3, K = 4: first low A", unit_accum(0), 3);
  CHECK_EQ("a = 3, K = 4: first low G", unit_gain(0), 256);
  cm_gain_unit_decision(0, 0, 950);
  CHECK_EQ("a = 3, K = 4: second low A = 6 - 4", unit_accum(0), 2);
  CHECK_EQ("a = 3, K = 4: second low steps up", unit_gain(0), 257);
  cm_gain_unit_decision(0, 0, 950);
  cm_gain_unit_decision(0, 0, 950);
  CHECK_EQ("a = 3, K = 4: fourth low A", unit_accum(0), 0);
  CHECK_EQ("a = 3, K = 4: fourth low G", unit_gain(0), 259);
  cm_gain_unit_decision(0, 0, 1050);
  CHECK_EQ("a = 3, K = 4: high A = -1", unit_accum(0), -1);

  // a = 1, b = 2, K = 2: lows and highs at 2 : 1 step up and down equally
  unit_setup(1000, 100, 1, 2, 2, 1, 1000, 1000);
  for (triple = 0; triple < 30; triple++) {
    limits += cm_gain_unit_decision(0, 0, 950);
    limits += cm_gain_unit_decision(0, 0, 950);
    if (triple == 0) {
      CHECK_EQ("b : a stream: second low steps up", unit_gain(0), 1001);
    }
    limits += cm_gain_unit_decision(0, 0, 1050);
  }
  CHECK_EQ("b : a stream: G back at G_0", unit_gain(0), 1000);
  CHECK_EQ("b : a stream: A back at 0", unit_accum(0), 0);
  CHECK_EQ("b : a stream: no limit", limits, 0);

  // a = 2, b = 3, K = 5: three lows and two highs return to the start
  unit_setup(1000, 100, 2, 3, 5, 1, 1000, 1000);
  for (triple = 0; triple < 20; triple++) {
    cm_gain_unit_decision(0, 0, 1050);
    cm_gain_unit_decision(0, 0, 950);
    cm_gain_unit_decision(0, 0, 950);
    cm_gain_unit_decision(0, 0, 1050);
    cm_gain_unit_decision(0, 0, 950);
  }
  CHECK_EQ("3 : 2 stream with a = 2, b = 3: G", unit_gain(0), 1000);
  CHECK_EQ("3 : 2 stream with a = 2, b = 3: A", unit_accum(0), 0);
}

static void case_gain_bounds(void) {
  int step, limit;

  // G_0 = 1000, M = 500, S = 100, a step on every window gamma
  unit_setup(1000, 100, 1, 1, 1, 100, 500, 1000);
  limit = 0;
  for (step = 0; step < 5; step++) {
    limit |= cm_gain_unit_decision(0, 0, 950);
  }
  CHECK_EQ("five up steps reach U_G = 1500", unit_gain(0), 1500);
  CHECK_EQ("five up steps without the flag", limit, 0);
  CHECK_EQ("up step at U_G sets the flag", cm_gain_unit_decision(0, 0, 950), 1);
  CHECK_EQ("up step at U_G leaves G", unit_gain(0), 1500);

  // M lowered to 10 with G at 1500: [990, 1010]
  cm_gain_unit_config(1, 1000, 100, 1, 1, 1, 100, 10);
  CHECK_EQ("lowered M: up step from above U_G flagged", cm_gain_unit_decision(0, 0, 950), 1);
  CHECK_EQ("lowered M: up step from above U_G leaves G", unit_gain(0), 1500);
  CHECK_EQ("lowered M: down step from above U_G not flagged", cm_gain_unit_decision(0, 0, 1050), 0);
  CHECK_EQ("lowered M: down step moves S", unit_gain(0), 1400);
  for (step = 0; step < 4; step++) {
    cm_gain_unit_decision(0, 0, 1050);
  }
  CHECK_EQ("lowered M: down steps to 1000", unit_gain(0), 1000);
  CHECK_EQ("lowered M: down step cut short at L_G flagged", cm_gain_unit_decision(0, 0, 1050), 1);
  CHECK_EQ("lowered M: down step cut short at L_G = 990", unit_gain(0), 990);
  CHECK_EQ("lowered M: down step at L_G flagged", cm_gain_unit_decision(0, 0, 1050), 1);
  CHECK_EQ("lowered M: down step at L_G leaves G", unit_gain(0), 990);
  CHECK_EQ("lowered M: up step cut short at U_G flagged", cm_gain_unit_decision(0, 0, 950), 1);
  CHECK_EQ("lowered M: up step cut short at U_G = 1010", unit_gain(0), 1010);

  // G_0 = 0 with M = 0 stops both ways
  unit_setup(1000, 100, 1, 1, 1, 1, 0, 0);
  CHECK_EQ("G_0 = 0, M = 0: up step flagged", cm_gain_unit_decision(0, 0, 950), 1);
  CHECK_EQ("G_0 = 0, M = 0: up step leaves G", unit_gain(0), 0);
  CHECK_EQ("G_0 = 0, M = 0: down step flagged", cm_gain_unit_decision(0, 0, 1050), 1);
  CHECK_EQ("G_0 = 0, M = 0: down step leaves G", unit_gain(0), 0);
  CHECK_EQ("G_0 = 0, M = 0: A after the steps", unit_accum(0), 0);

  // Bounds at the ends of the gain range
  unit_setup(1000, 100, 1, 1, 1, 10, 100, 65530);
  CHECK_EQ("U_G = 65535: up step flagged", cm_gain_unit_decision(0, 0, 950), 1);
  CHECK_EQ("U_G = 65535: up step cut short", unit_gain(0), 65535);
  unit_setup(1000, 100, 1, 1, 1, 60, 100, 50);
  CHECK_EQ("L_G = 0: down step flagged", cm_gain_unit_decision(0, 0, 1050), 1);
  CHECK_EQ("L_G = 0: down step cut short", unit_gain(0), 0);
  CHECK_EQ("L_G = 0: up step from 0 not flagged", cm_gain_unit_decision(0, 0, 950), 0);
  CHECK_EQ("L_G = 0: up step from 0", unit_gain(0), 60);

  // Commands and reset
  cm_gain_unit_decision(0, 0, 950);
  cm_gain_unit_config(1, 1000, 100, 1, 1, 4, 60, 100);
  cm_gain_unit_decision(0, 0, 950);
  cm_gain_unit_command(0, 1);
  CHECK_EQ("clear command: A", unit_accum(0), 0);
  CHECK_EQ("clear command keeps G", unit_gain(0), 120);
  cm_gain_unit_decision(0, 0, 950);
  cm_gain_unit_command(1, 0);
  CHECK_EQ("reload command: G = G_0", unit_gain(0), 50);
  CHECK_EQ("reload command: A", unit_accum(0), 0);
  cm_gain_unit_reset();
  CHECK_EQ("unit reset: G = 256", unit_gain(0), 256);
  CHECK_EQ("unit reset: channel 15 G = 256", unit_gain(15), 256);
}

// ----------------------------------------------------------------------------
// Registers and reads through the block model
// ----------------------------------------------------------------------------
static uint32_t gain_read(int addr, int64_t done) {
  uint32_t value = 0;

  cm_model_advance(done - 1);
  CHECK_EQ("gain read known", cm_model_apb_read(addr, &value), 1);
  return value;
}

static int gain_live_gain(int ch, int64_t done) {
  return (int)(gain_read(GAIN_LIVE_REG + 4 * ch, done) & 0xFFFF);
}

static int gain_live_accum(int ch, int64_t done) {
  return (int16_t)(gain_read(GAIN_LIVE_REG + 4 * ch, done) >> 16);
}

// A refused write changes nothing; CFG_ERROR as stated
static void gain_refused(const char *name, int addr, uint32_t data, int idle, int cfg_error) {
  uint32_t before, after;
  char     label[96];

  cm_model_apb_read(addr, &before);
  snprintf(label, sizeof(label), "%s refused", name);
  CHECK_EQ(label, cm_model_apb_write(addr, data, 0xF, 0, idle), 1);
  snprintf(label, sizeof(label), "%s CFG_ERROR", name);
  CHECK_EQ(label, cmm_gain_cfg_error(), cfg_error);
  cm_model_apb_read(addr, &after);
  snprintf(label, sizeof(label), "%s leaves the register", name);
  CHECK_EQ(label, after, before);
}

static void gain_accepted(const char *name, int addr, uint32_t data, uint32_t expected) {
  uint32_t value;
  char     label[96];

  snprintf(label, sizeof(label), "%s accepted", name);
  CHECK_EQ(label, cm_model_apb_write(addr, data, 0xF, 0, 1), 0);
  cm_model_apb_read(addr, &value);
  snprintf(label, sizeof(label), "%s reads back", name);
  CHECK_EQ(label, value, expected);
}

static void case_gain_registers(void) {
  static const int settings[6] = {GAIN_CTRL_REG, GAIN_EDGE_REG, GAIN_HALF_REG, GAIN_WEIGHT_REG,
                                  GAIN_THRESHOLD_REG, GAIN_STEP_REG};
  static const char *names[6]  = {"GAIN_CTRL busy", "GAIN_EDGE busy", "GAIN_HALF busy",
                                  "GAIN_WEIGHT busy", "GAIN_THRESHOLD busy", "GAIN_STEP busy"};
  uint32_t value;
  int      index;

  cm_model_reset();
  cm_model_apb_read(GAIN_CTRL_REG, &value);
  CHECK_EQ("GAIN_CTRL reset", value, 0);
  cm_model_apb_read(GAIN_EDGE_REG, &value);
  CHECK_EQ("GAIN_EDGE reset", value, 0x00001000);
  cm_model_apb_read(GAIN_HALF_REG, &value);
  CHECK_EQ("GAIN_HALF reset", value, 0x00000400);
  cm_model_apb_read(GAIN_WEIGHT_REG, &value);
  CHECK_EQ("GAIN_WEIGHT reset", value, 0x00000101);
  cm_model_apb_read(GAIN_THRESHOLD_REG, &value);
  CHECK_EQ("GAIN_THRESHOLD reset", value, 0x00000040);
  cm_model_apb_read(GAIN_STEP_REG, &value);
  CHECK_EQ("GAIN_STEP reset", value, 0x00400001);
  cm_model_apb_read(GAIN_LIMIT_REG, &value);
  CHECK_EQ("GAIN_LIMIT reset", value, 0);
  cm_model_apb_read(GAIN_LIVE_REG, &value);
  CHECK_EQ("GAIN_LIVE channel 0 reset", value, 0x00000100);
  cm_model_apb_read(GAIN_LIVE_REG + 60, &value);
  CHECK_EQ("GAIN_LIVE channel 15 reset", value, 0x00000100);

  // Idle-only rule, whatever the value
  for (index = 0; index < 6; index++) {
    cm_model_apb_read(settings[index], &value);
    gain_refused(names[index], settings[index], value, 0, 1);
  }

  // Window ranges against the 21-bit energy range
  gain_accepted("E_c = -1", GAIN_EDGE_REG, 0x001FFFFF, 0x001FFFFF);
  gain_accepted("H = 2^20 - 1 with E_c = -1", GAIN_HALF_REG, 0x000FFFFF, 0x000FFFFF);
  gain_refused("H = 2^20 with E_c = -1", GAIN_HALF_REG, 0x00100000, 1, 1);
  gain_refused("E_c = -2 with H = 2^20 - 1", GAIN_EDGE_REG, 0x001FFFFE, 1, 1);
  gain_accepted("E_c = 0 with H = 2^20 - 1", GAIN_EDGE_REG, 0, 0);
  gain_refused("E_c = 1 with H = 2^20 - 1", GAIN_EDGE_REG, 1, 1, 1);
  gain_refused("H = 0", GAIN_HALF_REG, 0, 1, 1);
  gain_accepted("H = 1024", GAIN_HALF_REG, 0x400, 0x400);
  gain_accepted("E_c = 2^20 - 1 - H", GAIN_EDGE_REG, ENERGY_MAX - 1024, ENERGY_MAX - 1024);
  gain_refused("E_c = 2^20 - H", GAIN_EDGE_REG, ENERGY_MAX - 1023, 1, 1);
  gain_accepted("E_c = -2^20 + H", GAIN_EDGE_REG, (uint32_t)(ENERGY_MIN + 1024) & 0x1FFFFF,
                (uint32_t)(ENERGY_MIN + 1024) & 0x1FFFFF);
  gain_refused("E_c = -2^20 + H - 1", GAIN_EDGE_REG, (uint32_t)(ENERGY_MIN + 1023) & 0x1FFFFF, 1, 1);
  gain_accepted("E_c bits 31:21 ignored", GAIN_EDGE_REG, 0xFFE01000, 0x00001000);

  // Weights and threshold
  gain_refused("a = 0", GAIN_WEIGHT_REG, 0x0100, 1, 1);
  gain_refused("b = 0", GAIN_WEIGHT_REG, 0x0001, 1, 1);
  gain_refused("a = 65 above K = 64", GAIN_WEIGHT_REG, 0x0141, 1, 1);
  gain_refused("b = 65 above K = 64", GAIN_WEIGHT_REG, 0x4101, 1, 1);
  gain_accepted("a = b = 64 with K = 64", GAIN_WEIGHT_REG, 0x4040, 0x4040);
  gain_refused("K = 63 below max(a, b)", GAIN_THRESHOLD_REG, 63, 1, 1);
  gain_accepted("K = 32767", GAIN_THRESHOLD_REG, 32767, 32767);
  gain_refused("K = 32768", GAIN_THRESHOLD_REG, 32768, 1, 1);
  gain_accepted("a = b = 255", GAIN_WEIGHT_REG, 0xFFFF, 0xFFFF);
  gain_accepted("K = 255", GAIN_THRESHOLD_REG, 255, 255);
  gain_accepted("a = 2, b = 1", GAIN_WEIGHT_REG, 0x0102, 0x0102);
  gain_refused("K = 1 with a = 2", GAIN_THRESHOLD_REG, 1, 1, 1);
  gain_accepted("a = 1, b = 2", GAIN_WEIGHT_REG, 0x0201, 0x0201);
  gain_refused("K = 1 with b = 2", GAIN_THRESHOLD_REG, 1, 1, 1);
  gain_accepted("a = b = 1", GAIN_WEIGHT_REG, 0x0101, 0x0101);
  gain_accepted("K = 1 with a = b = 1", GAIN_THRESHOLD_REG, 1, 1);
  gain_refused("b = 2 above K = 1", GAIN_WEIGHT_REG, 0x0201, 1, 1);

  // Step and limit
  gain_refused("S = 0", GAIN_STEP_REG, 0x00400000, 1, 1);
  gain_accepted("S = 1, M = 0", GAIN_STEP_REG, 0x00000001, 0x00000001);
  gain_accepted("S = 65535, M = 65535", GAIN_STEP_REG, 0xFFFFFFFF, 0xFFFFFFFF);
  CHECK_EQ("GAIN_STEP byte 2 alone accepted", cm_model_apb_write(GAIN_STEP_REG, 0x00070000, 0x4, 0, 1), 0);
  cm_model_apb_read(GAIN_STEP_REG, &value);
  CHECK_EQ("GAIN_STEP byte 2 alone merged", value, 0xFF07FFFF);
  gain_accepted("GAIN_CTRL bits 31:16 ignored", GAIN_CTRL_REG, 0xFFFF8001, 0x8001);

  // Read-only, unmapped and any-time registers
  gain_refused("GAIN_LIVE write", GAIN_LIVE_REG + 8, 0x12345678, 1, 0);
  gain_refused("0x019C write", 0x19C, 0, 1, 0);
  CHECK_EQ("0x0182 write refused", cm_model_apb_write(0x182, 0, 0xF, 0, 1), 1);
  CHECK_EQ("0x019C read unmapped", cm_model_apb_read_error(0x19C, 1), 1);
  CHECK_EQ("0x01BC read unmapped", cm_model_apb_read_error(0x1BC, 1), 1);
  CHECK_EQ("0x0198 read mapped", cm_model_apb_read_error(0x198, 0), 0);
  CHECK_EQ("0x01C0 read mapped", cm_model_apb_read_error(0x1C0, 0), 0);
  CHECK_EQ("0x01FC read mapped", cm_model_apb_read_error(0x1FC, 0), 0);
  CHECK_EQ("GAIN_LIMIT written while busy", cm_model_apb_write(GAIN_LIMIT_REG, 0xFFFF, 0xF, 0, 0), 0);
}

// Decisions given straight to the loop, with every write at an idle edge
static void case_gain_lags(void) {
  int64_t decide;
  int     gain, accum, limit, up, down, direction;

  cm_model_reset();
  cm_model_apb_write(GAIN_THRESHOLD_REG, 2, 0xF, 0, 1);
  cm_model_apb_write(GAIN_STEP_REG, 0x0005000A, 0xF, 0, 1);
  cm_model_apb_write(GAIN_CTRL_REG, 0x0001, 0xF, 0, 1);
  cm_model_advance(50);
  CHECK_EQ("low gamma, no limit", cmm_gain_decision(0, 0, 4000, 100), 0);
  CHECK_EQ("A read at t_d + 4", gain_live_accum(0, 104), 0);
  CHECK_EQ("A read at t_d + 5", gain_live_accum(0, 105), 1);

  // Up step cut short at G_0 + M = 261
  CHECK_EQ("up step past U_G sets the flag", cmm_gain_decision(0, 0, 4000, 200), 1);
  cm_model_advance(199);
  cm_model_gain_state(0, &gain, &accum, &limit);
  CHECK_EQ("state before t_d: A", accum, 1);
  CHECK_EQ("state before t_d: limit", limit, 0);
  cm_model_gain_step_count(0, &up, &down);
  CHECK_EQ("steps before t_d", up, 0);
  cm_model_gain_last_step(0, &decide, &direction);
  CHECK_EQ("last step known ahead of t_d", decide, 200);
  CHECK_EQ("last step up", direction, 1);
  CHECK_EQ("gain load at t_d + 3", cmm_gain_at(0, 203), 256);
  CHECK_EQ("gain load at t_d + 4", cmm_gain_at(0, 204), 261);
  CHECK_EQ("A read at t_d + 4", gain_live_accum(0, 204), 1);
  CHECK_EQ("G read at t_d + 5", gain_live_gain(0, 205), 256);
  CHECK_EQ("A read at t_d + 5", gain_live_accum(0, 205), 0);
  CHECK_EQ("G read at t_d + 6", gain_live_gain(0, 206), 261);
  cm_model_gain_state(0, &gain, &accum, &limit);
  CHECK_EQ("state after t_d: G", gain, 261);
  CHECK_EQ("state after t_d: limit", limit, 1);
  cm_model_gain_step_count(0, &up, &down);
  CHECK_EQ("steps after t_d: up", up, 1);
  CHECK_EQ("steps after t_d: down", down, 0);
  CHECK_EQ("GAIN_LIMIT read at t_d + 6", gain_read(GAIN_LIMIT_REG, 206), 0);
  CHECK_EQ("GAIN_LIMIT read at t_d + 7", gain_read(GAIN_LIMIT_REG, 207), 1);

  // A clear completing at the bit's own set edge t_d + 4 leaves it, and a
  // later one clears it
  cm_model_apb_write(GAIN_LIMIT_REG, 1, 0xF, 204, 0);
  CHECK_EQ("GAIN_LIMIT after a clear at t_d + 4", gain_read(GAIN_LIMIT_REG, 208), 1);
  cm_model_apb_write(GAIN_LIMIT_REG, 0xFFFE, 0xF, 209, 0);
  CHECK_EQ("GAIN_LIMIT after a clear of other bits", gain_read(GAIN_LIMIT_REG, 213), 1);
  cm_model_apb_write(GAIN_LIMIT_REG, 1, 0xF, 214, 0);
  CHECK_EQ("GAIN_LIMIT after a clear at t_d + 14", gain_read(GAIN_LIMIT_REG, 218), 0);

  // A stopped step at t_d = 400, cleared at t_d + 5
  cmm_gain_decision(0, 0, 4000, 300);
  CHECK_EQ("up step at U_G sets the flag", cmm_gain_decision(0, 0, 4000, 400), 1);
  CHECK_EQ("GAIN_LIMIT read at t_d + 7", gain_read(GAIN_LIMIT_REG, 407), 1);
  cm_model_apb_write(GAIN_LIMIT_REG, 1, 0xF, 405, 0);
  CHECK_EQ("GAIN_LIMIT after a clear at t_d + 5", gain_read(GAIN_LIMIT_REG, 409), 0);
  CHECK_EQ("G stays at U_G", gain_live_gain(0, 420), 261);
  cm_model_gain_step_count(0, &up, &down);
  CHECK_EQ("steps counted at U_G", up, 2);

  // Down steps and a neutron on another channel
  cmm_gain_decision(0, 0, 4200, 500);
  cmm_gain_decision(0, 0, 4200, 502);
  cmm_gain_decision(1, 1, 4000, 504);
  CHECK_EQ("down step from U_G", gain_live_gain(0, 520), 251);
  CHECK_EQ("untracked channel 1 untouched", gain_read(GAIN_LIVE_REG + 4, 520), 0x100);
  cm_model_gain_step_count(0, &up, &down);
  CHECK_EQ("down steps counted", down, 1);
  cm_model_gain_last_step(0, &decide, &direction);
  CHECK_EQ("last step at t_d = 502", decide, 502);
  CHECK_EQ("last step down", direction, -1);
}

// A of channels 0 and 5 at 1 from low gammas, then one idle write
static void gain_prime(int64_t decide) {
  cmm_gain_decision(0, 0, 4000, decide);
  cmm_gain_decision(5, 0, 4000, decide + 1);
}

static void gain_clear_check(const char *name, int addr, uint32_t data, int64_t *edge) {
  char label[96];

  gain_prime(*edge);
  CHECK_EQ("gain primed", gain_live_accum(5, *edge + 10), 1);
  snprintf(label, sizeof(label), "%s accepted", name);
  CHECK_EQ(label, cm_model_apb_write(addr, data, 0xF, *edge + 10, 1), 0);
  snprintf(label, sizeof(label), "%s: channel 0 A", name);
  CHECK_EQ(label, gain_live_accum(0, *edge + 12), 0);
  snprintf(label, sizeof(label), "%s: channel 5 A", name);
  CHECK_EQ(label, gain_live_accum(5, *edge + 12), 0);
  *edge += 100;
}

static void case_gain_commands(void) {
  int64_t edge = 100;

  cm_model_reset();
  cm_model_apb_write(GAIN_THRESHOLD_REG, 8, 0xF, 0, 1);
  cm_model_apb_write(GAIN_CTRL_REG, 0xFFFF, 0xF, 0, 1);
  cm_model_advance(50);

  // Only a change of window, weight or K clears A, also with its old value
  gain_prime(edge);
  CHECK_EQ("GAIN_STEP accepted", cm_model_apb_write(GAIN_STEP_REG, 0x00400002, 0xF, edge + 10, 1), 0);
  CHECK_EQ("GAIN_STEP keeps channel 0 A", gain_live_accum(0, edge + 12), 1);
  CHECK_EQ("GAIN_STEP keeps channel 5 A", gain_live_accum(5, edge + 12), 1);
  cm_model_apb_write(GAIN_EDGE_REG, 0x1000, 0xF, edge + 13, 1);
  edge += 100;
  gain_clear_check("GAIN_EDGE", GAIN_EDGE_REG, 0x1000, &edge);
  gain_clear_check("GAIN_HALF", GAIN_HALF_REG, 0x400, &edge);
  gain_clear_check("GAIN_WEIGHT", GAIN_WEIGHT_REG, 0x101, &edge);
  gain_clear_check("GAIN_THRESHOLD", GAIN_THRESHOLD_REG, 8, &edge);

  // A refused write clears nothing
  gain_prime(edge);
  CHECK_EQ("refused GAIN_HALF", cm_model_apb_write(GAIN_HALF_REG, 0, 0xF, edge + 10, 1), 1);
  CHECK_EQ("refused GAIN_HALF keeps A", gain_live_accum(5, edge + 12), 1);
  CHECK_EQ("busy GAIN_EDGE", cm_model_apb_write(GAIN_EDGE_REG, 0x1000, 0xF, edge + 13, 0), 1);
  CHECK_EQ("busy GAIN_EDGE keeps A", gain_live_accum(5, edge + 15), 1);

  // Enable off freezes, enable on clears
  CHECK_EQ("channel 5 off", cm_model_apb_write(GAIN_CTRL_REG, 0xFFDF, 0xF, edge + 20, 1), 0);
  CHECK_EQ("channel 5 off keeps its A", gain_live_accum(5, edge + 22), 1);
  cmm_gain_decision(5, 0, 4000, edge + 30);
  CHECK_EQ("channel 5 off counts no gamma", gain_live_accum(5, edge + 40), 1);
  CHECK_EQ("channel 5 on", cm_model_apb_write(GAIN_CTRL_REG, 0xFFFF, 0xF, edge + 41, 1), 0);
  CHECK_EQ("channel 5 on clears its A", gain_live_accum(5, edge + 43), 0);
  CHECK_EQ("channel 0 A kept by the enable write", gain_live_accum(0, edge + 43), 1);
  edge += 100;

  // CH_ENERGY reloads G and clears A of its own channel
  cm_model_apb_write(GAIN_THRESHOLD_REG, 1, 0xF, edge, 1);
  cmm_gain_decision(0, 0, 4000, edge + 10);
  cmm_gain_decision(5, 0, 4000, edge + 12);
  cm_model_apb_write(GAIN_THRESHOLD_REG, 2, 0xF, edge + 20, 1);
  gain_prime(edge + 30);
  CHECK_EQ("channel 0 stepped up", gain_live_gain(0, edge + 40), 258);
  CHECK_EQ("CH_ENERGY of channel 0", cm_model_apb_write(0x420, 0x00080200, 0xF, edge + 41, 1), 0);
  CHECK_EQ("CH_ENERGY loads G", gain_live_gain(0, edge + 43), 512);
  CHECK_EQ("CH_ENERGY clears A", gain_live_accum(0, edge + 43), 0);
  CHECK_EQ("channel 5 G kept", gain_live_gain(5, edge + 43), 258);
  CHECK_EQ("channel 5 A kept", gain_live_accum(5, edge + 43), 1);
  CHECK_EQ("gain load after the reload", cmm_gain_at(0, edge + 42), 512);
  CHECK_EQ("gain load at the reload edge", cmm_gain_at(0, edge + 41), 258);
  CHECK_EQ("busy CH_ENERGY refused", cm_model_apb_write(0x420, 0x00080100, 0xF, edge + 50, 0), 1);
  CHECK_EQ("busy CH_ENERGY leaves G", gain_live_gain(0, edge + 52), 512);

  // Lowered M with G outside the range
  cmm_gain_decision(5, 0, 4000, edge + 60);
  CHECK_EQ("channel 5 at 260", gain_live_gain(5, edge + 70), 260);
  cm_model_apb_write(GAIN_STEP_REG, 0x00010002, 0xF, edge + 71, 1);
  cmm_gain_decision(5, 0, 4000, edge + 80);
  cmm_gain_decision(5, 0, 4000, edge + 82);
  CHECK_EQ("M = 1: up step above U_G leaves G", gain_live_gain(5, edge + 90), 260);
  cmm_gain_decision(5, 0, 4200, edge + 92);
  cmm_gain_decision(5, 0, 4200, edge + 94);
  CHECK_EQ("M = 1: down step from above U_G moves S", gain_live_gain(5, edge + 100), 258);
  CHECK_EQ("M = 1: flag of channel 5", gain_read(GAIN_LIMIT_REG, edge + 100), 1u << 5);
  cmm_gain_decision(5, 0, 4200, edge + 102);
  cmm_gain_decision(5, 0, 4200, edge + 104);
  cmm_gain_decision(5, 0, 4200, edge + 106);
  cmm_gain_decision(5, 0, 4200, edge + 108);
  CHECK_EQ("M = 1: down step cut short at L_G = 255", gain_live_gain(5, edge + 120), 255);

  // Reset
  cm_model_reset();
  CHECK_EQ("reset: G = 256", gain_live_gain(5, 1), 256);
  CHECK_EQ("reset: A = 0", gain_live_accum(5, 2), 0);
  CHECK_EQ("reset: GAIN_LIMIT", gain_read(GAIN_LIMIT_REG, 3), 0);
}

// ----------------------------------------------------------------------------
// Pulses
// ----------------------------------------------------------------------------
// Five pulses on channel 0 with energy 1810 at G = 256, every one gamma
// (threshold 1 above the empty model's margin 0) unless `neutron`
static void run_gain_pulses(int tracked, int neutron, uint32_t saturation, int count,
                            const int64_t *pulses) {
  static const int delay[16] = {0};

  waveform(-1, 0, count, pulses);
  cm_model_reset();
  cm_model_apb_write(0x400, 0x241, 0xF, 0, 1);
  cm_model_apb_write(0x404, saturation, 0xF, 0, 1);
  set_threshold(neutron ? 0 : 1);
  cm_model_apb_write(GAIN_EDGE_REG, 4096, 0xF, 0, 1);
  cm_model_apb_write(GAIN_HALF_REG, 4096, 0xF, 0, 1);
  cm_model_apb_write(GAIN_THRESHOLD_REG, 1, 0xF, 0, 1);
  cm_model_apb_write(GAIN_STEP_REG, 0x00400010, 0xF, 0, 1);
  cm_model_apb_write(GAIN_CTRL_REG, tracked ? 1 : 0, 0xF, 0, 1);
  CHECK_EQ("RUN with gain tracking set", cm_model_apb_write(0x008, 1, 0xF, 0, 1), 0);
  run_samples(delay, 1, 4000);
  waveform(-1, 0, 0, NULL);
}

static void check_gain_energies(const char *name, int class_id, const int *expected, int count) {
  uint32_t words[10];
  int64_t  hold, issue;
  char     label[96];
  int      index;

  for (index = 0; index < count; index++) {
    snprintf(label, sizeof(label), "%s record %d", name, index);
    CHECK_EQ(label, cm_model_next_record(words, &hold, &issue), 1);
    snprintf(label, sizeof(label), "%s class %d", name, index);
    CHECK_EQ(label, (word64(words, 0) >> 4) & 3, class_id);
    snprintf(label, sizeof(label), "%s energy %d", name, index);
    CHECK_EQ(label, field21(word64(words, 4), 0), expected[index]);
  }
  snprintf(label, sizeof(label), "%s no more records", name);
  CHECK_EQ(label, cm_model_next_record(words, &hold, &issue), 0);
}

static void case_gain_pulses(void) {
  // floor(1810 G / 256) for G = 256, 272, 288, 304, 320
  static const int stepped[5] = {1810, 1923, 2036, 2149, 2262};
  static const int     steady[5]  = {1810, 1810, 1810, 1810, 1810};
  static const int64_t later[4]   = {300, 500, 700, 900};
  static const int64_t pileup[2]  = {PULSE_AT + 20, 600};
  uint32_t             words[10];
  int64_t              hold, issue;
  int                  gain, accum, limit, up, down;

  // The fifth step is stopped at G_0 + M = 320
  run_gain_pulses(1, 0, 0x3FFF0000, 4, later);
  check_gain_energies("tracked gammas", 0, stepped, 5);
  cm_model_gain_state(0, &gain, &accum, &limit);
  CHECK_EQ("tracked gammas: G after five steps", gain, 320);
  CHECK_EQ("tracked gammas: limit flag", limit, 1);
  cm_model_gain_step_count(0, &up, &down);
  CHECK_EQ("tracked gammas: up steps", up, 5);

  run_gain_pulses(0, 0, 0x3FFF0000, 4, later);
  check_gain_energies("untracked gammas", 0, steady, 5);
  run_gain_pulses(1, 1, 0x3FFF0000, 4, later);
  check_gain_energies("tracked neutrons", 1, steady, 5);

  // SAT_HIGH 1350 below the peak code 1400
  run_gain_pulses(1, 0, 0x05460000, 4, later);
  check_gain_energies("tracked saturated pulses", 3, steady, 5);
  cm_model_gain_state(0, &gain, &accum, &limit);
  CHECK_EQ("saturated pulses: G", gain, 256);

  // A pile-up pulse, then a clean one at its own gain
  run_gain_pulses(1, 0, 0x3FFF0000, 2, pileup);
  CHECK_EQ("pile-up record", cm_model_next_record(words, &hold, &issue), 1);
  CHECK_EQ("pile-up record class", (word64(words, 0) >> 4) & 3, 2);
  check_gain_energies("gamma after a pile-up pulse", 0, steady, 1);
  cm_model_gain_state(0, &gain, &accum, &limit);
  CHECK_EQ("pile-up then gamma: G", gain, 272);
}

// Pulse A on channel 0 steps G up, and pulse B follows it by `after`
// samples, so that B's gain load falls `load` edges after A's t_d
static void gain_load_case(int trees, int after, int load, int stepped) {
  static const int delay[16] = {0};
  const int64_t    pulses[1] = {PULSE_AT + after};
  uint32_t         words[10];
  int64_t          hold, issue, decide;
  int32_t          long_sum;
  char             label[96];

  waveform(-1, 0, 1, pulses);
  cm_model_reset();
  cm_model_apb_write(0x064, (uint32_t)trees, 0xF, 0, 1);
  cm_model_apb_write(0x018, (uint32_t)trees, 0xF, 0, 1);
  cm_model_apb_write(0x418, 0x080C0802, 0xF, 0, 1);
  cm_model_apb_write(0x41C, 0x80000604, 0xF, 0, 1);
  cm_model_apb_write(0x400, 0x241, 0xF, 0, 1);
  cm_model_apb_write(0x010, 300, 0xF, 0, 1);
  set_threshold(1);
  cm_model_apb_write(GAIN_EDGE_REG, 4096, 0xF, 0, 1);
  cm_model_apb_write(GAIN_HALF_REG, 4096, 0xF, 0, 1);
  cm_model_apb_write(GAIN_THRESHOLD_REG, 1, 0xF, 0, 1);
  cm_model_apb_write(GAIN_STEP_REG, 0x00400010, 0xF, 0, 1);
  cm_model_apb_write(GAIN_CTRL_REG, 1, 0xF, 0, 1);
  cm_model_apb_write(0x008, 1, 0xF, 0, 1);
  run_samples(delay, 1, 1000);
  waveform(-1, 0, 0, NULL);

  snprintf(label, sizeof(label), "T = %d, load at t_d + %d: record A", trees, load);
  CHECK_EQ(label, cm_model_next_record(words, &hold, &issue), 1);
  decide = issue + trees - 1 + 28;
  snprintf(label, sizeof(label), "T = %d, load at t_d + %d: A energy", trees, load);
  CHECK_EQ(label, field21(word64(words, 4), 0), 1780);
  snprintf(label, sizeof(label), "T = %d, load at t_d + %d: record B", trees, load);
  CHECK_EQ(label, cm_model_next_record(words, &hold, &issue), 1);
  snprintf(label, sizeof(label), "T = %d, load at t_d + %d: B's load edge", trees, load);
  CHECK_EQ(label, hold - 20 - decide, load);
  long_sum = field21(word64(words, 2), 21);
  snprintf(label, sizeof(label), "T = %d, load at t_d + %d: B long", trees, load);
  CHECK_EQ(label, long_sum, 1780);
  snprintf(label, sizeof(label), "T = %d, load at t_d + %d: B energy", trees, load);
  CHECK_EQ(label, field21(word64(words, 4), 0), stepped ? 1891 : 1780);
}

static void case_gain_load_edge(void) {
  gain_load_case(1, 26, 3, 0);
  gain_load_case(1, 27, 5, 1);
  gain_load_case(2, 26, 2, 0);
  gain_load_case(2, 27, 4, 1);
  gain_load_case(3, 27, 3, 0);
}

int main(void) {
  case_registers();
  case_latency();
  case_ratio();
  case_pulse();
  case_round_robin();
  case_sync();
  case_trigger_states();
  case_banks();
  case_bank_transfers();
  case_class_registers();
  case_class_decision();
  case_class_records();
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
