// ============================================================================
// cm_model_selftest_front.c : rising-edge rule and re-arm timeout cases
// ============================================================================

#include <math.h>
#include <stdio.h>
#include <string.h>

#include "cm_model.h"
#include "cm_model_int.h"
#include "cm_model_selftest.h"

// ============================================================================
// Stimulus
// ============================================================================
// Sample m of channel 0 arrives at edge 2m + 1 and is taken at slot 2m + 2,
// so it is sample n = m of a run started at edge 0. A sample marked as
// skipped is not sent, so slot 2m + 2 repeats sample m - 1 as sample m.
#define BASE_CODE   1000
#define SAMPLES_MAX 8000
#define FIRST       200

static int codes[SAMPLES_MAX];
static int skipped[SAMPLES_MAX];

static void flat(void) {
  int m;

  for (m = 0; m < SAMPLES_MAX; m++) {
    codes[m]   = BASE_CODE;
    skipped[m] = 0;
  }
}

// Codes above the baseline on samples first, first + 1, ..., and the level of
// the last one held for `hold` samples
static void levels(int first, const int *heights, int count, int hold) {
  int m;

  for (m = 0; m < count + hold && first + m < SAMPLES_MAX; m++) {
    codes[first + m] = BASE_CODE + heights[m < count ? m : count - 1];
  }
}

// Sample first + index is repeated by the slot instead of sent
static void skip(int first, int index) {
  skipped[first + index] = 1;
  codes[first + index]   = codes[first + index - 1];
}

// Flat-topped pulse of `height` codes on samples first .. first + length - 1
static void box(int first, int height, int length) {
  int m;

  for (m = first; m < first + length && m < SAMPLES_MAX; m++) {
    codes[m] += height;
  }
}

static void feed(int64_t edge) {
  int64_t m2 = edge - 1;

  if (m2 >= 0 && (m2 & 1) == 0 && m2 / 2 < SAMPLES_MAX && !skipped[m2 / 2]) {
    cm_model_sample(0, edge, codes[m2 / 2]);
  }
  cm_model_advance(edge);
}

// Channel 0 at T = 1 and L = 1024, so DT = 64, LONG = 64 and the reset gates
static void start(int lag, int pileup_threshold, uint32_t gate0) {
  cm_model_reset();
  cm_model_apb_write(0x400, 0x041 | ((uint32_t)lag << 8), 0xF, 0, 1);
  cm_model_apb_write(0x40C, (uint32_t)pileup_threshold, 0xF, 0, 1);
  cm_model_apb_write(0x418, gate0, 0xF, 0, 1);
  load_root_tree(0x00400064);
  cm_model_apb_write(0x008, 1, 0xF, 0, 1);
}

typedef struct {
  int     triggers;
  int     losses;
  int     records;
  int     pileup;
  int     class_id;
  int64_t stamp;
  int     listed_triggers;
  int     listed_losses;
  int64_t listed_trigger_edge;
} outcome_t;

static void run(int64_t last, outcome_t *outcome) {
  uint32_t words[10];
  int64_t  edge, hold, issue, port;
  int      kind;

  for (edge = 1; edge <= last; edge++) {
    feed(edge);
  }
  memset(outcome, 0, sizeof(*outcome));
  outcome->triggers = (int)cm_model_counter(0, 0);
  outcome->losses   = (int)cm_model_counter(0, 1);
  outcome->listed_trigger_edge = -1;
  while (cm_model_next_front_event(0, &port, &kind)) {
    if (kind == 0) {
      if (outcome->listed_triggers == 0) {
        outcome->listed_trigger_edge = port;
      }
      outcome->listed_triggers++;
    } else {
      outcome->listed_losses++;
    }
  }
  while (cm_model_next_record(words, &hold, &issue)) {
    if (outcome->records == 0) {
      outcome->pileup   = (field21(word64(words, 4), 21) >> 1) & 1;
      outcome->class_id = (int)((words[0] >> 4) & 3);
      outcome->stamp    = (int64_t)((word64(words, 0) >> 48) & 0x1FFF);
    }
    outcome->records++;
  }
}

