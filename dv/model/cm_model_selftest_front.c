// ============================================================================
// cm_model_selftest_front.c : rising-edge rule and re-arm timeout cases
// ============================================================================

#include <stdio.h>
#include <string.h>

#include "cm_model.h"
#include "cm_model_int.h"
#include "cm_model_selftest.h"

// ============================================================================
// Stimulus
// ============================================================================
// Sample m of channel 0 arrives at edge 2m + 1 and is taken at slot 2m + 2,
// so it is sample n = m of a run started at edge 0.
#define BASE_CODE   1000
#define SAMPLES_MAX 5000
#define FIRST       200

static int codes[SAMPLES_MAX];

static void flat(void) {
  int m;

  for (m = 0; m < SAMPLES_MAX; m++) {
    codes[m] = BASE_CODE;
  }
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

  if (m2 >= 0 && (m2 & 1) == 0 && m2 / 2 < SAMPLES_MAX) {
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

// One trigger at sample FIRST; `edges` rising edges in its long gate, all but
// the own edge in the dead period
static void expect_edges(const char *label, const outcome_t *outcome, int edges) {
  char name[96];

  snprintf(name, sizeof(name), "%s: triggers", label);
  CHECK_EQ(name, outcome->triggers, 1);
  snprintf(name, sizeof(name), "%s: records", label);
  CHECK_EQ(name, outcome->records, 1);
  snprintf(name, sizeof(name), "%s: stamp", label);
  CHECK_EQ(name, outcome->stamp, 2 * FIRST + 1);
  snprintf(name, sizeof(name), "%s: losses", label);
  CHECK_EQ(name, outcome->losses, edges - 1);
  snprintf(name, sizeof(name), "%s: listed triggers", label);
  CHECK_EQ(name, outcome->listed_triggers, 1);
  snprintf(name, sizeof(name), "%s: listed trigger edge", label);
  CHECK_EQ(name, outcome->listed_trigger_edge, 2 * FIRST + 1);
  snprintf(name, sizeof(name), "%s: listed losses", label);
  CHECK_EQ(name, outcome->listed_losses, edges - 1);
  snprintf(name, sizeof(name), "%s: pile-up flag", label);
  CHECK_EQ(name, outcome->pileup, edges >= 2);
  snprintf(name, sizeof(name), "%s: pile-up class", label);
  CHECK_EQ(name, outcome->class_id == 2, edges >= 2);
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

  // One pulse whose rise steps 150, 150, -30, 140: d[FIRST + 2] = 270 and d
  // stays at 110 or more until FIRST + 7, so the step after the notch is a
  // second edge of the same pulse
  flat();
  box(FIRST, 150, 1);
  box(FIRST + 1, 300, 1);
  box(FIRST + 2, 270, 1);
  box(FIRST + 3, 410, 27);
  start(4, 100, 0x08401008);
  run(2400, &outcome);
  expect_edges("notch in one rise", &outcome, 2);
}

// ============================================================================
// PU_THR = 0
// ============================================================================
// With PU_THR 0 a clean rise is no edge (d[n - 1] = 0 is not below 0). The
// only edge is where d returns to 0 after the fall (FIRST + 34), which is
// the pulse's own edge. The notched rise adds a step edge at FIRST + 3,
// which becomes the own edge, so the return is a loss.
void case_front_zero_threshold(void) {
  outcome_t outcome;

  flat();
  box(FIRST, 200, 30);
  start(4, 0, 0x08401008);
  run(2400, &outcome);
  expect_edges("PU_THR 0, clean rise", &outcome, 1);

  flat();
  box(FIRST, 150, 1);
  box(FIRST + 1, 300, 1);
  box(FIRST + 2, 270, 1);
  box(FIRST + 3, 410, 27);
  start(4, 0, 0x08401008);
  run(2400, &outcome);
  expect_edges("PU_THR 0, notched rise", &outcome, 2);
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
// 1550 is an edge. Raised to 200 on a ramp of 50 codes a sample from sample
// 1546: d = 50, 100, 150, 200 at 1546 .. 1549 and 200 after, so 1547 is an
// edge, and 1550 is none because d[1549] = 150 is at or above the 100 of
// sample 1549.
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
}
