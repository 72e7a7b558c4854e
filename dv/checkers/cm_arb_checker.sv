// ============================================================================
// cm_arb_checker.sv : holding, grant and issue assertions for cm_arb
// ============================================================================

module cm_arb_checker
  import cm_pkg::*;
#(
    parameter int unsigned NUM_CHAN = NUM_CHANNELS,
    parameter int unsigned CHAN_W   = $clog2(NUM_CHAN)
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input feature_record_t [  NUM_CHAN/2-1:0] feat_arb_record_i,
    input logic            [TREE_COUNT_W-1:0] tree_count,
    input tree_issue_t                        arb_tree_issue_o,
    input engine_stat_t                       arb_regs_stat_o,
    input logic            [    NUM_CHAN-1:0] slot_load,
    input logic            [    NUM_CHAN-1:0] slot_grant,
    input logic            [    NUM_CHAN-1:0] slot_valid_q,
    input logic                               engine_free,
    input logic                               grant
);

  localparam int unsigned AGE_W = 16;

  // ==========================================================================
  // Wait bound of the specification
  // ==========================================================================
  logic [TREE_COUNT_W-1:0] trees;
  logic [       AGE_W-1:0] wait_bound;
  logic [    NUM_CHAN-1:0] eligible;

  assign trees      = tree_count;
  assign wait_bound = AGE_W'(15 * trees) + ((trees > 2) ? AGE_W'(trees - 1) : AGE_W'(1));
  assign eligible   = slot_valid_q;

  logic unused_bank;
  assign unused_bank = arb_tree_issue_o.bank;

  // ==========================================================================
  // Reset
  // ==========================================================================
  // The reset is sampled on the clock here to see that no tree is issued
  // while it is asserted. The first edge of a reset is skipped, since flops
  // reset by a low level at power-up settle only there.
  /* verilator lint_off SYNCASYNCNET */
  assert_no_issue_in_reset :
  assert property (@(posedge clk_i) disable iff (1'b0) !rst_ni ##1 !rst_ni |-> !arb_tree_issue_o.valid);
  /* verilator lint_on SYNCASYNCNET */

  // ==========================================================================
  // Slot ages, counted here independently of the stamps in the unit
  // ==========================================================================
  logic [NUM_CHAN-1:0][AGE_W-1:0] age_q;
  logic [   AGE_W-1:0]            grant_age;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CHAN; ch++) begin
        age_q[ch] <= slot_load[ch] ? '0 : age_q[ch] + AGE_W'(1);
      end
    end
  end

  always_comb begin
    grant_age = '0;
    for (int ch = 0; ch < NUM_CHAN; ch++) begin
      if (slot_grant[ch]) begin
        grant_age = age_q[ch] + AGE_W'(1);
      end
    end
  end

  // ==========================================================================
  // Holding slots
  // ==========================================================================
  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_slot
    assert_slot_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni) slot_load[ch] |-> !slot_valid_q[ch]);

    assert_grant_eligible :
    assert property (@(posedge clk_i) disable iff (!rst_ni) slot_grant[ch] |-> eligible[ch]);

    assert_wait_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_grant[ch] |-> age_q[ch] + AGE_W'(1) <= wait_bound);
  end

  for (genvar pair = 0; pair < NUM_CHAN / 2; pair++) begin : g_pair
    assert_record_channel :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      feat_arb_record_i[pair].valid |->
        feat_arb_record_i[pair].pulse.channel[CHAN_W-1:1] == (CHAN_W - 1)'(pair));
  end

  // ==========================================================================
  // Grants
  // ==========================================================================
  assert_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(slot_grant));

  assert_no_bubble :
  assert property (@(posedge clk_i) disable iff (!rst_ni) engine_free && |eligible |-> grant);

  assert_wait_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant |=> arb_regs_stat_o.grant && arb_regs_stat_o.wait_cycles == $past(
      grant_age
  ));

  // ==========================================================================
  // Turns of exactly T trees
  // ==========================================================================
  assert_first_is_tree_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arb_tree_issue_o.valid && arb_tree_issue_o.first |-> arb_tree_issue_o.tree == '0);

  assert_last_at_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arb_tree_issue_o.valid |->
      arb_tree_issue_o.last == (arb_tree_issue_o.tree == TREE_W'(trees - TREE_COUNT_W'(1))));

  assert_turn_continues :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arb_tree_issue_o.valid && !arb_tree_issue_o.last |=>
      arb_tree_issue_o.valid && !arb_tree_issue_o.first &&
      arb_tree_issue_o.tree == $past(
      arb_tree_issue_o.tree
  ) + TREE_W'(1) && $stable(
      arb_tree_issue_o.pulse
  ));

  assert_turn_starts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arb_tree_issue_o.valid && !arb_tree_issue_o.first |->
      $past(
      arb_tree_issue_o.valid
  ) && !$past(
      arb_tree_issue_o.last
  ));

  assert_issue_stat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arb_regs_stat_o.issue == arb_tree_issue_o.valid &&
    arb_regs_stat_o.grant == (arb_tree_issue_o.valid && arb_tree_issue_o.first));

endmodule

bind cm_arb cm_arb_checker #(
    .NUM_CHAN(NUM_CHAN)
) u_cm_arb_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .feat_arb_record_i(feat_arb_record_i),
    .tree_count       (regs_arb_global_i.tree_max),
    .arb_tree_issue_o (arb_tree_issue_o),
    .arb_regs_stat_o  (arb_regs_stat_o),
    .slot_load        (slot_load),
    .slot_grant       (slot_grant),
    .slot_valid_q     (slot_valid_q),
    .engine_free      (engine_free),
    .grant            (grant)
);