// One trigger at sample `trigger`; `edges` rising edges in its long gate, all
// but the own edge in the dead period
static void expect_edges_at(const char *label, const outcome_t *outcome, int trigger, int edges) {
  char name[96];

  snprintf(name, sizeof(name), "%s: triggers", label);
  CHECK_EQ(name, outcome->triggers, 1);
  snprintf(name, sizeof(name), "%s: records", label);
  CHECK_EQ(name, outcome->records, 1);
  snprintf(name, sizeof(name), "%s: stamp", label);
  CHECK_EQ(name, outcome->stamp, 2 * trigger + 1);
  snprintf(name, sizeof(name), "%s: losses", label);
  CHECK_EQ(name, outcome->losses, edges - 1);
  snprintf(name, sizeof(name), "%s: listed triggers", label);
  CHECK_EQ(name, outcome->listed_triggers, 1);
  snprintf(name, sizeof(name), "%s: listed trigger edge", label);
  CHECK_EQ(name, outcome->listed_trigger_edge, 2 * trigger + 1);
  snprintf(name, sizeof(name), "%s: listed losses", label);
  CHECK_EQ(name, outcome->listed_losses, edges - 1);
  snprintf(name, sizeof(name), "%s: pile-up flag", label);
  CHECK_EQ(name, outcome->pileup, edges >= 2);
  snprintf(name, sizeof(name), "%s: pile-up class", label);
  CHECK_EQ(name, outcome->class_id == 2, edges >= 2);
}

static void expect_edges(const char *label, const outcome_t *outcome, int edges) {
  expect_edges_at(label, outcome, FIRST, edges);
}

// Model counter `which` of channel 0
static void expect_counter(const char *label, const char *what, int which, int expected) {
  char name[96];

  snprintf(name, sizeof(name), "%s: %s", label, what);
  CHECK_EQ(name, cm_model_counter(0, which), expected);
}

// Rising edges among samples first .. first + 63, as bits
static uint64_t edges_from(int64_t first) {
  uint64_t edges = 0;
  int      m;

  for (m = 0; m < 64; m++) {
    if (cmm_front.chan[0].history[(first + m) & (CMM_HISTORY - 1)].rising) {
      edges |= (uint64_t)1 << m;
    }
  }
  return edges;
}

// ============================================================================
// Second pulse at offsets 1 to LAG + 1
// ============================================================================
// Two boxes of 200 codes, PU_THR 100. The derivative of the first stays at
// 200 for samples FIRST .. FIRST + LAG - 1. Offset 1 adds a step while the
// step before is still 200, so the rises run together (one edge). Offsets 2
// to LAG find the second rise by its step, and offset LAG + 1 by the
// derivative, which is 0 at FIRST + LAG.
void case_front_pair_offsets(void) {
  static const int lags[3] = {1, 4, 8};
  outcome_t outcome;
  char      label[64];
  char      name[96];
  int       index, offset;

  for (index = 0; index < 3; index++) {
    int lag = lags[index];
    for (offset = 1; offset <= lag + 1; offset++) {
      flat();
      box(FIRST, 200, 30);
      box(FIRST + offset, 200, 30);
      start(lag, 100, 0x08401008);
      run(2400, &outcome);
      snprintf(label, sizeof(label), "LAG %d, second pulse at +%d", lag, offset);
      expect_edges(label, &outcome, offset == 1 ? 1 : 2);
      snprintf(name, sizeof(name), "%s: losses by the step rule alone", label);
      CHECK_EQ(name, cm_model_counter(0, 6), offset >= 2 && offset <= lag);
      snprintf(name, sizeof(name), "%s: edges closer than LAG", label);
      CHECK_EQ(name, cm_model_strobe_close(0, 2 * FIRST + 1 + 1024), offset >= 2 && offset < lag);
    }
  }
}

