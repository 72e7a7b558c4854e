// ============================================================================
// cm_model_core.h : model core state shared between its files
// ============================================================================

#ifndef CM_MODEL_CORE_H
#define CM_MODEL_CORE_H

#include <stdint.h>
#include <stdio.h>

#include "cm_model_int.h"

// ============================================================================
// Queues
// ============================================================================
typedef struct {
  uint32_t words[10];
  int64_t  hold;
  int64_t  issue;
  int64_t  decide;
  int64_t  release;
  int64_t  slot;
  int      channel;
  int      class_id;
  int      late;
  int      bank;
  int      model_class;
  int      fine;
  int32_t  score;
  int32_t  energy;
  int      gain_limit;
} record_t;

typedef struct {
  record_t *items;
  size_t    head;
  size_t    count;
  size_t    capacity;
} queue_t;

typedef struct {
  int64_t edge;
  int     channel;
  int     class_id;
  int     fine;
} strobe_t;

typedef struct {
  strobe_t *items;
  size_t    count;
  size_t    capacity;
} heap_t;

// ============================================================================
// Model state
// ============================================================================
// One model bank: everything that classifies a pulse
typedef struct {
  uint32_t trees;
  uint32_t threshold[CMM_CHANNELS];
  uint32_t node[CMM_TREES][CMM_NODES];
  uint32_t leaf[CMM_TREES][CMM_LEAF_PAIRS];
  uint8_t  node_known[CMM_TREES][CMM_NODES];
  uint8_t  leaf_known[CMM_TREES][CMM_LEAF_PAIRS];
} bank_t;

// A swap that has reached its swap edge
typedef struct {
  int64_t edge;
  int     bank;
  int64_t latency;
} swap_t;

// The transfer of the next APB access, as the testbench saw it
typedef struct {
  int      told;
  int64_t  setup;
  int      error;
  uint32_t data;
} transfer_t;

#define SWAP_HISTORY  64
#define IDLE_HISTORY  64
#define ISSUE_HISTORY 256
#define FINE_HISTORY  64

typedef struct {
  int64_t edge;
  int     fine;
  int     close_edges;
} fine_entry_t;

typedef struct {
  int64_t edge;
  int     trees;
} issue_span_t;

typedef struct {
  // Global registers
  uint32_t ctrl;
  uint32_t latency;
  uint32_t sync_lo;
  uint32_t sync_hi;
  uint64_t sync_before;
  int64_t  sync_write_edge;
  uint32_t irq_status;
  uint32_t irq_enable;
  uint32_t hist_score;
  uint32_t hist_energy;
  uint32_t late_count;
  uint32_t fab_drop_wave;
  uint32_t hist_drops;
  uint32_t hist_bank;
  uint32_t tree_max;
  uint32_t bank_sel;
  uint32_t swap_lo;
  uint32_t swap_hi;

  // Swap pipeline. An arming episode reads ARM = 1 from arm_from to
  // arm_until; arm_until stays CMM_NEVER while the swap is pending.
  int      armed;
  int64_t  arm_from;
  int64_t  arm_until;
  int64_t  arm_checked;
  uint64_t swap_time;
  swap_t   swaps[SWAP_HISTORY];
  int      swap_count;
  int      swaps_dropped;
  int64_t  drained_clear;
  int64_t  disarm_edge;
  int      disarm_meeting;

  // STATUS.IDLE seen at these edges, and the edges of writes that end an
  // idle spell (an accepted RUN = 1 or a histogram clear)
  int64_t  idle_seen[IDLE_HISTORY];
  int      idle_seen_count;
  int64_t  idle_breaks[IDLE_HISTORY];
  int      idle_break_count;
  int64_t  run_on[IDLE_HISTORY];
  int64_t  run_off[IDLE_HISTORY];
  int      run_count;
  int64_t  last_release;

  // Engine busy edges since the last ENGINE_BUSY clear
  int64_t  busy_from;
  uint64_t busy_edges;
  issue_span_t spans[ISSUE_HISTORY];
  int      span_count;

  // Ring registers
  uint32_t ring_ctrl[2];
  uint32_t ring_base[2];
  uint32_t ring_size[2];
  uint32_t ring_rptr[2];
  uint32_t ring_wmark[2];

  // Channel registers, indexed by offset / 4
  uint32_t chan_reg[CMM_CHANNELS][11];
  uint32_t chan_sinks[CMM_CHANNELS];

  // Model banks
  bank_t   bank[2];

  // Engine and release
  int64_t  edge;
  int64_t  horizon;
  int64_t  engine_free;
  int      last_channel;
  int64_t  last_decide;
  queue_t  records;
  queue_t  events;
  queue_t  routing;
  queue_t  records_seen;
  heap_t   strobes;

  // Strobes not yet given to the time-of-flight model, and the fine fields
  // of each channel's latest strobes
  heap_t       tof_strobes;
  fine_entry_t fines[CMM_CHANNELS][FINE_HISTORY];
  int          fine_count[CMM_CHANNELS];

  // Histogram, and the hits of records that met a HIST_CTRL.BANK write at
  // one edge, which are binned with either filter
  uint32_t hist[CMM_HIST_BINS];
  uint8_t  hist_minus[CMM_HIST_BINS];
  uint8_t  hist_plus[CMM_HIST_BINS];
  int64_t  filter_edge;
  int64_t  clear_until;

  // Analyzer runs already raised as MSR_DONE, and the window's high-word
  // snapshot taken by the last low-word read
  int      msr_done_seen;
  uint64_t msr_snapshot;
  int      msr_snapshot_known;

  transfer_t transfer;
} model_t;

