// ============================================================================
// cm_model_selftest_msr.c : multiplicity analyzer cases
// ============================================================================

#include <stdio.h>
#include <string.h>

#include "cm_model.h"
#include "cm_model_msr.h"
#include "cm_model_selftest.h"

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

void case_msr_reset(void) {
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

void case_msr_same_edge(void) {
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

void case_msr_gate_one(void) {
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

void case_msr_sixteen(void) {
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

void case_msr_deepest(void) {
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

void case_msr_stop_filling(void) {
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

void case_msr_saturation(void) {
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

void case_msr_refusals(void) {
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
void case_msr_transfers(void) {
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