// ============================================================================
// Steps at and below PU_THR
// ============================================================================
void case_front_step_threshold(void) {
  static const int notch_heights[3] = {200, 50, 140};
  outcome_t outcome;

  // Second rise at +2 under LAG 4: the step rule alone decides
  flat();
  box(FIRST, 200, 30);
  box(FIRST + 2, 100, 30);
  start(4, 100, 0x08401008);
  run(2400, &outcome);
  expect_edges("step of PU_THR at +2", &outcome, 2);

  // d stays at 300 to FIRST + 3 and then at 99, so no edge either way
  flat();
  box(FIRST, 200, 30);
  box(FIRST + 2, 99, 30);
  start(4, 100, 0x08401008);
  run(2400, &outcome);
  expect_edges("step of PU_THR - 1 at +2", &outcome, 1);

  // Second rise at +5 under LAG 4: d[FIRST + 4] = 0, the derivative rule
  flat();
  box(FIRST, 200, 30);
  box(FIRST + 5, 100, 30);
  start(4, 100, 0x08401008);
  run(2400, &outcome);
  expect_edges("derivative of PU_THR at +5", &outcome, 2);

  flat();
  box(FIRST, 200, 30);
  box(FIRST + 5, 99, 30);
  start(4, 100, 0x08401008);
  run(2400, &outcome);
  expect_edges("derivative of PU_THR - 1 at +5", &outcome, 1);

  // One pulse whose rise steps 150, 150, -30, 140. The edge at FIRST is a
  // step crossing too, so the step crossing after the notch does not
  // complete it and is a second edge of the same pulse.
  flat();
  box(FIRST, 150, 1);
  box(FIRST + 1, 300, 1);
  box(FIRST + 2, 270, 1);
  box(FIRST + 3, 410, 27);
  start(4, 100, 0x08401008);
  run(2400, &outcome);
  expect_edges("notch in one rise", &outcome, 2);

  // Heights 200, 50, 140: d = 200, 50, 140, so FIRST + 2 is a derivative
  // crossing (e = 90) 2 samples after an edge whose d was already at PU_THR,
  // which it cannot complete
  flat();
  levels(FIRST, notch_heights, 3, 25);
  start(4, 100, 0x08401008);
  run(2400, &outcome);
  expect_edges("notch in d", &outcome, 2);
  expect_counter("notch in d", "derivative completions", 9, 0);
}

// ============================================================================
// PU_THR = 0
// ============================================================================
// With PU_THR 0 a clean rise is no edge (d[n - 1] = 0 is not below 0). The
// fall at FIRST + 30 gives e = -200 and then 0, so FIRST + 31 is a step
// crossing, with d = -200, and the pulse's own edge. d returns to 0 at
// FIRST + 34, a derivative crossing 3 = LAG - 1 samples later that completes
// it. The notched rise adds a step edge at FIRST + 3, which becomes the own
// edge, so FIRST + 31 is a loss.
void case_front_zero_threshold(void) {
  outcome_t outcome;

  flat();
  box(FIRST, 200, 30);
  start(4, 0, 0x08401008);
  run(2400, &outcome);
  expect_edges("PU_THR 0, clean rise", &outcome, 1);
  CHECK_EQ("PU_THR 0, clean rise: edges from FIRST", edges_from(FIRST), (uint64_t)1 << 31);
  expect_counter("PU_THR 0, clean rise", "derivative completions", 9, 1);

  flat();
  box(FIRST, 150, 1);
  box(FIRST + 1, 300, 1);
  box(FIRST + 2, 270, 1);
  box(FIRST + 3, 410, 27);
  start(4, 0, 0x08401008);
  run(2400, &outcome);
  expect_edges("PU_THR 0, notched rise", &outcome, 2);
  CHECK_EQ("PU_THR 0, notched rise: edges from FIRST", edges_from(FIRST),
           ((uint64_t)1 << 3) | ((uint64_t)1 << 31));
  expect_counter("PU_THR 0, notched rise", "derivative completions", 9, 1);
}

