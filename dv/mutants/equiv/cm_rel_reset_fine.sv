// ============================================================================
// cm_rel_reset_fine.sv : no strobe before a channel's first pop
// ============================================================================

module cm_rel_reset_fine
  import cm_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input decision_t                 tree_rel_decision_i,
    input global_cfg_t               regs_rel_global_i,
    input logic        [STAMP_W-1:0] time_rel_cycle_i
);

  localparam int unsigned NUM_CHAN = 4;
  localparam int unsigned QUEUE_DEPTH = 4;

  logic                started = 1'b0;
  logic [NUM_CHAN-1:0] neutron;
  logic [NUM_CHAN-1:0] gamma;
  logic [NUM_CHAN-1:0] pileup;
  logic [NUM_CHAN-1:0] saturated;
  logic [NUM_CHAN-1:0] popped_q;

  // Reset in the first cycle
  always_ff @(posedge clk_i) started <= 1'b1;

  cm_rel #(
      .NUM_CHAN   (NUM_CHAN),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_rel (
      .clk_i, .rst_ni, .tree_rel_decision_i, .regs_rel_global_i, .time_rel_cycle_i,
      .rel_out_neutron_o(neutron), .rel_out_gamma_o(gamma), .rel_out_pileup_o(pileup),
      .rel_out_saturated_o(saturated), .rel_tof_fine_o(), .rel_regs_late_o(),
      .rel_regs_busy_o()
  );

  // Set at the first pop of each channel, which loads the released field
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) popped_q <= '0;
    else popped_q <= popped_q | u_rel.queue_pop;
  end

  // The released field holds its reset value only while no strobe of its
  // channel is driven
  always_comb begin
    if (!started) assume (!rst_ni);
    assert (((neutron | gamma | pileup | saturated) & ~popped_q) == '0);
  end

endmodule
