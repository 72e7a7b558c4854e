// ============================================================================
// cm_model_tof.h : time-of-flight reference model, DPI-C entry points
// ============================================================================

#ifndef CM_MODEL_TOF_H
#define CM_MODEL_TOF_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// Edges are the specification's edge numbers k. Slots are 0 to 7, bins 0 to
// 127. A fine field is f = 16 o + q of the strobe's pulse, -256 to 239.

// ============================================================================
// Life cycle and stimulus
// ============================================================================

// Reset: registers at their reset values, every bin 0, pairing off and the
// clear of edges 0 to 135 running. cm_model_reset calls it too.
void cm_tof_reset(void);

// One strobe driven at edge `edge` on channel `channel` with decision class
// `class_id` (code of the Interface Specification, section 8.1) and the fine
// field of its pulse. Every strobe of an edge is given before cm_tof_edge of
// that edge.
void cm_tof_strobe(int64_t edge, int channel, int class_id, int fine);

// Ends edge `edge`: the strobes given for it are paired and binned. Every
// edge from 0 on is given once, in order, also edges without a strobe.
void cm_tof_edge(int64_t edge);

// A write of CTRL.RUN = 1 that completed at edge `edge`, given before
// cm_tof_edge of edge + 1.
void cm_tof_run_start(int64_t edge);

// ============================================================================
// Host side
// ============================================================================

// A write to a time-of-flight register (0x0300 to 0x035C) that completed at
// edge `edge`, with PSTRB `strb`, checked against the state at edge `check`.
// It must be given before cm_tof_edge of edge + 1. Returns the expected
// PSLVERR. A refused write changes nothing; cm_tof_cfg_error tells whether it
// raised CFG_ERROR.
int cm_tof_write(int addr, uint32_t data, int strb, int64_t edge, int64_t check);

// CFG_ERROR raised by the last write given to cm_tof_write.
int cm_tof_cfg_error(void);

// Whether the write would be refused when checked at every edge (1), at no
// edge (0) or at some (-1) of the edges first to last. Nothing changes.
int cm_tof_refuse_window(int addr, uint32_t data, int strb, int64_t first, int64_t last);

// TOF_STATUS at edge `edge` (at most the last edge given plus one).
uint32_t cm_tof_status(int64_t edge);

// TOF_STATUS as read by a transfer that can sample any edge from `first` to
// `last`. Returns 1 when the value is the same and known at all of them, which
// SATURATED is not in the 8 edges from the pair that set it. *status is the
// value at `last`.
int cm_tof_status_window(int64_t first, int64_t last, uint32_t *status);

// Whether `value` is TOF_STATUS at some edge from `first` to `last`, with
// SATURATED either way in the 8 edges from the pair that set it.
int cm_tof_status_allowed(int64_t first, int64_t last, uint32_t value);

// Whether a time-of-flight register is at `addr`, which holds for TOF_CTRL,
// TOF_STATUS and the slot registers, and for no other word of 0x0300 to
// 0x035F.
int cm_tof_mapped(int addr);

// Register value (0x0300 to 0x035C) as read now. TOF_CTRL reads ENABLE only.
uint32_t cm_tof_register(int addr);

// Last edge given to cm_tof_edge, -1 before the first.
int64_t cm_tof_last_edge(void);

// ============================================================================
// Results
// ============================================================================

// Bin `bin` of slot `slot` with the pairs of every edge given so far.
uint32_t cm_tof_bin(int slot, int bin);

// The same bin with the pairs of the event edges up to `edge` only, for an
// edge no more than 1,024 edges before the last edge given. Used to bound a
// read made while pairs are formed.
uint32_t cm_tof_bin_at(int slot, int bin, int64_t edge);

// Sets a bin to `value`, from the next edge given on. A test that presets the
// same bin in the block reaches saturation without 2^32 pairs.
void cm_tof_preset(int slot, int bin, uint32_t value);

// Pairs formed by a slot since reset, inside its window or not, and those
// inside its window.
int64_t cm_tof_pairs(int slot);
int64_t cm_tof_counted(int slot);

#ifdef __cplusplus
}
#endif

#endif