// ============================================================================
// Pulse on a steep fall
// ============================================================================
// A pulse of 600 codes two samples after one of 3,000 that halves every
// sample: its first step is 2,350 - 2,500 and d falls on, so neither rule
// finds an edge, and the second pulse is neither a loss nor pile-up.
void case_front_hidden(void) {
  static const int first[8]  = {3000, 1500, 750, 375, 190, 95, 50, 25};
  static const int second[6] = {600, 300, 150, 75, 40, 20};
  outcome_t outcome;
  int       index;

  flat();
  for (index = 0; index < 8; index++) {
    box(FIRST + index, first[index], 1);
  }
  for (index = 0; index < 6; index++) {
    box(FIRST + 2 + index, second[index], 1);
  }
  start(2, 100, 0x08401008);
  run(2400, &outcome);
  expect_edges("pulse on a steep fall", &outcome, 1);
}

// ============================================================================
// Seed
// ============================================================================
// LAG 8, PRE 16. A pulse on samples 1 .. 5 has d[1] = 200 against the seed
// value, and d[0] = 0, so sample 1 is an edge. The channel arms at 17 and
// triggers on a second pulse there, whose long gate (1 .. 64) holds both
// edges. The own edge is sample 1, before the trigger, so nothing is lost.
void case_front_seed(void) {
  outcome_t outcome;

  flat();
  box(1, 200, 5);
  box(17, 200, 20);
  start(8, 100, 0x08401010);
  run(2400, &outcome);
  CHECK_EQ("seed: triggers", outcome.triggers, 1);
  CHECK_EQ("seed: stamp", outcome.stamp, 2 * 17 + 1);
  CHECK_EQ("seed: losses", outcome.losses, 0);
  CHECK_EQ("seed: pile-up flag", outcome.pileup, 1);
}

// ============================================================================
// REARM_TIMEOUT written during a wait
// ============================================================================
// Step of 60 at sample 100, THR 50, REARM 25, PU_THR 40, DT 64: DEAD 101 ..
// 163, and sample 163 + c is the c-th WAIT_REARM sample. RUN = 0 is written
// at edge 3000, and CH_DEAD_TIME at edge 3100, which sample 1550 (slot 3102)
// is the first to see. Its count is 1387.
static int state_after(int64_t edge) {
  (void)edge;
  return cmm_front.chan[0].state;
}

static void timeout_run(uint32_t written, int64_t stop, int64_t *recover) {
  int64_t edge;

  flat();
  box(100, 60, SAMPLES_MAX - 100);
  cm_model_reset();
  cm_model_apb_write(0x400, 0x241, 0xF, 0, 1);
  cm_model_apb_write(0x408, 0x00190032, 0xF, 0, 1);
  cm_model_apb_write(0x40C, 40, 0xF, 0, 1);
  cm_model_apb_write(0x410, 1500u << 16, 0xF, 0, 1);
  load_root_tree(0x00400064);
  cm_model_apb_write(0x008, 1, 0xF, 0, 1);

  *recover = -1;
  for (edge = 1; edge <= stop; edge++) {
    if (edge == 3000) {
      cm_model_apb_write(0x008, 0, 0xF, edge, 0);
    }
    if (edge == 3100) {
      cm_model_apb_write(0x410, written << 16, 0xF, edge, 1);
    }
    feed(edge);
    if (*recover < 0 && state_after(edge) == CMM_RECOVER) {
      *recover = edge;
    }
  }
}

