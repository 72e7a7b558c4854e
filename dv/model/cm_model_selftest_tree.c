// ============================================================================
// cm_model_selftest_tree.c : model bank and class cases
// ============================================================================

#include <stddef.h>

#include "cm_model.h"
#include "cm_model_selftest.h"

// ============================================================================
// Model banks
// ============================================================================
static uint32_t swap_reg(int addr, int64_t edge) {
  uint32_t value = 0;
  cm_model_swap_read(addr, edge, edge, &value);
  return value;
}

void case_banks(void) {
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

void case_bank_transfers(void) {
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

int decide(int flags, int *margin, int *model_class) {
  int features[8] = {0, 0, 0, 0, 0, 0, 0, 0};

  features[7] = flags;
  return cm_model_eval_multi(features, 0, 0, margin, model_class);
}

void set_threshold(int threshold) {
  cm_model_apb_write(0x428, (uint32_t)threshold & 0xFFFFFF, 0xF, 0, 1);
}

void case_class_registers(void) {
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

void case_class_decision(void) {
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

void case_class_records(void) {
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
