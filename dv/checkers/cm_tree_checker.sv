// ============================================================================
// cm_tree_checker.sv : decision timing and order assertions for cm_tree
// ============================================================================

module cm_tree_checker
  import cm_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                issue_valid,
    input logic                                issue_first,
    input logic                                issue_last,
    input logic                                issue_bank,
    input logic [CHANNEL_W-1:0]                issue_channel,
    input logic [    SEQ_W-1:0]                issue_seq,
    input logic [  STAMP_W-1:0]                issue_stamp,
    input logic [   TIME_W-1:0]                issue_time,
    input logic [ SAMPLE_W-1:0]                issue_baseline,
    input logic                                model_valid,
    input logic                                model_ready,
    input logic [ TREE_DEPTH:0]                memory_engine_valid,
    input logic [ TREE_DEPTH:0]                memory_engine_bank,
    input logic [ TREE_DEPTH:0][NUM_BANKS-1:0] memory_model_enable,
    input logic                                decision_valid,
    input logic                                decision_bank,
    input logic [CHANNEL_W-1:0]                decision_channel,
    input logic [    SEQ_W-1:0]                decision_seq,
    input logic [  STAMP_W-1:0]                decision_stamp,
    input logic [   TIME_W-1:0]                decision_time,
    input logic [ SAMPLE_W-1:0]                decision_baseline,
    input logic                                busy
);

  typedef struct packed {
    logic                 bank;
    logic [CHANNEL_W-1:0] channel;
    logic [SEQ_W-1:0]     seq;
    logic [STAMP_W-1:0]   stamp;
    logic [TIME_W-1:0]    time_stamp;
    logic [SAMPLE_W-1:0]  baseline;
  } tag_t;

  // ==========================================================================
  // Expected decisions, one per last tree, ENGINE_DEPTH edges later
  // ==========================================================================
  logic [ENGINE_DEPTH-1:0] expect_valid_q;
  tag_t [ENGINE_DEPTH-1:0] expect_tag_q;
  tag_t                    issue_tag;
  tag_t                    decision_tag;

  assign issue_tag = '{
          bank: issue_bank,
          channel: issue_channel,
          seq: issue_seq,
          stamp: issue_stamp,
          time_stamp: issue_time,
          baseline: issue_baseline
      };
  assign decision_tag = '{
          bank: decision_bank,
          channel: decision_channel,
          seq: decision_seq,
          stamp: decision_stamp,
          time_stamp: decision_time,
          baseline: decision_baseline
      };

  // ==========================================================================
  // Reset
  // ==========================================================================
  // The reset is sampled on the clock here to see that no decision is presented
  // while it is asserted. The first edge of a reset is skipped, since flops
  // reset by a low level at power-up settle only there.
  /* verilator lint_off SYNCASYNCNET */
  assert_no_decision_in_reset :
  assert property (@(posedge clk_i) disable iff (1'b0) !rst_ni ##1 !rst_ni |-> !decision_valid);
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_valid_q <= '0;
    end else begin
      expect_valid_q <= {expect_valid_q[ENGINE_DEPTH-2:0], issue_valid && issue_last};
    end
  end

  always_ff @(posedge clk_i) begin
    expect_tag_q <= {expect_tag_q[ENGINE_DEPTH-2:0], issue_tag};
  end

  assert_decision_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(decision_valid));

  assert_decision_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decision_valid == expect_valid_q[ENGINE_DEPTH-1]);

  assert_decision_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decision_valid |-> decision_tag == expect_tag_q[ENGINE_DEPTH-1]);

  assert_busy_with_trees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |expect_valid_q |-> busy);

  // ==========================================================================
  // Bank of a pulse
  // ==========================================================================
  logic pulse_bank_q;

  always_ff @(posedge clk_i) begin
    if (issue_valid && issue_first) begin
      pulse_bank_q <= issue_bank;
    end
  end

  assert_issue_bank_steady :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_valid && !issue_first |-> issue_bank == pulse_bank_q);

  // ==========================================================================
  // Model window
  // ==========================================================================
  // Memory TREE_DEPTH is the leaf pairs, read with the level-5 output
  logic [TREE_DEPTH:0][NUM_BANKS-1:0] memory_engine_read;

  always_comb begin
    for (int memory = 0; memory <= TREE_DEPTH; memory++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        memory_engine_read[memory][bank] = memory_engine_valid[memory] &&
                                           memory_engine_bank[memory] == 1'(bank);
      end
    end
  end

  assert_model_engine_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (memory_model_enable & memory_engine_read) == '0);

  assert_model_one_memory :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(memory_model_enable));

  assert_model_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) model_valid |-> ##3 model_ready);

endmodule

bind cm_tree cm_tree_checker u_cm_tree_checker (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .issue_valid        (arb_tree_issue_i.valid),
    .issue_first        (arb_tree_issue_i.first),
    .issue_last         (arb_tree_issue_i.last),
    .issue_bank         (arb_tree_issue_i.bank),
    .issue_channel      (arb_tree_issue_i.pulse.channel),
    .issue_seq          (arb_tree_issue_i.pulse.seq),
    .issue_stamp        (arb_tree_issue_i.pulse.stamp),
    .issue_time         (arb_tree_issue_i.pulse.time_stamp),
    .issue_baseline     (arb_tree_issue_i.pulse.baseline),
    .model_valid        (regs_tree_model_i.valid),
    .model_ready        (tree_regs_model_ready_o),
    .memory_engine_valid(level_valid),
    .memory_engine_bank (level_bank),
    .memory_model_enable(memory_model_enable),
    .decision_valid     (tree_all_decision_o.valid),
    .decision_bank      (tree_all_decision_o.bank),
    .decision_channel   (tree_all_decision_o.pulse.channel),
    .decision_seq       (tree_all_decision_o.pulse.seq),
    .decision_stamp     (tree_all_decision_o.pulse.stamp),
    .decision_time      (tree_all_decision_o.pulse.time_stamp),
    .decision_baseline  (tree_all_decision_o.pulse.baseline),
    .busy               (tree_regs_busy_o)
);