void case_front_timeout_write(void) {
  int64_t recover;

  // Lowered below the count: the wait goes on past 1,500
  timeout_run(100, 8000, &recover);
  CHECK_EQ("timeout lowered mid-wait: no RECOVER", recover, -1);
  CHECK_EQ("timeout lowered mid-wait: still WAIT_REARM", state_after(8000), CMM_WAIT_REARM);
  CHECK_EQ("timeout lowered mid-wait: one trigger", cm_model_counter(0, 0), 1);

  // Raised to 4,000: RECOVER after sample 4163, taken at slot 8328
  timeout_run(4000, 8400, &recover);
  CHECK_EQ("timeout raised mid-wait: RECOVER edge", recover, 8327);

  // The count of the first sample to see the value ends the wait there, and
  // the count of the sample before does not
  timeout_run(1387, 4000, &recover);
  CHECK_EQ("timeout written at the count: RECOVER edge", recover, 3101);
  timeout_run(1386, 8000, &recover);
  CHECK_EQ("timeout written one below the count: no RECOVER", recover, -1);
}

// ============================================================================
// PU_THR written between two samples
// ============================================================================
// LAG 4, PU_THR 100, RUN = 0 at edge 3000 and CH_PILEUP written at edge
// 3100, so sample 1550 (slot 3102) is the first to take the new value.
// Lowered to 0 on a flat signal: d[1549] = 0 < 100 and d[1550] = 0 >= 0, so
// 1550 is an edge. On a ramp of 50 codes a sample from sample 1547, d = 50,
// 100, 150, 200 at 1547 .. 1550 and e = 50, so 1548 is a derivative-crossing
// edge. Raised to 200, 1550 is none because d[1549] = 150 is at or above the
// 100 of sample 1549. Lowered to 50, e[1550] = 50 meets the new value and
// e[1549] = 50 is below the old one, so 1550 is a step crossing, and it
// completes the edge at 1548 because d has held since.
static void threshold_run(uint32_t written, int ramp, uint64_t *edges) {
  int64_t edge;
  int     m;

  flat();
  if (ramp) {
    for (m = 1547; m < SAMPLES_MAX; m++) {
      codes[m] += 50 * (m - 1546 < 20 ? m - 1546 : 20);
    }
  }
  cm_model_reset();
  cm_model_apb_write(0x400, 0x441, 0xF, 0, 1);
  cm_model_apb_write(0x40C, 100, 0xF, 0, 1);
  load_root_tree(0x00400064);
  cm_model_apb_write(0x008, 1, 0xF, 0, 1);

  for (edge = 1; edge <= 3200; edge++) {
    if (edge == 3000) {
      cm_model_apb_write(0x008, 0, 0xF, edge, 0);
    }
    if (edge == 3100) {
      cm_model_apb_write(0x40C, written, 0xF, edge, 1);
    }
    feed(edge);
  }

  *edges = 0;
  for (m = 0; m < 64; m++) {
    if (cmm_front.chan[0].history[(1530 + m) & (CMM_HISTORY - 1)].rising) {
      *edges |= (uint64_t)1 << m;
    }
  }
}

void case_front_threshold_write(void) {
  uint64_t edges;

  threshold_run(0, 0, &edges);
  CHECK_EQ("PU_THR lowered on a flat signal: edges from sample 1530", edges,
           (uint64_t)1 << (1550 - 1530));

  threshold_run(200, 1, &edges);
  CHECK_EQ("PU_THR raised on a ramp: edges from sample 1530", edges,
           (uint64_t)1 << (1548 - 1530));
  expect_counter("PU_THR raised on a ramp", "step completions", 8, 0);

  threshold_run(50, 1, &edges);
  CHECK_EQ("PU_THR lowered on a ramp: edges from sample 1530", edges,
           (uint64_t)1 << (1548 - 1530));
  expect_counter("PU_THR lowered on a ramp", "step completions", 8, 1);
}

// ============================================================================
// Generator pulses on a fall and near PU_THR
// ============================================================================
// Channel settings at reset but DERIV_LAG, six groups 1,000 samples apart.
// A pulse of height A at t0 adds A p(n - t0) at sample n, rounded.
#define GROUPS      6
#define GROUP_FIRST 300
#define GROUP_GAP   1000

static double pulse_shape_at(double t) {
  if (t <= 0.0) {
    return 0.0;
  }
  return 0.92 * (exp(-t / 3.0) - exp(-t / 0.8)) / 0.62 +
         0.08 * (exp(-t / 28.0) - exp(-t / 0.8)) / 0.95;
}

