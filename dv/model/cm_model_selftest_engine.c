// ============================================================================
// cm_model_selftest_engine.c : register, latency, engine and trigger cases
// ============================================================================

#include <string.h>

#include "cm_model.h"
#include "cm_model_selftest.h"

// ============================================================================
// Cases
// ============================================================================
void case_registers(void) {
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

void case_latency(void) {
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

static uint32_t ratio_node(int i, int j, int k, int c) {
  return (1u << 24) | ((uint32_t)i << 21) | ((uint32_t)j << 18) | ((uint32_t)k << 14) |
         ((uint32_t)c << 2);
}

static int eval_branch(const int *features) {
  int score;
  cm_model_eval(features, 0, &score);
  return score;
}

void case_ratio(void) {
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

void case_pulse(void) {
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

void case_round_robin(void) {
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

void case_sync(void) {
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

void case_trigger_states(void) {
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
