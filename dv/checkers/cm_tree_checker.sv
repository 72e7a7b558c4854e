// ============================================================================
// cm_tree_checker.sv : decision timing, order, class and score assertions for cm_tree
// ============================================================================

module cm_tree_checker
  import cm_pkg::*;
#(
    parameter int unsigned NUM_CHAN = NUM_CHANNELS
) (
    input logic                                                clk_i,
    input logic                                                rst_ni,
    input logic                                                issue_valid,
    input logic                                                issue_first,
    input logic                                                issue_last,
    input logic                                                issue_bank,
    input logic         [    CHANNEL_W-1:0]                    issue_channel,
    input logic         [        SEQ_W-1:0]                    issue_seq,
    input logic         [      STAMP_W-1:0]                    issue_stamp,
    input logic         [       TIME_W-1:0]                    issue_time,
    input logic         [ CFD_OFFSET_W-1:0]                    issue_cfd_offset,
    input logic         [     SAMPLE_W-1:0]                    issue_baseline,
    input logic         [       TREE_W-1:0]                    issue_tree,
    input base_scores_t [    NUM_BANKS-1:0]                    base_score,
    input logic         [    NUM_BANKS-1:0][MODEL_CLASS_W-1:0] class_last,
    input class_map_t   [    NUM_BANKS-1:0]                    class_map,
    input channel_cfg_t [     NUM_CHAN-1:0]                    channel_cfg,
    input logic                                                model_valid,
    input logic                                                model_ready,
    input logic         [     TREE_DEPTH:0]                    memory_engine_valid,
    input logic         [     TREE_DEPTH:0]                    memory_engine_bank,
    input logic         [     TREE_DEPTH:0][    NUM_BANKS-1:0] memory_model_enable,
    input logic                                                sum_valid,
    input logic                                                sum_first,
    input logic                                                sum_bank,
    input logic         [MODEL_CLASS_W-1:0]                    sum_class,
    input logic         [MODEL_CLASSES-1:0][      SCORE_W-1:0] scores,
    input logic                                                decision_valid,
    input logic                                                decision_bank,
    input logic         [    CHANNEL_W-1:0]                    decision_channel,
    input logic         [        SEQ_W-1:0]                    decision_seq,
    input logic         [      STAMP_W-1:0]                    decision_stamp,
    input logic         [       TIME_W-1:0]                    decision_time,
    input logic         [ CFD_OFFSET_W-1:0]                    decision_cfd_offset,
    input logic         [     SAMPLE_W-1:0]                    decision_baseline,
    input class_e                                              decision_class,
    input logic         [MODEL_CLASS_W-1:0]                    decision_model_class,
    input logic         [      SCORE_W-1:0]                    decision_score,
    input feature_t                                            decision_flags,
    input logic                                                busy
);

  typedef struct packed {
    logic                    bank;
    logic [CHANNEL_W-1:0]    channel;
    logic [SEQ_W-1:0]        seq;
    logic [STAMP_W-1:0]      stamp;
    logic [TIME_W-1:0]       time_stamp;
    logic [CFD_OFFSET_W-1:0] cfd_offset;
    logic [SAMPLE_W-1:0]     baseline;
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
          cfd_offset: issue_cfd_offset,
          baseline: issue_baseline
      };
  assign decision_tag = '{
          bank: decision_bank,
          channel: decision_channel,
          seq: decision_seq,
          stamp: decision_stamp,
          time_stamp: decision_time,
          cfd_offset: decision_cfd_offset,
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

  // Signed values of score and base score fields
  function automatic longint score_value(input logic [SCORE_W-1:0] value);
    return longint'($signed(value));
  endfunction

  function automatic longint base_value(input logic [BASE_SCORE_W-1:0] value);
    return longint'($signed(value));
  endfunction

  // ==========================================================================
  // Model class of each tree at the leaf sum
  // ==========================================================================
  // Tree t of a pulse adds its leaf to model class t mod n_b of its bank
  // (section 8.1). A tree reaches the leaf sum two edges before the decision
  // of a last tree is presented.
  localparam int unsigned SUM_AT = ENGINE_DEPTH - 3;

  logic        [ENGINE_DEPTH-1:0]             tree_valid_q;
  logic        [ENGINE_DEPTH-1:0]             tree_first_q;
  logic        [ENGINE_DEPTH-1:0]             tree_bank_q;
  logic        [ENGINE_DEPTH-1:0][TREE_W-1:0] tree_index_q;
  int unsigned                                sum_classes;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_valid_q <= '0;
    end else begin
      tree_valid_q <= {tree_valid_q[ENGINE_DEPTH-2:0], issue_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    tree_first_q <= {tree_first_q[ENGINE_DEPTH-2:0], issue_first};
    tree_bank_q  <= {tree_bank_q[ENGINE_DEPTH-2:0], issue_bank};
    tree_index_q <= {tree_index_q[ENGINE_DEPTH-2:0], issue_tree};
  end

  assign sum_classes = int'(class_last[tree_bank_q[SUM_AT]]) + 1;

  assert_sum_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sum_valid == tree_valid_q[SUM_AT]);

  assert_sum_tree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sum_valid |-> sum_first == tree_first_q[SUM_AT] && sum_bank == tree_bank_q[SUM_AT]);

  assert_sum_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sum_valid |-> int'(sum_class) == int'(tree_index_q[SUM_AT]) % sum_classes);

  // After the first tree of a pulse every class but 0 holds its base score
  logic                                       loaded_q;
  logic [MODEL_CLASSES-1:1][BASE_SCORE_W-1:0] loaded_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= 1'b0;
    end else begin
      loaded_q <= sum_valid && sum_first;
    end
  end

  always_ff @(posedge clk_i) begin
    loaded_base_q <= base_score[sum_bank][MODEL_CLASSES-1:1];
  end

  for (genvar k = 1; k < MODEL_CLASSES; k++) begin : g_base
    longint held;
    longint base;

    assign held = score_value(scores[k]);
    assign base = base_value(loaded_base_q[k]);

    assert_first_loads_base :
    assert property (@(posedge clk_i) disable iff (!rst_ni) loaded_q |-> held == base);
  end

  // ==========================================================================
  // Decision from the class scores
  // ==========================================================================
  // The scores, configuration and threshold seen by the decision stage, one
  // edge before the record is presented. The record must carry the margin m
  // and the winning model class of section 8.1, and the class from the rule
  // order and the class map, for every record.
  logic         [MODEL_CLASSES-1:0][      SCORE_W-1:0] seen_scores_q;
  logic         [    NUM_BANKS-1:0][MODEL_CLASS_W-1:0] seen_class_last_q;
  class_map_t   [    NUM_BANKS-1:0]                    seen_class_map_q;
  channel_cfg_t [     NUM_CHAN-1:0]                    seen_channel_q;

  always_ff @(posedge clk_i) begin
    seen_scores_q     <= scores;
    seen_class_last_q <= class_last;
    seen_class_map_q  <= class_map;
    seen_channel_q    <= channel_cfg;
  end

  int     decision_classes;
  longint decision_margin;
  longint expect_margin;
  int     expect_best;
  longint expect_threshold;
  int     expect_winner;
  class_e expect_class;

  always_comb begin
    longint best_score;
    decision_classes = int'(seen_class_last_q[decision_bank]) + 1;
    expect_best      = 1;
    best_score       = 0;
    for (int k = 1; k < MODEL_CLASSES; k++) begin
      if (k < decision_classes && (k == 1 || score_value(seen_scores_q[k]) > best_score)) begin
        expect_best = k;
        best_score  = score_value(seen_scores_q[k]);
      end
    end
    decision_margin = score_value(decision_score);
    expect_margin = score_value(seen_scores_q[0]) - best_score;
    expect_threshold =
        score_value(seen_channel_q[int'(decision_channel)%NUM_CHAN].score_threshold[decision_bank]);
    expect_winner = (expect_margin >= expect_threshold) ? 0 : expect_best;
    if (decision_flags[FLAG_SATURATED]) begin
      expect_class = CLASS_SATURATED;
    end else if (decision_flags[FLAG_PILEUP]) begin
      expect_class = CLASS_PILEUP;
    end else begin
      expect_class = seen_class_map_q[decision_bank][expect_winner];
    end
  end

  assert_margin_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decision_valid |-> expect_margin == longint'(SCORE_W'(expect_margin)));

  assert_decision_margin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decision_valid |-> decision_margin == expect_margin);

  assert_decision_model_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decision_valid |-> int'(decision_model_class) == expect_winner);

  assert_decision_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decision_valid |-> decision_class == expect_class);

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