static void generator_pair(int t0, int first, int offset, int second) {
  int m;

  for (m = t0; m < t0 + 400; m++) {
    double height = first * pulse_shape_at(m - t0) + second * pulse_shape_at(m - t0 - offset);
    codes[m] = BASE_CODE + (int)floor(height + 0.5);
  }
}

typedef struct {
  int triggers;
  int losses;
  int records;
  int flagged;
  int pileup_class;
  int stamps_off;
} groups_t;

static void run_groups(int lag, int trigger_offset, groups_t *groups) {
  uint32_t words[10];
  int64_t  edge, hold, issue;
  int      index = 0;

  start(lag, 100, 0x08401008);
  for (edge = 1; edge <= 2 * (GROUP_FIRST + GROUPS * GROUP_GAP); edge++) {
    feed(edge);
  }
  memset(groups, 0, sizeof(*groups));
  groups->triggers = (int)cm_model_counter(0, 0);
  groups->losses   = (int)cm_model_counter(0, 1);
  while (cm_model_next_record(words, &hold, &issue)) {
    int64_t stamp = (int64_t)((word64(words, 0) >> 48) & 0x1FFF);
    int64_t nt    = GROUP_FIRST + index * GROUP_GAP + trigger_offset;
    groups->flagged      += (field21(word64(words, 4), 21) >> 1) & 1;
    groups->pileup_class += ((words[0] >> 4) & 3) == 2;
    groups->stamps_off   += stamp != ((2 * nt + 1) & 0x1FFF);
    groups->records++;
    index++;
  }
}

static void expect_groups(const char *label, const groups_t *groups, int losses, int flagged) {
  char name[96];

  snprintf(name, sizeof(name), "%s: CH_TRIGGERS", label);
  CHECK_EQ(name, groups->triggers, GROUPS);
  snprintf(name, sizeof(name), "%s: CH_LOSSES", label);
  CHECK_EQ(name, groups->losses, losses);
  snprintf(name, sizeof(name), "%s: records", label);
  CHECK_EQ(name, groups->records, GROUPS);
  snprintf(name, sizeof(name), "%s: records off their trigger", label);
  CHECK_EQ(name, groups->stamps_off, 0);
  snprintf(name, sizeof(name), "%s: pile-up flags", label);
  CHECK_EQ(name, groups->flagged, flagged);
  snprintf(name, sizeof(name), "%s: pile-up class", label);
  CHECK_EQ(name, groups->pileup_class, flagged);
}

static int codes_differ(int first, const int *expected, int count) {
  int differ = 0;
  int index;

  for (index = 0; index < count; index++) {
    differ += codes[first + index] != expected[index];
  }
  return differ;
}

// 3,000 codes at t0 and 500 at t0 + 5. e = 2086, 49, -381, -393, -318, 108
// from t0 + 1, and d[t0 + 6] = -210 with d[t0 + 5] = -711, so t0 + 6 is a
// step crossing of its own on the fall of the first pulse (trigger t0 + 1),
// and a loss of the step alone. LAG 1 makes it both kinds of crossing.
void case_front_fall_pulse(void) {
  static const int expected[15] = {1000, 1000, 3086, 3135, 2754, 2361, 2043, 2151,
                                   1983, 1791, 1632, 1509, 1418, 1351, 1300};
  groups_t groups;
  int      group;

  flat();
  for (group = 0; group < GROUPS; group++) {
    generator_pair(GROUP_FIRST + group * GROUP_GAP, 3000, 5, 500);
  }
  CHECK_EQ("pulse on a fall: codes from t0 - 1", codes_differ(GROUP_FIRST - 1, expected, 15), 0);

  run_groups(2, 1, &groups);
  expect_groups("pulse on a fall", &groups, GROUPS, GROUPS);
  expect_counter("pulse on a fall", "step losses", 6, GROUPS);
  expect_counter("pulse on a fall", "step losses on a fall", 7, GROUPS);
  expect_counter("pulse on a fall", "step completions", 8, 0);
  expect_counter("pulse on a fall", "derivative completions", 9, 0);

  run_groups(1, 1, &groups);
  expect_groups("pulse on a fall, LAG 1", &groups, GROUPS, GROUPS);
  expect_counter("pulse on a fall, LAG 1", "step losses", 6, 0);
  expect_counter("pulse on a fall, LAG 1", "step losses on a fall", 7, 0);
}

