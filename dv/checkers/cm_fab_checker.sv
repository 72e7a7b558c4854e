// ============================================================================
// cm_fab_checker.sv : sink queue and drop assertions for cm_fab
// ============================================================================

// Checkers look at a few fields of the structs they are given
/* verilator lint_off UNUSEDSIGNAL */
module cm_fab_checker
  import cm_pkg::*;
#(
    parameter int unsigned EVENT_DEPTH   = 8,
    parameter int unsigned HIST_DEPTH    = 4,
    parameter int unsigned EVENT_COUNT_W = 4,
    parameter int unsigned HIST_COUNT_W  = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input decision_t                      tree_fab_decision_i,
    input logic                           regs_fab_hist_bank_i,
    input logic       [ SINK_TABLE_W-1:0] sink_table,
    input logic       [    NUM_SINKS-1:0] route,
    input logic                           event_in_ready,
    input logic                           hist_in_ready,
    input logic       [EVENT_COUNT_W-1:0] event_count,
    input logic       [ HIST_COUNT_W-1:0] hist_count,
    input decision_t                      fab_dma_event_o,
    input logic                           dma_fab_event_ready_i,
    input hist_hit_t                      fab_hist_hit_o,
    input logic                           hist_fab_ready_i,
    input wave_word_t                     fab_dma_wave_o,
    input wbuf_read_t [    NUM_PAIRS-1:0] fab_wbuf_read_o,
    input logic                           fab_regs_drop_event_o,
    input logic                           fab_regs_drop_wave_o,
    input logic                           fab_regs_drop_hist_o,
    input logic                           fab_regs_busy_o
);

  logic event_push;
  logic event_pop;
  logic hist_push;
  logic hist_pop;

  assign event_push = route[SINK_EVENT] && event_in_ready;
  assign event_pop  = fab_dma_event_o.valid && dma_fab_event_ready_i;
  assign hist_push  = route[SINK_HISTOGRAM] && hist_in_ready;
  assign hist_pop   = fab_hist_hit_o.valid && hist_fab_ready_i;

  // ==========================================================================
  // Decode
  // ==========================================================================
  logic [SINK_TABLE_W-1:0] class_sinks;
  logic                    other_bank;
  logic [   NUM_SINKS-1:0] expected_route;

  assign class_sinks = sink_table >> (NUM_SINKS * tree_fab_decision_i.class_id);
  assign other_bank  = tree_fab_decision_i.bank != regs_fab_hist_bank_i;

  always_comb begin
    expected_route = tree_fab_decision_i.valid ? class_sinks[NUM_SINKS-1:0] : '0;
    if (other_bank) begin
      expected_route[SINK_HISTOGRAM] = 1'b0;
    end
  end

  assert_route_from_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni) route == expected_route);

  // ==========================================================================
  // Histogram bank filter
  // ==========================================================================
  // A record of the other bank is not offered to the histogram queue, and is
  // not counted as a drop in the next cycle even when the queue is full.
  assert_other_bank_not_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tree_fab_decision_i.valid && other_bank |-> !route[SINK_HISTOGRAM]);

  assert_other_bank_not_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tree_fab_decision_i.valid && other_bank |=> !fab_regs_drop_hist_o);

  // ==========================================================================
  // Occupancy
  // ==========================================================================
  assert_event_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    event_count <= EVENT_COUNT_W'(EVENT_DEPTH));

  assert_hist_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hist_count <= HIST_COUNT_W'(HIST_DEPTH));

  assert_event_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    event_count == EVENT_COUNT_W'(EVENT_DEPTH) && !event_pop |=> event_count == EVENT_COUNT_W'(
      EVENT_DEPTH));

  // ==========================================================================
  // Never stalled, one drop per refused copy
  // ==========================================================================
  // A copy is either written into its queue in the cycle it arrives or
  // counted by exactly one pulse in the next cycle.
  assert_event_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fab_regs_drop_event_o == $past(
      route[SINK_EVENT] && !event_in_ready
  ));

  assert_hist_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fab_regs_drop_hist_o == $past(
      route[SINK_HISTOGRAM] && !hist_in_ready
  ));

  assert_event_accepted_when_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && event_count < EVENT_COUNT_W'(EVENT_DEPTH) |-> event_in_ready);

  assert_hist_accepted_when_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && hist_count < HIST_COUNT_W'(HIST_DEPTH) |-> hist_in_ready);

  // ==========================================================================
  // Output handshakes
  // ==========================================================================
  assert_event_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fab_dma_event_o.valid && !dma_fab_event_ready_i |=> fab_dma_event_o.valid
      && $stable(
      fab_dma_event_o
  ));

  assert_hit_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fab_hist_hit_o.valid && !hist_fab_ready_i |=> fab_hist_hit_o.valid && $stable(
      fab_hist_hit_o
  ));

  assert_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (tree_fab_decision_i.valid || event_count != '0 || hist_count != '0) |-> fab_regs_busy_o);

  logic unused_pushes;
  assign unused_pushes = ^{event_push, hist_push, hist_pop};

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind cm_fab cm_fab_checker #(
    .EVENT_DEPTH  (EVENT_DEPTH),
    .HIST_DEPTH   (HIST_DEPTH),
    .EVENT_COUNT_W(EVENT_COUNT_W),
    .HIST_COUNT_W (HIST_COUNT_W)
) u_cm_fab_checker (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .tree_fab_decision_i  (tree_fab_decision_i),
    .regs_fab_hist_bank_i (regs_fab_hist_bank_i),
    .sink_table           (sink_table),
    .route                (route),
    .event_in_ready       (event_in_ready),
    .hist_in_ready        (hist_in_ready),
    .event_count          (event_count),
    .hist_count           (hist_count),
    .fab_dma_event_o      (fab_dma_event_o),
    .dma_fab_event_ready_i(dma_fab_event_ready_i),
    .fab_hist_hit_o       (fab_hist_hit_o),
    .hist_fab_ready_i     (hist_fab_ready_i),
    .fab_dma_wave_o       (fab_dma_wave_o),
    .fab_wbuf_read_o      (fab_wbuf_read_o),
    .fab_regs_drop_event_o(fab_regs_drop_event_o),
    .fab_regs_drop_wave_o (fab_regs_drop_wave_o),
    .fab_regs_drop_hist_o (fab_regs_drop_hist_o),
    .fab_regs_busy_o      (fab_regs_busy_o)
);
