// ============================================================================
// cm_model_selftest_gain.c : gain tracking cases
// ============================================================================

#include <stdio.h>

#include "cm_model.h"
#include "cm_model_gain.h"
#include "cm_model_selftest.h"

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

void case_gain_windows(void) {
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

void case_gain_excess(void) {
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

void case_gain_bounds(void) {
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

void case_gain_registers(void) {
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
void case_gain_lags(void) {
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

void case_gain_commands(void) {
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

void case_gain_pulses(void) {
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

void case_gain_load_edge(void) {
  gain_load_case(1, 26, 3, 0);
  gain_load_case(1, 27, 5, 1);
  gain_load_case(2, 26, 2, 0);
  gain_load_case(2, 27, 4, 1);
  gain_load_case(3, 27, 3, 0);
}