// One pulse of 3,000 codes with 1,003 and 1,102 before its rise. d[t0] = 102
// with e[t0] = 99 is a derivative-crossing edge and the trigger (y = 102).
// e[t0 + 1] = 1984 is a step crossing while d has held, so it completes that
// edge. With LAG 1, t0 is no crossing (99) and t0 + 1 is the own edge.
void case_front_near_threshold(void) {
  static const int expected[10] = {1000, 1003, 1102, 3086, 3135, 2754, 2361, 2043, 1804, 1628};
  groups_t groups;
  int      group;

  flat();
  for (group = 0; group < GROUPS; group++) {
    int t0 = GROUP_FIRST + group * GROUP_GAP;
    generator_pair(t0, 3000, 0, 0);
    codes[t0 - 1] = 1003;
    codes[t0]     = 1102;
  }
  CHECK_EQ("rise near PU_THR: codes from t0 - 2", codes_differ(GROUP_FIRST - 2, expected, 10), 0);

  run_groups(2, 0, &groups);
  expect_groups("rise near PU_THR", &groups, 0, 0);
  expect_counter("rise near PU_THR", "step completions", 8, GROUPS);

  run_groups(1, 0, &groups);
  expect_groups("rise near PU_THR, LAG 1", &groups, 0, 0);
  expect_counter("rise near PU_THR, LAG 1", "step completions", 8, 0);
}

// ============================================================================
// Repeated sample in a rise
// ============================================================================
// LAG 2, steps of 500 with FIRST + 2 repeated. FIRST + 3 is compared with
// FIRST + 1, whose e and d are at or above PU_THR, so the rise has one edge.
// Compared with the repeat (e = 0) it would have been a step crossing.
void case_front_repeat_rise(void) {
  static const int heights[5] = {500, 1000, 1000, 1500, 2000};
  outcome_t outcome;

  flat();
  levels(FIRST, heights, 5, 25);
  skip(FIRST, 2);
  start(2, 100, 0x08401008);
  run(2400, &outcome);
  expect_edges("repeat in a rise", &outcome, 1);
  expect_counter("repeat in a rise", "underruns", 3, 1);
  expect_counter("repeat in a rise", "repeats deciding a crossing", 10, 1);
}

// ============================================================================
// Slow starts and step completions
// ============================================================================
// LAG 4. Steps 30, 50, 80, 140, 300: d = 30, 80, 160 makes FIRST + 2 a
// derivative-crossing edge (e = 80) and the trigger, and the step crossing at
// FIRST + 3 completes it. A second step crossing after a step of 10 at
// FIRST + 4 does not, because one fell between. Steps 40, 40, 40, -120, 110
// let d fall to 0 at FIRST + 3, so the step crossing at FIRST + 4 (d = 70) is
// an edge; d = 110 at FIRST + 7 is then a derivative crossing 3 samples after
// it, which completes it.
void case_front_slow_start(void) {
  static const int growing[5] = {30, 80, 160, 300, 600};
  static const int second[6]  = {30, 80, 160, 300, 310, 450};
  static const int dipped[5]  = {40, 80, 120, 0, 110};
  outcome_t outcome;

  flat();
  levels(FIRST, growing, 5, 25);
  start(4, 100, 0x08401008);
  run(2400, &outcome);
  expect_edges_at("growing steps", &outcome, FIRST + 2, 1);
  expect_counter("growing steps", "step completions", 8, 1);

  flat();
  levels(FIRST, second, 6, 25);
  start(4, 100, 0x08401008);
  run(2400, &outcome);
  expect_edges_at("second step crossing", &outcome, FIRST + 2, 2);
  expect_counter("second step crossing", "step completions", 8, 1);
  expect_counter("second step crossing", "step losses", 6, 1);
  expect_counter("second step crossing", "step losses on a fall", 7, 0);

  flat();
  levels(FIRST, dipped, 5, 25);
  start(4, 100, 0x08401008);
  run(2400, &outcome);
  expect_edges_at("d below PU_THR before the step", &outcome, FIRST + 2, 2);
  expect_counter("d below PU_THR before the step", "step completions", 8, 0);
  expect_counter("d below PU_THR before the step", "step losses on a fall", 7, 1);
  expect_counter("d below PU_THR before the step", "derivative completions", 9, 1);
}

