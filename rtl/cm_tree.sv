// ============================================================================
// cm_tree.sv : tree engine, six levels, leaf sum and class
// ============================================================================

module cm_tree
  import cm_pkg::*;
#(
    parameter int unsigned NUM_CHAN = NUM_CHANNELS
) (
    input logic clk_i,
    input logic rst_ni,

    input tree_issue_t                  arb_tree_issue_i,
    input global_cfg_t                  regs_tree_global_i,
    input channel_cfg_t  [NUM_CHAN-1:0] regs_tree_channel_i,
    input model_access_t                regs_tree_model_i,

    output logic                       tree_regs_model_ready_o,
    output logic      [APB_DATA_W-1:0] tree_regs_model_rdata_o,
    output decision_t                  tree_all_decision_o,
    output logic                       tree_regs_busy_o
);

  localparam int unsigned CHAN_W = (NUM_CHAN > 1) ? $clog2(NUM_CHAN) : 1;
  localparam int unsigned PATH_W = TREE_DEPTH - 1;
  localparam int unsigned LEAF_ADDR_W = TREE_W + PATH_W;
  localparam int unsigned LEAF_DEPTH = MAX_TREES << PATH_W;
  localparam int unsigned MEMORY_W = 3;
  localparam int unsigned NODE_WORDS = (1 << TREE_DEPTH) - 1;

  // Window targets: one memory per level, then the leaf pairs
  localparam logic [MEMORY_W-1:0] MEMORY_LEAF = MEMORY_W'(TREE_DEPTH);
  localparam logic [MEMORY_W-1:0] MEMORY_NONE = MEMORY_W'(TREE_DEPTH + 1);

  // ==========================================================================
  // Model window
  // ==========================================================================
  logic [         6:0] word_plus_one;
  logic [MEMORY_W-1:0] request_memory;
  logic [  PATH_W-1:0] request_path;

  assign word_plus_one = regs_tree_model_i.word + 7'd1;

  // Node word h sits at level floor(log2(h + 1)), path h + 1 - 2^level
  always_comb begin
    request_memory = MEMORY_NONE;
    request_path   = '0;
    if (regs_tree_model_i.word < 7'(NODE_WORDS)) begin
      for (int level = 0; level < TREE_DEPTH; level++) begin
        if (word_plus_one[level]) begin
          request_memory = MEMORY_W'(level);
          request_path   = PATH_W'(word_plus_one & ((7'd1 << level) - 7'd1));
        end
      end
    end else if (regs_tree_model_i.word[6:PATH_W] == 2'b10) begin
      request_memory = MEMORY_LEAF;
      request_path   = regs_tree_model_i.word[PATH_W-1:0];
    end
  end

  logic                  model_valid_q;
  logic                  model_write_q;
  logic [  MEMORY_W-1:0] model_memory_q;
  logic                  model_bank_q;
  logic [    TREE_W-1:0] model_tree_q;
  logic [    PATH_W-1:0] model_path_q;
  logic [APB_DATA_W-1:0] model_wdata_q;
  logic                  model_read_valid_q;
  logic [  MEMORY_W-1:0] model_read_memory_q;
  logic                  model_read_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_valid_q      <= 1'b0;
      model_read_valid_q <= 1'b0;
    end else begin
      model_valid_q      <= regs_tree_model_i.valid;
      model_read_valid_q <= model_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (regs_tree_model_i.valid) begin
      model_write_q  <= regs_tree_model_i.write;
      model_memory_q <= request_memory;
      model_bank_q   <= regs_tree_model_i.bank;
      model_tree_q   <= regs_tree_model_i.tree;
      model_path_q   <= request_path;
      model_wdata_q  <= regs_tree_model_i.data;
    end
  end

  always_ff @(posedge clk_i) begin
    if (model_valid_q) begin
      model_read_memory_q <= model_memory_q;
      model_read_bank_q   <= model_bank_q;
    end
  end

  // ==========================================================================
  // Issue register, stage a of level 0
  // ==========================================================================
  // Only the features and the tree travel down the levels. The rest of the
  // pulse is needed only at the decision and waits in the record memory.
  typedef struct packed {
    logic              first;
    logic              last;
    logic              bank;
    logic [TREE_W-1:0] tree;
    feature_vec_t      features;
  } issue_context_t;

  logic           issue_valid_q;
  issue_context_t issue_context_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
    end else begin
      issue_valid_q <= arb_tree_issue_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    issue_context_q <= '{
        first: arb_tree_issue_i.first,
        last: arb_tree_issue_i.last,
        bank: arb_tree_issue_i.bank,
        tree: arb_tree_issue_i.tree,
        features: arb_tree_issue_i.pulse.features
    };
  end

  // ==========================================================================
  // Levels
  // ==========================================================================
  logic         [  TREE_DEPTH:0]                             level_valid;
  logic         [  TREE_DEPTH:0]                             level_first;
  logic         [  TREE_DEPTH:0]                             level_last;
  logic         [  TREE_DEPTH:0]                             level_bank;
  logic         [  TREE_DEPTH:0][    TREE_W-1:0]             level_tree;
  logic         [  TREE_DEPTH:0][TREE_DEPTH-1:0]             level_path;
  feature_vec_t [  TREE_DEPTH:0]                             level_features;
  logic         [TREE_DEPTH-1:0]                             level_busy;
  logic         [TREE_DEPTH-1:0][ NUM_BANKS-1:0][NODE_W-1:0] level_rdata;
  logic         [  TREE_DEPTH:0][ NUM_BANKS-1:0]             memory_model_enable;

  assign level_valid[0]    = issue_valid_q;
  assign level_first[0]    = issue_context_q.first;
  assign level_last[0]     = issue_context_q.last;
  assign level_bank[0]     = issue_context_q.bank;
  assign level_tree[0]     = issue_context_q.tree;
  assign level_path[0]     = '0;
  assign level_features[0] = issue_context_q.features;

  // Window enables per memory and bank, where memory TREE_DEPTH is the leaf
  // pairs
  for (genvar memory = 0; memory <= TREE_DEPTH; memory++) begin : g_model_enable
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      assign memory_model_enable[memory][bank] = model_valid_q &&
                                                 model_memory_q == MEMORY_W'(memory) &&
                                                 model_bank_q == 1'(bank);
    end
  end

  for (genvar level = 0; level < TREE_DEPTH; level++) begin : g_level
    logic [TREE_W+level-1:0] model_addr;

    if (level == 0) begin : g_root
      assign model_addr = model_tree_q;
    end else begin : g_node
      assign model_addr = {model_tree_q, model_path_q[level-1:0]};
    end

    cm_tree_level #(
        .LEVEL(level)
    ) u_level (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .stage_a_valid_i   (level_valid[level]),
        .stage_a_first_i   (level_first[level]),
        .stage_a_last_i    (level_last[level]),
        .stage_a_bank_i    (level_bank[level]),
        .stage_a_tree_i    (level_tree[level]),
        .stage_a_path_i    (level_path[level]),
        .stage_a_features_i(level_features[level]),
        .stage_d_valid_o   (level_valid[level+1]),
        .stage_d_first_o   (level_first[level+1]),
        .stage_d_last_o    (level_last[level+1]),
        .stage_d_bank_o    (level_bank[level+1]),
        .stage_d_tree_o    (level_tree[level+1]),
        .stage_d_path_o    (level_path[level+1]),
        .stage_d_features_o(level_features[level+1]),
        .level_busy_o      (level_busy[level]),
        .model_enable_i    (memory_model_enable[level]),
        .model_write_i     (model_write_q),
        .model_addr_i      (model_addr),
        .model_wdata_i     (model_wdata_q[NODE_W-1:0]),
        .model_rdata_o     (level_rdata[level])
    );
  end

  // ==========================================================================
  // Leaf pairs, read after level 5
  // ==========================================================================
  // The pair is read with the level-5 output, where the path above the last
  // branch bit is the pair address, so the pair needs no delay registers.
  logic [LEAF_ADDR_W-1:0]                  leaf_engine_addr;
  logic [LEAF_ADDR_W-1:0]                  leaf_model_addr;
  logic [  NUM_BANKS-1:0][LEAF_PAIR_W-1:0] bank_leaf_pair;

  assign leaf_engine_addr = {level_tree[TREE_DEPTH], level_path[TREE_DEPTH][TREE_DEPTH-1:1]};
  assign leaf_model_addr  = {model_tree_q, model_path_q};

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_leaf_bank
    logic leaf_read;
    logic leaf_model_enable;

    assign leaf_read         = level_valid[TREE_DEPTH] && level_bank[TREE_DEPTH] == 1'(bank);
    assign leaf_model_enable = memory_model_enable[TREE_DEPTH][bank];

    cm_ram_1rw #(
        .DEPTH(LEAF_DEPTH),
        .WIDTH(LEAF_PAIR_W)
    ) u_leaves (
        .clk_i   (clk_i),
        .enable_i(leaf_model_enable || leaf_read),
        .write_i (leaf_model_enable && model_write_q),
        .addr_i  (leaf_model_enable ? leaf_model_addr : leaf_engine_addr),
        .wdata_i (model_wdata_q[LEAF_PAIR_W-1:0]),
        .rdata_o (bank_leaf_pair[bank])
    );
  end

  typedef struct packed {
    logic         first;
    logic         last;
    logic         bank;
    logic         branch;
    feature_vec_t features;
  } leaf_context_t;

  logic          leaf_valid_q;
  leaf_context_t leaf_context_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaf_valid_q <= 1'b0;
    end else begin
      leaf_valid_q <= level_valid[TREE_DEPTH];
    end
  end

  always_ff @(posedge clk_i) begin
    leaf_context_q <= '{
        first: level_first[TREE_DEPTH],
        last: level_last[TREE_DEPTH],
        bank: level_bank[TREE_DEPTH],
        branch: level_path[TREE_DEPTH][0],
        features: level_features[TREE_DEPTH]
    };
  end

  // ==========================================================================
  // Model read data
  // ==========================================================================
  logic                  model_ready_q;
  logic [APB_DATA_W-1:0] model_rdata;
  logic [APB_DATA_W-1:0] model_rdata_q;

  always_comb begin
    model_rdata = '0;
    if (model_read_memory_q == MEMORY_LEAF) begin
      model_rdata = APB_DATA_W'(bank_leaf_pair[model_read_bank_q]);
    end else if (model_read_memory_q < MEMORY_LEAF) begin
      model_rdata = APB_DATA_W'(level_rdata[model_read_memory_q][model_read_bank_q]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_ready_q <= 1'b0;
    end else begin
      model_ready_q <= model_read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (model_read_valid_q) begin
      model_rdata_q <= model_rdata;
    end
  end

  assign tree_regs_model_ready_o = model_ready_q;
  assign tree_regs_model_rdata_o = model_rdata_q;

  // ==========================================================================
  // Leaf sum
  // ==========================================================================
  // One accumulator per model class and one adder. The first tree of a pulse
  // loads every accumulator with its bank's base score and adds its leaf to
  // class 0. Tree t adds to class t mod n_b, counted here by a wrap counter:
  // the first tree is class 0, and each later tree takes the class after the
  // one before, back to 0 after class_last of the bank.
  typedef struct packed {
    logic         last;
    logic         bank;
    feature_vec_t features;
  } sum_context_t;

  typedef logic signed [SCORE_W-1:0] score_t;

  logic         [  LEAF_PAIR_W-1:0] leaf_pair;
  logic signed  [       LEAF_W-1:0] leaf;
  base_scores_t                     sum_base_scores;
  logic         [MODEL_CLASS_W-1:0] sum_class_last;
  logic         [MODEL_CLASS_W-1:0] tree_class;
  logic         [MODEL_CLASS_W-1:0] class_next_q;
  score_t       [MODEL_CLASSES-1:0] base_start;
  score_t                           score_start;
  score_t                           score_next;
  logic                             sum_valid_q;
  sum_context_t                     sum_context_q;
  score_t       [MODEL_CLASSES-1:0] score_d;
  score_t       [MODEL_CLASSES-1:0] score_q;

  assign leaf_pair = bank_leaf_pair[leaf_context_q.bank];
  assign leaf = leaf_context_q.branch ? leaf_pair[LEAF_PAIR_W-1:LEAF_W] : leaf_pair[LEAF_W-1:0];
  assign sum_base_scores = regs_tree_global_i.base_score[leaf_context_q.bank];
  assign sum_class_last = regs_tree_global_i.class_last[leaf_context_q.bank];
  assign tree_class = leaf_context_q.first ? '0 : class_next_q;

  // The accumulator mux: the class's running score, or the base score of
  // class 0 for the first tree
  assign score_start = leaf_context_q.first ? base_start[0] : score_q[class_next_q];
  assign score_next = score_start + SCORE_W'(leaf);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= leaf_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    sum_context_q <= '{
        last: leaf_context_q.last,
        bank: leaf_context_q.bank,
        features: leaf_context_q.features
    };
  end

  always_ff @(posedge clk_i) begin
    if (leaf_valid_q) begin
      class_next_q <= (tree_class == sum_class_last) ? '0 : tree_class + MODEL_CLASS_W'(1);
    end
  end

  // The sum goes to the tree's class. The others keep their score, or take
  // their base score at the first tree, so the late sum passes one mux.
  for (genvar k = 0; k < MODEL_CLASSES; k++) begin : g_score
    logic   write_sum;
    score_t score_hold;

    assign base_start[k] = SCORE_W'($signed(sum_base_scores[k]));
    assign write_sum = leaf_valid_q && tree_class == MODEL_CLASS_W'(k);
    assign score_hold = (leaf_valid_q && leaf_context_q.first) ? base_start[k] : score_q[k];
    assign score_d[k] = write_sum ? score_next : score_hold;
  end

  always_ff @(posedge clk_i) begin
    score_q <= score_d;
  end

  // ==========================================================================
  // Record memory
  // ==========================================================================
  // The last tree of a pulse writes the rest of its context straight from the
  // issue port, and the same slot is read RECORD_DELAY edges later, one edge
  // before the decision. The write slot advances at every edge, so a slot is
  // rewritten only after RECORD_DEPTH edges.
  typedef struct packed {
    logic [CHANNEL_W-1:0]           channel;
    logic [STAMP_W-1:0]             stamp;
    logic [TIME_W-1:0]              time_stamp;
    logic signed [CFD_OFFSET_W-1:0] cfd_offset;
    logic [SAMPLE_W-1:0]            baseline;
    logic [SEQ_W-1:0]               seq;
  } record_t;

  localparam int unsigned RECORD_W = $bits(record_t);
  localparam int unsigned RECORD_DEPTH = 32;
  localparam int unsigned RECORD_ADDR_W = $clog2(RECORD_DEPTH);
  localparam int unsigned RECORD_DELAY = ENGINE_DEPTH - 2;

  if (RECORD_DELAY >= RECORD_DEPTH) begin : g_record_depth_error
    $error("cm_tree: record delay %0d needs more than %0d slots", RECORD_DELAY, RECORD_DEPTH);
  end

  logic                        record_write;
  record_t                     record_wdata;
  logic    [RECORD_ADDR_W-1:0] record_waddr_q;
  logic    [RECORD_ADDR_W-1:0] record_raddr;
  logic                        record_read;
  record_t                     record;

  assign record_write = arb_tree_issue_i.valid && arb_tree_issue_i.last;
  assign record_wdata = '{
          channel: arb_tree_issue_i.pulse.channel,
          stamp: arb_tree_issue_i.pulse.stamp,
          time_stamp: arb_tree_issue_i.pulse.time_stamp,
          cfd_offset: arb_tree_issue_i.pulse.cfd_offset,
          baseline: arb_tree_issue_i.pulse.baseline,
          seq: arb_tree_issue_i.pulse.seq
      };
  assign record_raddr = record_waddr_q - RECORD_ADDR_W'(RECORD_DELAY);
  assign record_read = leaf_valid_q && leaf_context_q.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_waddr_q <= '0;
    end else begin
      record_waddr_q <= record_waddr_q + RECORD_ADDR_W'(1);
    end
  end

  cm_ram_1r1w #(
      .DEPTH(RECORD_DEPTH),
      .WIDTH(RECORD_W)
  ) u_records (
      .clk_i  (clk_i),
      .read_i (record_read),
      .raddr_i(record_raddr),
      .rdata_o(record),
      .write_i(record_write),
      .waddr_i(record_waddr_q),
      .wdata_i(record_wdata)
  );

  // ==========================================================================
  // Class decision
  // ==========================================================================
  // Model class 0 wins when m = s_0 - max(s_1..s_(n-1)) is at least the
  // threshold, that is when s_0 - s_k - thr >= 0 for every active k (s_0 -
  // thr >= 0 for n_b = 1, where s_1 stands in as 0). Each test is a 3:2 row
  // and the sign of a 26-bit sum, made beside the differences d_k = s_0 - s_k
  // and the compares of s_1..s_3 that pick the best other class.
  localparam int unsigned TEST_W = SCORE_W + 2;

  typedef logic signed [TEST_W-1:0] test_t;

  logic                           decide;
  logic       [MODEL_CLASS_W-1:0] class_last;
  class_map_t                     class_map;
  score_t                         score_threshold;
  test_t                          first_wide;
  test_t                          threshold_wide;
  score_t     [MODEL_CLASSES-1:1] score_other;
  logic       [MODEL_CLASSES-1:1] class_active;
  logic       [MODEL_CLASSES-1:1] beats_other;
  score_t     [MODEL_CLASSES-1:1] difference;
  logic                           one_over_two;
  logic                           one_over_three;
  logic                           two_over_three;
  logic       [MODEL_CLASS_W-1:0] best;
  logic                           first_wins;
  logic       [MODEL_CLASS_W-1:0] winner;
  score_t                         margin;
  feature_t                       flags;
  class_e                         class_id;

  assign decide = sum_valid_q && sum_context_q.last;
  assign class_last = regs_tree_global_i.class_last[sum_context_q.bank];
  assign class_map = regs_tree_global_i.class_map[sum_context_q.bank];
  assign score_threshold = $signed(
      regs_tree_channel_i[CHAN_W'(record.channel)].score_threshold[sum_context_q.bank]
  );

  // s_1 is taken as 0 for n_b = 1, so test 1 is s_0 - thr and d_1 is s_0
  assign score_other = {score_q[3], score_q[2], (class_last == '0) ? score_t'(0) : score_q[1]};
  assign class_active = {class_last == 2'd3, class_last >= 2'd2, 1'b1};

  // Operands sign-extended to the test width
  assign first_wide = {{2{score_q[0][SCORE_W-1]}}, score_q[0]};
  assign threshold_wide = {{2{score_threshold[SCORE_W-1]}}, score_threshold};

  for (genvar k = 1; k < MODEL_CLASSES; k++) begin : g_test
    test_t other_wide;
    test_t test;

    assign other_wide = {{2{score_other[k][SCORE_W-1]}}, score_other[k]};
    assign test = first_wide - other_wide - threshold_wide;
    assign beats_other[k] = !test[TEST_W-1] || !class_active[k];
    assign difference[k] = score_q[0] - score_other[k];
  end

  // Best other class: the largest s_k of k = 1..max(n_b, 2) - 1, the lowest
  // k on a tie
  assign one_over_two   = $signed(score_q[1]) >= $signed(score_q[2]);
  assign one_over_three = $signed(score_q[1]) >= $signed(score_q[3]);
  assign two_over_three = $signed(score_q[2]) >= $signed(score_q[3]);

  always_comb begin
    best = MODEL_CLASS_W'(1);
    if (class_last == 2'd2) begin
      best = one_over_two ? MODEL_CLASS_W'(1) : MODEL_CLASS_W'(2);
    end else if (class_last == 2'd3) begin
      if (one_over_two && one_over_three) begin
        best = MODEL_CLASS_W'(1);
      end else if (two_over_three) begin
        best = MODEL_CLASS_W'(2);
      end else begin
        best = MODEL_CLASS_W'(3);
      end
    end
  end

  assign first_wins = &beats_other;
  assign winner = first_wins ? '0 : best;

  always_comb begin
    case (best)
      2'd2:    margin = difference[2];
      2'd3:    margin = difference[3];
      default: margin = difference[1];
    endcase
  end

  assign flags = sum_context_q.features[FEAT_FLAGS];

  always_comb begin
    if (flags[FLAG_SATURATED]) begin
      class_id = CLASS_SATURATED;
    end else if (flags[FLAG_PILEUP]) begin
      class_id = CLASS_PILEUP;
    end else begin
      class_id = class_map[winner];
    end
  end

  logic      decision_valid_q;
  decision_t decision_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_valid_q <= 1'b0;
    end else begin
      decision_valid_q <= decide;
    end
  end

  always_ff @(posedge clk_i) begin
    if (decide) begin
      decision_q <= '{
          valid: 1'b1,
          class_id: class_id,
          model_class: winner,
          bank: sum_context_q.bank,
          score: margin,
          pulse: '{
              channel: record.channel,
              features: sum_context_q.features,
              stamp: record.stamp,
              time_stamp: record.time_stamp,
              cfd_offset: record.cfd_offset,
              baseline: record.baseline,
              seq: record.seq
          }
      };
    end
  end

  always_comb begin
    tree_all_decision_o       = decision_q;
    tree_all_decision_o.valid = decision_valid_q;
  end

  assign tree_regs_busy_o = issue_valid_q || |level_busy || leaf_valid_q || decide ||
                            decision_valid_q;

  // ==========================================================================
  // Fields not used here
  // ==========================================================================
  logic unused_inputs;
  assign unused_inputs = ^{regs_tree_channel_i, regs_tree_global_i, decision_q.valid};

endmodule
