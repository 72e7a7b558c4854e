// ============================================================================
// cm_model_selftest_tof.c : time-of-flight cases
// ============================================================================

#include <stdio.h>
#include <string.h>

#include "cm_model.h"
#include "cm_model_tof.h"
#include "cm_model_selftest.h"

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

void case_tof_reset(void) {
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
void case_tof_pairs(void) {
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
void case_tof_wide(void) {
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
void case_tof_saturation(void) {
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
void case_tof_refusals(void) {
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
void case_tof_transfers(void) {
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
void case_tof_bound(void) {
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
void case_tof_later_role(void) {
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
void case_tof_model(void) {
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
void case_tof_early(void) {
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
