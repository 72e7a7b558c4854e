// ============================================================================
// cm_model_msr.h : multiplicity analyzer reference model, DPI-C entry points
// ============================================================================

#ifndef CM_MODEL_MSR_H
#define CM_MODEL_MSR_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// Edges are the specification's edge numbers k. Result indices r are those of
// the analyzer window (0 to 63 R+A bins, 64 to 127 A bins, 128 TRIGGERS,
// 129 RA_SUM, 130 A_SUM, 131 EDGES, 132 START_TS).

// ============================================================================
// Life cycle and stimulus
// ============================================================================

// Reset: registers at their reset values, every result 0, and the clear of
// edges 0 to 79 running. cm_model_reset calls it too.
void cm_msr_reset(void);

// The strobes driven at edge `edge` on the four decision outputs (bit c is
// channel c) and the timestamp TS(edge). Every edge from 0 on is given once,
// in order, also edges without a strobe.
void cm_msr_edge(int64_t edge, uint32_t neutron, uint32_t gamma, uint32_t pileup,
                 uint32_t saturated, uint64_t ts);

// ============================================================================
// Host side
// ============================================================================

// A write to an analyzer register (0x0200 to 0x0218) that completed at edge
// `edge`, with PSTRB `strb`, checked against BUSY at edge `check`. It must be
// given before cm_msr_edge of edge + 1. Returns the expected PSLVERR. A
// refused write changes nothing; cm_msr_cfg_error tells whether it raised
// CFG_ERROR. cm_model_apb_write passes these addresses here with `check` at
// an edge of the transfer that gives the block's outcome.
int cm_msr_write(int addr, uint32_t data, int strb, int64_t edge, int64_t check);

// CFG_ERROR raised by the last write given to cm_msr_write.
int cm_msr_cfg_error(void);

// Whether the write would be refused when checked at every edge (1), at no
// edge (0) or at some (-1) of the edges first to last. Nothing changes.
int cm_msr_refuse_window(int addr, uint32_t data, int strb, int64_t first, int64_t last);

// Whether BUSY is set at every edge (1), at no edge (0) or at some (-1) of
// the edges first to last. A write checked in such a window is refused,
// accepted, or either.
int cm_msr_busy_window(int64_t first, int64_t last);

// MSR_STATUS at edge `edge` (at most the last edge given plus one).
uint32_t cm_msr_status(int64_t edge);

// MSR_STATUS as read by a transfer that can sample any edge from `first` to
// `last`. Returns 1 when the value is the same and known at all of them, which
// SATURATED is not in the 32 edges from the update that set it. *status is
// the value at `last`.
int cm_msr_status_window(int64_t first, int64_t last, uint32_t *status);

// Whether `value` is MSR_STATUS at some edge from `first` to `last`, with
// SATURATED either way in the 32 edges from the update that set it.
int cm_msr_status_allowed(int64_t first, int64_t last, uint32_t value);

// Register value (0x0200 to 0x0218) as read now. MSR_CTRL reads 0.
uint32_t cm_msr_register(int addr);

// Last edge given to cm_msr_edge, -1 before the first.
int64_t cm_msr_last_edge(void);

// ============================================================================
// Results
// ============================================================================

// Result r with the updates of every counted edge given so far.
uint64_t cm_msr_result(int r);

// Result r with the updates of the counted edges up to `edge` only, for an
// edge no more than 1,024 edges before the last edge given. Used to bound a
// read made while a run is in progress.
uint64_t cm_msr_result_at(int r, int64_t edge);

// Sets result r (a bin or one of the four totals) to `value`, from the next
// edge given on. A test that presets the same bin or total in the block
// reaches saturation without 2^48 triggers.
void cm_msr_preset(int r, uint64_t value);

// The last run: its first edge n0, first counted edge c0, end edge u (-1
// while not yet known) and the number of runs started since reset.
void cm_msr_run(int64_t *n0, int64_t *c0, int64_t *u, int *runs);

// Runs ended since reset (edges u + 48 reached), each raising MSR_DONE.
int cm_msr_done_count(void);

#ifdef __cplusplus
}
#endif

#endif
