// ============================================================================
// cm_model.h : transaction-level reference model, DPI-C entry points
// ============================================================================

#ifndef CM_MODEL_H
#define CM_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// ============================================================================
// Life cycle
// ============================================================================

// Reset state of the block. Edge numbers below are the specification's cycle
// numbers k (edge 0 is the first active edge after reset).
void cm_model_reset(void);

// ============================================================================
// Host interface
// ============================================================================

// The transfer of the next cm_model_apb_write or cm_model_apb_read: its setup
// edge, and the PSLVERR and read data that the block returned. It is used by
// that call alone. Without it a transfer is taken as the shortest, set up at
// the edge before its completion.
void cm_model_apb_transfer(int64_t setup, int pslverr, uint32_t rdata);

// Values of `idle` for cm_model_apb_write
#define CMM_IDLE_CLEAR  0
#define CMM_IDLE_SET    1
#define CMM_IDLE_RISING 2

// An APB write that completed at edge `edge`. Returns the expected PSLVERR.
// The model applies the write only when it expects it accepted. `idle` is the
// STATUS.IDLE value the testbench read or knows for the edges of the transfer
// (idle-only and model page writes depend on it). CMM_IDLE_RISING tells that
// IDLE was read clear before the transfer and may be set at any of its edges
// after RUN is cleared. Model page writes take it so, and other idle-only
// writes take it as clear. A time-of-flight, analyzer, model page, ARM = 1,
// SWAP_LO or SWAP_HI write that meets a change of state within its transfer
// may be accepted or refused. The model then takes the block's PSLVERR, when
// told, and continues from that outcome. A PSLVERR that no edge of the
// transfer gives is not taken, so the return value differs from it.
int cm_model_apb_write(int addr, uint32_t data, int strb, int64_t edge, int idle);

// An APB read completing at the edge after the last one the model was given.
// Returns 1 when the model knows the value exactly (it is then in *data), 0
// when the value depends on timing the model does not track. Model page
// registers and the model window read the bank named by BANK_SEL.SEL.
// TOF_STATUS and MSR_STATUS are taken at any edge of the transfer. Told the
// value read, the model returns it when some edge gives it and the value at
// completion otherwise. Untold, it knows the value only when every edge gives
// the same.
int cm_model_apb_read(int addr, uint32_t *data);

// Expected PSLVERR of an APB read (unmapped address, or the model
// window while not idle).
int cm_model_apb_read_error(int addr, int idle);

// ============================================================================
// Stimulus
// ============================================================================

// One ADC valid on channel `ch` arriving at edge `edge` with code `code`.
// Calls must come in non-decreasing edge order.
void cm_model_sample(int ch, int64_t edge, int code);

// sync_i sampled high at edge `edge` after being low at edge - 1.
void cm_model_sync(int64_t edge);

// Every input up to and including edge `edge` has been given. The model
// evaluates all pulses whose outcome is then fixed.
void cm_model_advance(int64_t edge);

// ============================================================================
// Expected results
// ============================================================================

// Next expected strobe in edge order (ties by channel). Returns 0 when none
// is known yet.
int cm_model_next_strobe(int *ch, int *class_id, int64_t *edge);

// Next expected decision record in engine order, as the ten 32-bit halves of
// the five event-ring words (words[0] = bits 31:0 of word 0). Returns 0 when
// none is known yet. *edge_hold is the holding edge t_h, *edge_issue the issue
// edge t_i.
int cm_model_next_record(uint32_t *words, int64_t *edge_hold, int64_t *edge_issue);

// Next record routed to the event ring (sink 0) by CH_SINKS, in engine
// order, as ten 32-bit halves. Event-queue and ring drops depend on AXI timing
// and are not modelled, so the ring holds a subsequence of these records.
int cm_model_next_event(uint32_t *words);

// Decision edge t_d of the last pulse the engine has issued so far.
int64_t cm_model_last_decide(void);

// Fine field f = 16 o + q of the pulse whose strobe the model releases on
// channel `ch` at edge `edge`, from the model's own offset o and fraction q.
// Returns 1 with the field in *fine, or 0 when the model releases no strobe
// there. The last 64 strobes of each channel are kept, including strobes
// not yet due.
int cm_model_strobe_fine(int ch, int64_t edge, int *fine);