bind cm_tree cm_tree_checker #(
    .NUM_CHAN(NUM_CHAN)
) u_cm_tree_checker (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .issue_valid         (arb_tree_issue_i.valid),
    .issue_first         (arb_tree_issue_i.first),
    .issue_last          (arb_tree_issue_i.last),
    .issue_bank          (arb_tree_issue_i.bank),
    .issue_channel       (arb_tree_issue_i.pulse.channel),
    .issue_seq           (arb_tree_issue_i.pulse.seq),
    .issue_stamp         (arb_tree_issue_i.pulse.stamp),
    .issue_time          (arb_tree_issue_i.pulse.time_stamp),
    .issue_cfd_offset    (arb_tree_issue_i.pulse.cfd_offset),
    .issue_baseline      (arb_tree_issue_i.pulse.baseline),
    .issue_tree          (arb_tree_issue_i.tree),
    .base_score          (regs_tree_global_i.base_score),
    .class_last          (regs_tree_global_i.class_last),
    .class_map           (regs_tree_global_i.class_map),
    .channel_cfg         (regs_tree_channel_i),
    .model_valid         (regs_tree_model_i.valid),
    .model_ready         (tree_regs_model_ready_o),
    .memory_engine_valid (level_valid),
    .memory_engine_bank  (level_bank),
    .memory_model_enable (memory_model_enable),
    .sum_valid           (leaf_valid_q),
    .sum_first           (leaf_context_q.first),
    .sum_bank            (leaf_context_q.bank),
    .sum_class           (tree_class),
    .scores              (score_q),
    .decision_valid      (tree_all_decision_o.valid),
    .decision_bank       (tree_all_decision_o.bank),
    .decision_channel    (tree_all_decision_o.pulse.channel),
    .decision_seq        (tree_all_decision_o.pulse.seq),
    .decision_stamp      (tree_all_decision_o.pulse.stamp),
    .decision_time       (tree_all_decision_o.pulse.time_stamp),
    .decision_cfd_offset (tree_all_decision_o.pulse.cfd_offset),
    .decision_baseline   (tree_all_decision_o.pulse.baseline),
    .decision_class      (tree_all_decision_o.class_id),
    .decision_model_class(tree_all_decision_o.model_class),
    .decision_score      (tree_all_decision_o.score),
    .decision_flags      (tree_all_decision_o.pulse.features[FEAT_FLAGS]),
    .busy                (tree_regs_busy_o)
);
