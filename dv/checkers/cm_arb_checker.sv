// ============================================================================
// cm_arb_checker.sv : holding, grant and issue assertions for cm_arb
// ============================================================================

// The checker reads only the tree counts of the global configuration
/* verilator lint_off UNUSEDSIGNAL */
module cm_arb_checker
  import cm_pkg::*;
#(
    parameter int unsigned NUM_CHAN = NUM_CHANNELS,
    parameter int unsigned CHAN_W   = $clog2(NUM_CHAN)
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input feature_record_t [NUM_CHAN/2-1:0] feat_arb_record_i,
    input global_cfg_t                      regs_arb_global_i,
    input bank_state_t                      regs_arb_bank_i,
    input tree_issue_t                      arb_tree_issue_o,
    input engine_stat_t                     arb_regs_stat_o,
    input logic            [  NUM_CHAN-1:0] slot_load,
    input logic            [  NUM_CHAN-1:0] slot_grant,
    input logic            [  NUM_CHAN-1:0] slot_valid_q,
    input logic            [  NUM_CHAN-1:0] slot_bank_q,
    input logic                             engine_free,
    input logic                             grant
);

  localparam int unsigned AGE_W = 16;

  // ==========================================================================
  // Wait bound of the specification
  // ==========================================================================
  logic [TREE_COUNT_W-1:0] trees;
  logic [       AGE_W-1:0] wait_bound;
  logic [    NUM_CHAN-1:0] eligible;

  assign trees      = regs_arb_global_i.tree_max;
  assign wait_bound = AGE_W'(15 * trees) + ((trees > 2) ? AGE_W'(trees - 1) : AGE_W'(1));
  assign eligible   = slot_valid_q;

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
  // Bank of each held pulse, from the stamp rule
  // ==========================================================================
  // The held pulse is new when its stamp is at or after swap_stamp within
  // half a turn of the 13-bit stamp.
  function automatic logic rule_bank(logic [STAMP_W-1:0] stamp, bank_state_t state);
    automatic int distance = int'(stamp) - int'(state.swap_stamp);
    if (distance < 0) distance += 2 ** STAMP_W;
    return (state.draining && distance >= 2 ** (STAMP_W - 1)) ? !state.active : state.active;
  endfunction

  logic [NUM_CHAN-1:0] expected_bank_q;
  logic                granted_bank;

  always_ff @(posedge clk_i) begin
    for (int ch = 0; ch < NUM_CHAN; ch++) begin
      if (slot_load[ch]) begin
        expected_bank_q[ch] <= rule_bank(feat_arb_record_i[ch/2].pulse.stamp, regs_arb_bank_i);
      end
    end
  end

  always_comb begin
    granted_bank = 1'b0;
    for (int ch = 0; ch < NUM_CHAN; ch++) begin
      if (slot_grant[ch]) begin
        granted_bank = expected_bank_q[ch];
      end
    end
  end

  // ==========================================================================
  // Holding slots
  // ==========================================================================
  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_slot
    assert_slot_bank_rule :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_valid_q[ch] |-> slot_bank_q[ch] == expected_bank_q[ch]);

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
  // Held pulses
  // ==========================================================================
  // Every field of a held pulse, the crossing offset among them, is issued as
  // it was loaded. The channel comes from the grant.
  pulse_t [NUM_CHAN-1:0] held_pulse_q;
  pulse_t                granted_pulse;

  always_ff @(posedge clk_i) begin
    for (int ch = 0; ch < NUM_CHAN; ch++) begin
      if (slot_load[ch]) begin
        held_pulse_q[ch] <= feat_arb_record_i[ch/2].pulse;
      end
    end
  end

  always_comb begin
    granted_pulse = '0;
    for (int ch = 0; ch < NUM_CHAN; ch++) begin
      if (slot_grant[ch]) begin
        granted_pulse         = held_pulse_q[ch];
        granted_pulse.channel = CHANNEL_W'(ch);
      end
    end
  end

  assert_issue_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant |=> arb_tree_issue_o.pulse == $past(
      granted_pulse
  ));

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
  // Turns of exactly T_b trees of the pulse's bank
  // ==========================================================================
  logic [TREE_COUNT_W-1:0] issue_trees;
  logic [TREE_COUNT_W-1:0] turn_count_q;
  logic [TREE_COUNT_W-1:0] turn_count;

  assign issue_trees = regs_arb_global_i.tree_count[arb_tree_issue_o.bank];
  assign turn_count  = arb_tree_issue_o.first ? TREE_COUNT_W'(1) : turn_count_q + TREE_COUNT_W'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_count_q <= '0;
    end else if (arb_tree_issue_o.valid) begin
      turn_count_q <= turn_count;
    end
  end

  assert_bank_tree_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arb_tree_issue_o.valid |-> issue_trees != '0 && issue_trees <= trees);

  assert_issue_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant |=> arb_tree_issue_o.valid && arb_tree_issue_o.first &&
      arb_tree_issue_o.bank == $past(
      granted_bank
  ));

  assert_first_is_tree_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arb_tree_issue_o.valid && arb_tree_issue_o.first |-> arb_tree_issue_o.tree == '0);

  assert_last_at_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arb_tree_issue_o.valid |->
      arb_tree_issue_o.last == (arb_tree_issue_o.tree == TREE_W'(issue_trees - TREE_COUNT_W'(1))));

  assert_turn_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arb_tree_issue_o.valid && arb_tree_issue_o.last |-> turn_count == issue_trees);

  assert_turn_continues :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arb_tree_issue_o.valid && !arb_tree_issue_o.last |=>
      arb_tree_issue_o.valid && !arb_tree_issue_o.first &&
      arb_tree_issue_o.tree == $past(
      arb_tree_issue_o.tree
  ) + TREE_W'(1) && $stable(
      arb_tree_issue_o.pulse
  ) && $stable(
      arb_tree_issue_o.bank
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
/* verilator lint_on UNUSEDSIGNAL */

bind cm_arb cm_arb_checker #(
    .NUM_CHAN(NUM_CHAN)
) u_cm_arb_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .feat_arb_record_i(feat_arb_record_i),
    .regs_arb_global_i(regs_arb_global_i),
    .regs_arb_bank_i  (regs_arb_bank_i),
    .arb_tree_issue_o (arb_tree_issue_o),
    .arb_regs_stat_o  (arb_regs_stat_o),
    .slot_load        (slot_load),
    .slot_grant       (slot_grant),
    .slot_valid_q     (slot_valid_q),
    .slot_bank_q      (slot_bank_q),
    .engine_free      (engine_free),
    .grant            (grant)
);