// 1 when the pulse whose strobe the model releases on channel `ch` at edge
// `edge` has two rising edges fewer than LAG samples apart in its long gate,
// else 0. The same 64 strobes a channel are kept as for the fine field.
int cm_model_strobe_close(int ch, int64_t edge);

// Expected value of a histogram bin over every record routed to it so far
// (assuming no histogram drop).
uint32_t cm_model_hist_bin(int bin);

// Hits of records decided at the edge of the last HIST_CTRL.BANK change,
// which the block bins with the old or the new filter (order free): the bin
// can hold up to *fewer hits less, or *more hits more, than the model's.
int cm_model_hist_race(int bin, int *fewer, int *more);

// Sets one bin to the low 24 bits of count, after the records decided so far
// have been binned. A test that presets the same word in the block's bin RAM
// reaches saturation without 2^24 hits.
void cm_model_hist_preset(int bin, uint32_t count);

// Expected per-channel counters: which = 0 triggers, 1 losses, 2 overruns,
// 3 underruns, 4 pulses whose CFD crossing sample is at or before the trigger
// sample, 5 pulses whose crossing sample is after it, 6 counted losses at
// rising edges that are step crossings and not derivative crossings, 7 the
// losses of 6 whose d[n - 1] is below PU_THR (a pulse on the fall of
// another), 8 step crossings that complete a derivative-crossing edge and are
// therefore no edge, 9 derivative crossings that complete a step-crossing
// edge and are therefore no edge, 10 samples after a repeated sample that
// would have been a crossing of a kind they are not, had the repeated sample
// been compared. Only 0 to 3 are cleared by a counter write.
uint32_t cm_model_counter(int ch, int which);

// Next trigger (*kind 0) or counted dead-time loss (*kind 1) of channel ch,
// in sample order, with the port edge of its sample. Returns 0 when none is
// left. Every trigger and every loss counted in CH_LOSSES is listed.
int cm_model_next_front_event(int ch, int64_t *port_edge, int *kind);

// Next waveform entry in record order, as 32-bit halves of its 64-bit words
// (at most 66 words, 132 halves). *count is the number of 64-bit words.
// Every capture request gives one entry. Queue, head and ring drops depend on
// timing, so the ring holds a subsequence of these entries, and
// cm_model_wave_judge gives the fates allowed for each.
int cm_model_next_wave(uint32_t *words, int *count);

// Capture figures: which = 0 requests routed, 1 requests routed before the
// last sample of their window was taken, 2 entries built, 3 requests waiting
// for their window.
uint32_t cm_model_wave_count(int which);

// Edges of the entry last given by cm_model_next_wave: the decision edge t_d
// of its record and the slot edge of its first sample g.
void cm_model_wave_times(int64_t *decide, int64_t *gate);

// Fates of a capture request, as bits of the outcomes that the specification
// allows for it. Queue and head drops count in FAB_DROP_WAVE, the others in
// RING_DROPS.
enum {
  CM_WAVE_WRITTEN  = 1,  // written to the waveform ring
  CM_WAVE_QUEUE    = 2,  // eight requests waiting at the fabric (section 11)
  CM_WAVE_HEAD     = 4,  // dropped at the head of the queue (section 11.1)
  CM_WAVE_SPACE    = 8,  // too little free space in the ring (section 12.2)
  CM_WAVE_STOPPED  = 16, // discarded by a stopped ring (section 12.4)
  CM_WAVE_DISABLED = 32  // dropped by a disabled ring (section 12.4)
};

// Waveform ring events as the testbench saw them: a register write that the
// block accepted (its offset in the ring's registers, data and byte strobes),
// completing at `edge`, and an error response taken at `edge`.
void cm_model_wave_ring_write(int offset, uint32_t data, int strb, int64_t edge);
void cm_model_wave_ring_error(int64_t edge);

// One waveform entry seen at the AXI port, by the channel and sequence number
// of its header: the edges of its first W beat, of its last W beat (-1 if its
// last word was never sent) and of the last response of its bursts (-1 unless
// every burst of a complete entry has had its response), and whether a burst
// had an error response. Entries are given in the order of their first beats,
// after the requests were taken with cm_model_next_wave. Returns 0 when no
// request of that channel and sequence number is left to match.
int cm_model_wave_seen(int channel, int seq, int64_t first_beat, int64_t last_beat,
                       int64_t last_response, int failed);

// Request `index` (counted in the order of cm_model_next_wave since the last
// judgement) was read from the ring at byte offset `offset`.
void cm_model_wave_written(int index, uint32_t offset);

