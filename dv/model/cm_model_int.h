// ============================================================================
// cm_model_int.h : reference model state shared between its files
// ============================================================================

#ifndef CM_MODEL_INT_H
#define CM_MODEL_INT_H

#include <stdint.h>
#include <stdio.h>

// ============================================================================
// Sizes and constants
// ============================================================================
#define CMM_CHANNELS      16
#define CMM_TREES         64
#define CMM_NODES         63
#define CMM_LEAF_PAIRS    32
#define CMM_FEATURES      8
#define CMM_HISTORY       1024
#define CMM_HELD_DEPTH    8
#define CMM_SYNC_DEPTH    256
#define CMM_HIST_BINS     4096

#define CMM_AGE_MAX       2
#define CMM_FEATURE_BASE  102
#define CMM_ELIGIBLE      1
#define CMM_ENGINE_DEPTH  28
#define CMM_RELEASE_SETUP 3
#define CMM_SYNC_DELAY    4
#define CMM_STAMP_MOD     8192
#define CMM_CLEAR_CYCLES  4096

#define CMM_MODEL_CLASSES 4

#define CMM_TS_MASK       ((((uint64_t)1) << 48) - 1)
#define CMM_NEVER         INT64_MAX

// Trigger states
enum { CMM_START, CMM_ARMED, CMM_DEAD, CMM_WAIT_REARM, CMM_RECOVER };

// Classes
enum { CMM_GAMMA = 0, CMM_NEUTRON = 1, CMM_PILEUP = 2, CMM_SATURATED = 3 };

// Model page registers of the model classes
#define CMM_REG_BASE_SCORE   0x01C
#define CMM_REG_CLASSES      0x07C
#define CMM_REG_BASE_SCORE_1 0x080
#define CMM_REG_BASE_SCORE_2 0x084
#define CMM_REG_BASE_SCORE_3 0x088

// ============================================================================
// Decoded channel configuration
// ============================================================================
typedef struct {
  int enable;
  int polarity;
  int baseline_shift;
  int deriv_lag;
  int sat_low;
  int sat_high;
  int threshold;
  int rearm;
  int pileup_threshold;
  int dead_time;
  int rearm_timeout;
  int pre;
  int short_len;
  int long_len;
  int peak_window;
  int tail1;
  int tail2;
  int sum_shift;
  int cfd_fraction;
  int gain;
  int energy_shift;
  int energy_offset;
  int dead_time_eff;
} cmm_cfg_t;

// ============================================================================
// Front-end state
// ============================================================================
typedef struct {
  int32_t s;
  uint8_t saturated;
  uint8_t repeated;
  uint8_t rising;
  uint8_t step_only;
  uint8_t step_on_fall;
} cmm_sample_t;

typedef struct {
  int     channel;
  int32_t features[CMM_FEATURES];
  int     baseline;
  int     stamp;
  int     fraction;
  int     offset;
  uint64_t time_base;
  uint16_t seq;
  int64_t port_edge;
  int64_t slot_edge;
  int64_t hold_edge;
  int     energy_shift;
  int     energy_offset;
  int     close_edges;
} cmm_pulse_t;

typedef struct {
  // Capture register
  int     pending;
  int     pending_code;
  int64_t pending_port;
  int     have_last;
  int     last_code;
  int64_t last_port;
  int64_t next_slot;

  // Run bookkeeping
  int     seeking;
  int     active;
  int64_t n;
  int     state;
  int     attempt;
  int64_t baseline;
  int     unfrozen;
  int64_t dead_last;
  int     wait_count;
  int     own_pending;
  int32_t seed_s;
  uint16_t seq;

  // Rising-edge rule: comparisons of the last sample that is not repeated,
  // of the last repeated sample, and of the last rising edge and the samples
  // after it
  int     deriv_prev_high;
  int     step_prev_high;
  int     prev_repeated;
  int     repeat_deriv_high;
  int     repeat_step_high;
  int64_t edge_index;
  int     edge_deriv_high;
  int     edge_step_high;
  int     edge_step_crossed;
  int     edge_deriv_crossed;
  int     edge_deriv_held;

  // Pulse whose gate is still open
  int     open;
  int64_t open_nt;
  int64_t open_last;
  int64_t open_port;
  int64_t open_slot;
  int     open_baseline;
  uint16_t open_seq;

  // Holding slot, a FIFO so that a violation is still modelled
  cmm_pulse_t held[CMM_HELD_DEPTH];
  int     held_head;
  int     held_count;

  // Counters
  uint32_t triggers;
  uint32_t crossings_before;
  uint32_t crossings_after;
  uint32_t losses;
  uint32_t step_losses;
  uint32_t step_fall_losses;
  uint32_t step_completions;
  uint32_t deriv_completions;
  uint32_t repeat_decisions;
  uint32_t overruns;
  uint32_t underruns;

  cmm_sample_t history[CMM_HISTORY];
} cmm_channel_t;

// ============================================================================
// Shared state
// ============================================================================
typedef struct {
  int64_t edge;
  uint64_t value;
} cmm_sync_load_t;

typedef struct {
  int64_t port;
  int     kind;
} cmm_front_event_t;

typedef struct {
  cmm_front_event_t *items;
  int                head;
  int                count;
  int                capacity;
} cmm_front_events_t;

typedef struct {
  int64_t run_start;
  int64_t run_stop;
  cmm_cfg_t cfg[CMM_CHANNELS];
  cmm_channel_t chan[CMM_CHANNELS];
  cmm_sync_load_t sync[CMM_SYNC_DEPTH];
  int sync_count;
  cmm_front_events_t events[CMM_CHANNELS];
} cmm_front_t;

extern cmm_front_t cmm_front;

// ============================================================================
// Calls between the files
// ============================================================================
void    cmm_front_reset(void);
void    cmm_front_run_start(int64_t edge);
void    cmm_front_run_stop(int64_t edge);
void    cmm_front_sample(int ch, int64_t edge, int code);
void    cmm_front_slots(int64_t last_slot);
void    cmm_front_sync_load(int64_t edge, uint64_t value);
uint64_t cmm_timestamp(int64_t edge);
int     cmm_front_busy(void);

// Called by the front end when a pulse's features are complete
void    cmm_engine_hold(const cmm_pulse_t *pulse);

// Tree walk and bank fields of the engine
int     cmm_bank_trees(int bank);
int32_t cmm_tree_leaf(const int *features, int bank, int tree);
int32_t cmm_bank_threshold(int bank, int ch);

// Model classes of a bank and the decision of one pulse
typedef struct {
  int32_t margin;
  int     model_class;
  int     class_id;
} cmm_decision_t;

void     cmm_class_reset(void);
int      cmm_class_register(int offset);
uint32_t cmm_class_read(int bank, int offset);
int      cmm_class_write(int bank, int offset, uint32_t value);
int      cmm_class_count(int bank);
void     cmm_decide(const int *features, int ch, int bank, cmm_decision_t *decision);

int64_t cmm_floor_shift(int64_t value, int shift);
int32_t cmm_sat21(int64_t value);

// Feature 6 from feature 1 and the live gain, computed when the pulse issues
int32_t cmm_energy(int32_t long_sum, int gain, int shift, int offset);

#endif
