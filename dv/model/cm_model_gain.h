// ============================================================================
// cm_model_gain.h : gain tracking loop model, DPI-C entry points
// ============================================================================

#ifndef CM_MODEL_GAIN_H
#define CM_MODEL_GAIN_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// ============================================================================
// Timing
// ============================================================================
// A decision presented at t_d is in the gain of a load at edge t_d + G_1
#define CMM_GAIN_UPDATE      4
// A pulse held at t_h loads its gain at edge t_h - G_2
#define CMM_GAIN_LOAD        20
// A read completing at edge x sees G of t_d <= x - 6, A of t_d <= x - 5 and
// the limit bits of t_d <= x - 7
#define CMM_GAIN_READ_GAIN   6
#define CMM_GAIN_READ_ACCUM  5
#define CMM_GAIN_READ_LIMIT  7
// A clear of GAIN_LIMIT or of the cause completing at edge x clears the bits
// of t_d <= x - 5 and leaves those of later decisions
#define CMM_GAIN_CLEAR_LIMIT 5

// ============================================================================
// Loop core
// ============================================================================
#define CMM_GAIN_CHANNELS 16
#define CMM_GAIN_RESET    256
#define CMM_GAIN_MAX      65535

typedef struct {
  uint32_t enable;
  int32_t  edge_energy;
  int32_t  half_width;
  int32_t  low_weight;
  int32_t  high_weight;
  int32_t  threshold;
  int32_t  step;
  int32_t  limit;
} cmm_gain_cfg_t;

typedef struct {
  cmm_gain_cfg_t cfg;
  int32_t        base[CMM_GAIN_CHANNELS];
  int32_t        gain[CMM_GAIN_CHANNELS];
  int32_t        accum[CMM_GAIN_CHANNELS];
} cmm_gain_loop_t;

// What one decision did to its channel
typedef struct {
  int counted;
  int direction;
  int limit;
} cmm_gain_effect_t;

// Every G = 256, every A = 0, settings at their register reset values
void cmm_gain_loop_reset(cmm_gain_loop_t *loop);

// One decision of class `class_id` with energy `energy` on channel `ch`
void cmm_gain_loop_decide(cmm_gain_loop_t *loop, int ch, int class_id, int32_t energy,
                          cmm_gain_effect_t *effect);

// Reload (G = G_0 and A = 0) and clear (A = 0) masks
void cmm_gain_loop_command(cmm_gain_loop_t *loop, uint32_t reload, uint32_t clear);

// ============================================================================
// Unit bench
// ============================================================================
// The unit calls are timeless, one decision at a time. Settings take the
// widths of the cm_gain ports (edge_energy is signed 21-bit) and clear no A,
// because the clears come from cm_regs as commands.
void cm_gain_unit_reset(void);
void cm_gain_unit_config(int enable_mask, int edge_energy, int half_width, int low_weight,
                         int high_weight, int threshold, int step, int limit);
void cm_gain_unit_base(int ch, int base);
void cm_gain_unit_command(int reload_mask, int clear_mask);
int  cm_gain_unit_decision(int ch, int class_id, int energy);
void cm_gain_unit_state(int ch, int *gain, int *accum);

// ============================================================================
// Block model
// ============================================================================
// Edges are the specification's edge numbers k, and the block model's calls
// below are made by cm_model.c.
void    cmm_gain_reset(void);

// Every input up to edge `edge` has been given
void    cmm_gain_now(int64_t edge);

// G of channel `ch` in effect at edge `edge`, for a pulse's energy
int32_t cmm_gain_at(int ch, int64_t edge);

// A decision presented at edge `decide`, in t_d order. Returns 1 when it
// sets the channel's limit bit.
int     cmm_gain_decision(int ch, int class_id, int32_t energy, int64_t decide);

// An accepted CH_ENERGY write of channel `ch` that completed at edge `edge`
void    cmm_gain_base(int ch, int base, int64_t edge);

// A register of 0x0180 to 0x01FF. The write returns the expected PSLVERR,
// and cmm_gain_cfg_error tells whether it raised CFG_ERROR. The read of a
// transfer completing at edge `done` returns 1 when the value is known.
int     cmm_gain_mapped(int addr);
int     cmm_gain_write(int addr, uint32_t data, int strb, int64_t edge, int idle);
int     cmm_gain_cfg_error(void);
int     cmm_gain_read(int addr, int64_t done, uint32_t *data);

// GAIN_LIMIT cause cleared by an IRQ_STATUS write completing at edge `edge`.
// Returns 1 when a limit bit set at that edge or later, by a decision with
// t_d up to `known`, raises it again.
int     cmm_gain_irq_clear(int64_t edge, int64_t known);

// ============================================================================
// Top-level tests
// ============================================================================
// State of channel `ch` after every decision with t_d up to the edge last
// given to the model and every write given so far: G, A and the limit bit.
void cm_model_gain_state(int ch, int *gain, int *accum, int *limit_flag);

// Up and down steps of channel `ch` since reset, by decisions with t_d up to
// the edge last given.
void cm_model_gain_step_count(int ch, int *up, int *down);

// Last step of channel `ch` that the model knows, also one whose t_d is
// still ahead of the edge last given, with its direction (1 up, -1 down).
// *decide is -1 and *direction 0 before the first step.
void cm_model_gain_last_step(int ch, int64_t *decide, int *direction);

#ifdef __cplusplus
}
#endif

#endif