// Judges every request given since the last judgement, with `edge` the
// current edge, and the fate bits of request `index` afterwards.
void     cm_model_wave_judge(int64_t edge);
uint32_t cm_model_wave_fate(int index);

// Bounds of FAB_DROP_WAVE and RING_DROPS over the requests not written, from
// their fates. A request whose fates fall in both counters counts in one.
void cm_model_wave_drops(uint32_t *fabric_low, uint32_t *fabric_high, uint32_t *ring_low,
                         uint32_t *ring_high);

// ENGINE_BUSY expected once the engine is quiet: edges with a tree issued
// since the last write to ENGINE_BUSY or ENGINE_CYCLES, each pulse counting
// the T_b of its bank.
uint32_t cm_model_engine_busy(void);

// The testbench tells the model that a ring is DRAINING, from responses it
// holds back itself, because a RING_CTRL.ENABLE = 1 write is then refused.
void cm_model_ring_draining(int ring, int draining);

// ============================================================================
// Tree evaluation
// ============================================================================

// Decision class of one feature vector on model bank `bank` (0 or 1) for
// channel `ch`, with flags taken from features[7]: the bank's T_b trees, its
// n_b base scores, its threshold for the channel and its class map. *margin
// is the margin m of model class 0 (the record's score) and *model_class the
// winning model class, which is set also when a flag decides.
int cm_model_eval_multi(const int *features, int ch, int bank, int *margin, int *model_class);

// As cm_model_eval_multi, with the margin in *score.
int cm_model_eval_bank(const int *features, int ch, int bank, int *score);

// As cm_model_eval_bank on the active bank, which is bank 0 unless a swap
// has been made.
int cm_model_eval(const int *features, int ch, int *score);

// Writes the features of the first `count` records of generated pulses on
// channel 0 (pulse generator seed `seed`, Poisson rate `rate_cps`, every other
// generator and channel setting at reset) to the text file `path`, one record
// a line: features 0 to 7 in signed decimal, separated by single spaces, with
// no header. Returns the number of lines written, or -1 when the file cannot be
// written. The model is reset before and after, so the caller loads its
// model afterwards.
int cm_feature_vectors(const char *path, int seed, int count, double rate_cps);

// File to which every ratio-node evaluation is appended, one line each:
// "fi k fj c result" in decimal. NULL or "" turns logging off.
void cm_model_ratio_log(const char *path);

// ============================================================================
// Model banks
// ============================================================================

// Bank of new triggers at the next edge.
int cm_model_active_bank(void);

// Bank that classifies a pulse whose trigger sample's port edge is
// `port_edge`. The answer is final once the model has advanced to that edge.
int cm_model_pulse_bank(int64_t port_edge);

// Swaps made so far, and the swap edge e_s of swap `index` (-1 if none).
int     cm_model_swap_count(void);
int64_t cm_model_swap_edge(int index);

// SWAP_CTRL or BANK_STATUS as read by a transfer that can sample any edge
// from `first` to `last`. Returns 1 when the value is the same at all of
// them and known.
int cm_model_swap_read(int addr, int64_t first, int64_t last, uint32_t *data);

// BANK_DRAINED in IRQ_STATUS over the same kind of window: 1 set, 0 clear,
// -1 unknown or changing.
int cm_model_drained(int64_t first, int64_t last);

// How the drain of swap `index` ends: 1 after L edges, 2 early at IDLE, 0
// not known. *first and *last bound the first STANDBY edge of the old bank.
int cm_model_drain_end(int index, int64_t *first, int64_t *last);

// Last accepted disarm write (SWAP_CTRL.ARM = 0 while ARM reads 1), which
// completed at *edge, against the swap edge e_s: 1 for e_s = edge - 1, 2 for
// e_s = edge and 3 for e_s = edge + 1 (the swap is made), 4 for a cancelled
// swap whose e_s would have been edge + 2, and 0 otherwise.
int cm_model_last_disarm(int64_t *edge);

// Port edge of the latest trigger on channel `ch`, -1 before the first.
int64_t cm_model_trigger_edge(int ch);

// STATUS.IDLE was read as 1 at edge `edge`. The drain of a swap ends early
// at the edge after IDLE is set, which the model learns only this way and
// from the idle argument of cm_model_apb_write.
void cm_model_idle(int64_t edge);

#ifdef __cplusplus
}
#endif

#endif