extern model_t model;
extern FILE   *ratio_log;

// ============================================================================
// Register offsets
// ============================================================================
enum {
  REG_ID             = 0x000,
  REG_VERSION        = 0x004,
  REG_CTRL           = 0x008,
  REG_STATUS         = 0x00C,
  REG_LATENCY        = 0x010,
  REG_LATENCY_MIN    = 0x014,
  REG_MODEL          = 0x018,
  REG_BASE_SCORE     = CMM_REG_BASE_SCORE,
  REG_SYNC_LO        = 0x020,
  REG_SYNC_HI        = 0x024,
  REG_TS_LO          = 0x028,
  REG_TS_HI          = 0x02C,
  REG_IRQ_STATUS     = 0x030,
  REG_IRQ_ENABLE     = 0x034,
  REG_ENGINE_BUSY    = 0x038,
  REG_ENGINE_CYCLES  = 0x03C,
  REG_WAIT_MAX       = 0x040,
  REG_LATE_COUNT     = 0x044,
  REG_FAB_DROP_EVENT = 0x048,
  REG_FAB_DROP_WAVE  = 0x04C,
  REG_FAB_DROP_HIST  = 0x050,
  REG_HIST_CTRL      = 0x054,
  REG_HIST_SCORE     = 0x058,
  REG_HIST_ENERGY    = 0x05C,
  REG_HIST_DROPS     = 0x060,
  REG_TREE_MAX       = 0x064,
  REG_BANK_SEL       = 0x068,
  REG_SWAP_CTRL      = 0x06C,
  REG_SWAP_LO        = 0x070,
  REG_SWAP_HI        = 0x074,
  REG_BANK_STATUS    = 0x078,
  REG_CLASSES        = CMM_REG_CLASSES,
  REG_BASE_SCORE_1   = CMM_REG_BASE_SCORE_1,
  REG_BASE_SCORE_2   = CMM_REG_BASE_SCORE_2,
  REG_BASE_SCORE_3   = CMM_REG_BASE_SCORE_3
};

// Bank states of BANK_STATUS
enum { BANK_STANDBY = 0, BANK_ACTIVE = 1, BANK_DRAINING = 2 };

enum {
  RING_CTRL   = 0x00,
  RING_STATUS = 0x04,
  RING_BASE   = 0x08,
  RING_SIZE   = 0x0C,
  RING_WPTR   = 0x10,
  RING_RPTR   = 0x14,
  RING_WMARK  = 0x18,
  RING_DROPS  = 0x1C
};

enum {
  CH_CTRL             = 0x00,
  CH_SAT              = 0x04,
  CH_TRIGGER          = 0x08,
  CH_PILEUP           = 0x0C,
  CH_DEAD_TIME        = 0x10,
  CH_DEAD_TIME_EFF    = 0x14,
  CH_GATE0            = 0x18,
  CH_GATE1            = 0x1C,
  CH_ENERGY           = 0x20,
  CH_ENERGY_OFFSET    = 0x24,
  CH_SCORE_THRESHOLD  = 0x28,
  CH_SINKS            = 0x2C,
  CH_TRIGGERS         = 0x30,
  CH_LOSSES           = 0x34,
  CH_OVERRUNS         = 0x38,
  CH_UNDERRUNS        = 0x3C
};

#define IRQ_CFG_ERROR 0x001u
#define IRQ_LATE      0x008u
#define IRQ_FAB_DROP  0x400u
#define IRQ_BANK_DRAINED 0x2000u
#define IRQ_MSR_DONE  0x4000u
#define IRQ_GAIN_LIMIT 0x8000u
#define IRQ_CAUSES    0xFFFFu

// Analyzer registers and window
#define MSR_REG_FIRST    0x0200
#define MSR_REG_END      0x021C
#define MSR_WINDOW_FIRST 0x0800
#define MSR_WINDOW_END   0x0C28

// Gain tracking registers
#define GAIN_REG_FIRST   0x0180
#define GAIN_REG_END     0x0200

// Time-of-flight registers and window
#define TOF_REG_FIRST    0x0300
#define TOF_REG_STATUS   0x0304
#define TOF_REG_END      0x0360
#define TOF_WINDOW_FIRST 0x1000
#define TOF_WINDOW_END   0x2000
#define TOF_IN_PAIRS     0x00Cu

// ============================================================================
// Calls between the files
// ============================================================================
// Queues and derived settings
void            queue_push(queue_t *queue, const record_t *item);
const record_t *queue_front(const queue_t *queue);
void            queue_pop(queue_t *queue);
void            heap_push(heap_t *heap, const strobe_t *item);
void            heap_pop(heap_t *heap);
int             latency_min(void);
void            decode_channel(int ch);
void            update_dead_times(void);
int             gates_ok(void);

// Banks and swaps
int64_t swap_search(int64_t from, int64_t to);
void    swap_resolve(int64_t edge);
int     bank_of(int64_t port_edge);
int     arm_reads(int64_t edge);
int     bank_states(int64_t edge, int *active, int state[2]);
void    idle_push(int64_t *list, int *count, int64_t edge);
int     idle_known_at(int64_t edge);
int     run_holds(int64_t edge);

// Engine and record sinks
uint64_t span_busy(const issue_span_t *span);
void     schedule(int64_t horizon);
void     route(int64_t edge);
void     filter_race(int64_t edge, uint32_t bank);
int      quiescent(void);

// Registers
void msr_irq_sync(void);
void tof_feed(int64_t edge);

// Waveform sink
void wave_request(const record_t *record, int length);
void wave_reset(void);
void wave_advance(void);
int  wave_draining(int ring);

#endif