// LAG 3. A step of 2,000 at FIRST (the trigger) falls by 150 a sample, and a
// second pulse rises by 120 a sample from FIRST + 5: e = 120 with d = -180,
// a step crossing of its own. Without repeats, d = 90, 360 at FIRST + 6 and
// FIRST + 7 completes it 2 = LAG - 1 samples later. With FIRST + 6 repeated,
// FIRST + 7 is compared with FIRST + 5 and d = 240 still completes it. With
// FIRST + 7 repeated, the derivative crossing comes at FIRST + 8, 3 = LAG
// samples later, and is a third edge. LAG 4, a pulse of 200 at FIRST that
// drops by 400 and rises by 150 a sample: FIRST + 2 is a step-crossing edge
// (d = -50), the derivative crossing at FIRST + 3 (d = 100) completes it,
// and the next one at FIRST + 5 (d = 50, then 600) does not.
void case_front_step_edge(void) {
  static const int plain[9]    = {2000, 1850, 1700, 1550, 1400, 1520, 1640, 1760, 1880};
  static const int early[10]   = {2000, 1850, 1700, 1550, 1400, 1520, 1520, 1640, 1760, 1880};
  static const int late[10]    = {2000, 1850, 1700, 1550, 1400, 1520, 1640, 1640, 1760, 1880};
  static const int twice[6]    = {200, -200, -50, 100, 250, 400};
  outcome_t outcome;

  flat();
  levels(FIRST, plain, 9, 20);
  start(3, 100, 0x08401008);
  run(2400, &outcome);
  expect_edges("step edge completed", &outcome, 2);
  expect_counter("step edge completed", "derivative completions", 9, 1);
  expect_counter("step edge completed", "step losses on a fall", 7, 1);

  flat();
  levels(FIRST, early, 10, 20);
  skip(FIRST, 6);
  start(3, 100, 0x08401008);
  run(2400, &outcome);
  expect_edges("step edge, crossing at LAG - 1", &outcome, 2);
  expect_counter("step edge, crossing at LAG - 1", "derivative completions", 9, 1);
  expect_counter("step edge, crossing at LAG - 1", "repeats deciding a crossing", 10, 1);

  flat();
  levels(FIRST, late, 10, 20);
  skip(FIRST, 7);
  start(3, 100, 0x08401008);
  run(2400, &outcome);
  expect_edges("step edge, crossing at LAG", &outcome, 3);
  expect_counter("step edge, crossing at LAG", "derivative completions", 9, 0);
  expect_counter("step edge, crossing at LAG", "repeats deciding a crossing", 10, 1);
  expect_counter("step edge, crossing at LAG", "step losses", 6, 1);

  flat();
  levels(FIRST, twice, 6, 20);
  start(4, 100, 0x08401008);
  run(2400, &outcome);
  expect_edges("second derivative crossing", &outcome, 3);
  expect_counter("second derivative crossing", "derivative completions", 9, 1);
  expect_counter("second derivative crossing", "step losses", 6, 1);
  expect_counter("second derivative crossing", "step losses on a fall", 7, 1);
}
