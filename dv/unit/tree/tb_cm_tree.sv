// ============================================================================
// tb_cm_tree.sv : tree engine unit test against the model
// ============================================================================

module tb_cm_tree;

  import cm_pkg::*;

  // ==========================================================================
  // Reference model
  // ==========================================================================
  import "DPI-C" function void cm_model_reset();
  import "DPI-C" function int cm_model_apb_write(
    input int          addr,
    input int unsigned data,
    input int          strb,
    input longint      at_edge,
    input int          idle
  );
  import "DPI-C" function int cm_model_eval(
    input  int features[NUM_FEATURES],
    input  int ch,
    output int score
  );
  import "DPI-C" function void cm_model_ratio_log(input string path);

  localparam int unsigned NUM_CHAN = NUM_CHANNELS;
  localparam int unsigned NODES = 63;
  localparam int unsigned LEAF_PAIRS = 32;
  localparam int unsigned LEAF_WORD = 64;
  localparam int unsigned ACCESS_TIMEOUT = 200;
  localparam int unsigned DRAIN_CYCLES = 80;
  localparam int FEATURE_MIN = -(1 <<< (FEATURE_W - 1));
  localparam int FEATURE_MAX = (1 <<< (FEATURE_W - 1)) - 1;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                           clk;
  logic                           rst_n;
  tree_issue_t                    issue;
  global_cfg_t                    global_cfg;
  channel_cfg_t  [  NUM_CHAN-1:0] channel_cfg;
  model_access_t                  model_access;
  logic                           model_ready;
  logic          [APB_DATA_W-1:0] model_rdata;
  decision_t                      decision;
  logic                           busy;

  cm_tree #(
      .NUM_CHAN(NUM_CHAN)
  ) u_dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .arb_tree_issue_i       (issue),
      .regs_tree_global_i     (global_cfg),
      .regs_tree_channel_i    (channel_cfg),
      .regs_tree_model_i      (model_access),
      .tree_regs_model_ready_o(model_ready),
      .tree_regs_model_rdata_o(model_rdata),
      .tree_all_decision_o    (decision),
      .tree_regs_busy_o       (busy)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Edge count and checks
  // ==========================================================================
  longint      edge_count;
  int unsigned errors;
  string       out_dir;
  string       ratio_log;

  always @(posedge clk) begin
    edge_count <= edge_count + 1;
  end

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      if (errors <= 20) begin
        $display("TEST FAILED at edge %0d: %s", edge_count, message);
      end
    end
  endtask

  // ==========================================================================
  // Model window
  // ==========================================================================
  logic [     NODE_W-1:0] node_image[MAX_TREES][     NODES];
  logic [LEAF_PAIR_W-1:0] leaf_image[MAX_TREES][LEAF_PAIRS];

  task automatic model_access_once(input bit write, input int tree, input int word,
                                   input logic [APB_DATA_W-1:0] data,
                                   output logic [APB_DATA_W-1:0] rdata);
    int unsigned waited;
    @(posedge clk);
    model_access.valid <= 1'b1;
    model_access.write <= write;
    model_access.tree  <= TREE_W'(tree);
    model_access.word  <= 7'(word);
    model_access.data  <= data;
    @(posedge clk);
    model_access.valid <= 1'b0;
    waited = 0;
    while (!model_ready && waited < ACCESS_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    check(model_ready, $sformatf("no model_ready for tree %0d word %0d", tree, word));
    rdata = model_rdata;
  endtask

  function automatic int window_address(input int tree, input int word);
    if (word < LEAF_WORD) begin
      return 'h8000 + 'h200 * tree + 4 * word;
    end
    return 'h8000 + 'h200 * tree + 'h100 + 4 * (word - LEAF_WORD);
  endfunction

  task automatic model_write(input int tree, input int word, input logic [APB_DATA_W-1:0] data);
    logic [APB_DATA_W-1:0] unused;
    model_access_once(1'b1, tree, word, data, unused);
    check(cm_model_apb_write(window_address(tree, word), data, 'hF, edge_count, 1) == 0, $sformatf(
          "model refused window write tree %0d word %0d", tree, word));
  endtask

  task automatic register_write(input int addr, input logic [APB_DATA_W-1:0] data);
    check(cm_model_apb_write(addr, data, 'hF, edge_count, 1) == 0, $sformatf(
          "model refused write of %08h to %04h", data, addr));
  endtask

  // Writes every word of trees 0..count-1, then reads back a sample of them
  task automatic load_model(input int count);
    logic        [APB_DATA_W-1:0] rdata;
    int unsigned                  reads;
    for (int t = 0; t < count; t++) begin
      for (int h = 0; h < NODES; h++) begin
        model_write(t, h, APB_DATA_W'(node_image[t][h]));
      end
      for (int p = 0; p < LEAF_PAIRS; p++) begin
        model_write(t, LEAF_WORD + p, leaf_image[t][p]);
      end
    end

    reads = 0;
    for (int t = 0; t < count; t++) begin
      for (int word = 0; word < LEAF_WORD + LEAF_PAIRS; word++) begin
        if (word == NODES || (word >= NODES && word < LEAF_WORD)) begin
          continue;
        end
        if (t != 0 && t != count - 1 && $urandom_range(7) != 0) begin
          continue;
        end
        model_access_once(1'b0, t, word, '0, rdata);
        reads++;
        if (word < LEAF_WORD) begin
          check(rdata[NODE_W-1:0] == node_image[t][word], $sformatf(
                "tree %0d node %0d read %07h, wrote %07h",
                t,
                word,
                rdata[NODE_W-1:0],
                node_image[t][word]
                ));
        end else begin
          check(rdata == leaf_image[t][word-LEAF_WORD], $sformatf(
                "tree %0d leaf pair %0d read %08h, wrote %08h",
                t,
                word - LEAF_WORD,
                rdata,
                leaf_image[t][word-LEAF_WORD]
                ));
        end
      end
    end
    check(reads > 0, "no model word read back");
  endtask

  // ==========================================================================
  // Model contents
  // ==========================================================================
  function automatic logic [FEATURE_IDX_W-1:0] random_index();
    return FEATURE_IDX_W'($urandom_range(NUM_FEATURES - 1));
  endfunction

  function automatic int random_feature();
    case ($urandom_range(
        9
    ))
      0: return FEATURE_MIN;
      1: return FEATURE_MAX;
      2: return $urandom_range(64) - 32;
      3: return int'($urandom_range(2000)) - 1000;
      default: return int'($urandom_range(FEATURE_MAX)) - int'($urandom_range(FEATURE_MAX));
    endcase
  endfunction

  function automatic logic [RATIO_C_W-1:0] random_constant();
    case ($urandom_range(
        5
    ))
      0: return '0;
      1: return '1;
      default: return RATIO_C_W'($urandom());
    endcase
  endfunction

  function automatic logic [NODE_W-1:0] random_node();
    node_t node;
    node = '0;
    if ($urandom_range(1) != 0) begin
      node.ratio.ratio     = 1'b1;
      node.ratio.feature_i = random_index();
      node.ratio.feature_j = random_index();
      node.ratio.shift     = RATIO_K_W'($urandom());
      node.ratio.constant  = random_constant();
      node.ratio.reserved  = '0;
    end else begin
      node.threshold.ratio     = 1'b0;
      node.threshold.feature_i = random_index();
      node.threshold.threshold = THRESHOLD_W'(random_feature());
    end
    return node;
  endfunction

  task automatic fill_random(input int count);
    for (int t = 0; t < count; t++) begin
      for (int h = 0; h < NODES; h++) begin
        node_image[t][h] = random_node();
      end
      for (int p = 0; p < LEAF_PAIRS; p++) begin
        leaf_image[t][p] = $urandom();
      end
    end
  endtask

  // Every node the same ratio node, so its branch picks the leaf of every level
  task automatic fill_single_ratio(input int count, input int shift, input int constant);
    node_t node;
    node                 = '0;
    node.ratio.ratio     = 1'b1;
    node.ratio.feature_i = FEATURE_IDX_W'(0);
    node.ratio.feature_j = FEATURE_IDX_W'(1);
    node.ratio.shift     = RATIO_K_W'(shift);
    node.ratio.constant  = RATIO_C_W'(constant);
    for (int t = 0; t < count; t++) begin
      for (int h = 0; h < NODES; h++) begin
        node_image[t][h] = node;
      end
      for (int p = 0; p < LEAF_PAIRS; p++) begin
        leaf_image[t][p] = {16'sd1000, -16'sd1000};
      end
    end
  endtask

  // ==========================================================================
  // Configuration
  // ==========================================================================
  int tree_count;

  task automatic configure(input int trees, input int base, input bit random_thresholds);
    tree_count = trees;
    global_cfg.tree_max = TREE_COUNT_W'(trees);
    global_cfg.tree_count[0] = TREE_COUNT_W'(trees);
    global_cfg.base_score[0] = BASE_SCORE_W'(base);
    register_write('h18, trees);
    register_write('h1C, base & 'hFFFF);
    for (int c = 0; c < NUM_CHAN; c++) begin
      int threshold;
      threshold = random_thresholds ? int'($urandom_range(400000)) - 200000 : 0;
      channel_cfg[c].score_threshold[0] = SCORE_W'(threshold);
      register_write('h400 + 'h40 * c + 'h28, threshold & 'hFFFFFF);
    end
  endtask

  // ==========================================================================
  // Issue and scoreboard
  // ==========================================================================
  typedef struct {
    longint due;
    int     class_id;
    int     score;
    pulse_t pulse;
  } expect_t;

  expect_t     expected        [          $];
  longint      last_issue_edge;
  int unsigned decisions;
  int unsigned class_seen      [NUM_CLASSES];

  function automatic pulse_t random_pulse(input int channel);
    pulse_t pulse;
    pulse.channel = CHANNEL_W'(channel);
    for (int f = 0; f < NUM_FEATURES - 1; f++) begin
      pulse.features[f] = FEATURE_W'(random_feature());
    end
    pulse.features[FEAT_FLAGS] = '0;
    case ($urandom_range(
        15
    ))
      0: pulse.features[FEAT_FLAGS][FLAG_SATURATED] = 1'b1;
      1: pulse.features[FEAT_FLAGS][FLAG_PILEUP] = 1'b1;
      2: pulse.features[FEAT_FLAGS] = FEATURE_W'($urandom_range(31));
      default: ;
    endcase
    pulse.stamp      = STAMP_W'($urandom());
    pulse.time_stamp = TIME_W'({$urandom(), $urandom()});
    pulse.baseline   = SAMPLE_W'($urandom());
    pulse.seq        = SEQ_W'($urandom());
    return pulse;
  endfunction

  // Issues trees 0..T-1 on consecutive edges, starting at the next edge
  task automatic issue_pulse(input pulse_t pulse);
    expect_t entry;
    int      features[NUM_FEATURES];
    int      score;
    for (int f = 0; f < NUM_FEATURES; f++) begin
      features[f] = int'(pulse.features[f]);
    end
    entry.class_id = cm_model_eval(features, int'(pulse.channel), score);
    entry.score    = score;
    entry.pulse    = pulse;
    for (int t = 0; t < tree_count; t++) begin
      @(posedge clk);
      issue.valid <= 1'b1;
      issue.first <= (t == 0);
      issue.last  <= (t == tree_count - 1);
      issue.tree  <= TREE_W'(t);
      issue.pulse <= pulse;
      last_issue_edge = edge_count;
    end
    entry.due = last_issue_edge + longint'(ENGINE_DEPTH) + 1;
    expected.push_back(entry);
  endtask

  task automatic idle_cycles(input int count);
    for (int i = 0; i < count; i++) begin
      @(posedge clk);
      issue <= '0;
    end
  endtask

  task automatic drain();
    idle_cycles(DRAIN_CYCLES);
    check(expected.size() == 0, $sformatf("%0d decisions never presented", expected.size()));
    expected.delete();
    check(!busy, "busy still set after the pipeline drained");
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (decision.valid) begin
        decisions++;
        if (expected.size() == 0) begin
          check(1'b0, $sformatf("extra decision on channel %0d", decision.pulse.channel));
        end else begin
          expect_t entry;
          entry = expected.pop_front();
          check(edge_count == entry.due, $sformatf(
                "decision at edge %0d, expected at %0d", edge_count, entry.due));
          check(int'(decision.class_id) == entry.class_id, $sformatf(
                "channel %0d class %0d, expected %0d",
                entry.pulse.channel,
                decision.class_id,
                entry.class_id
                ));
          check(int'(decision.score) == entry.score, $sformatf(
                "channel %0d score %0d, expected %0d",
                entry.pulse.channel,
                decision.score,
                entry.score
                ));
          check(decision.pulse == entry.pulse, $sformatf(
                "pulse context changed: %h, expected %h", decision.pulse, entry.pulse));
          class_seen[entry.class_id]++;
        end
      end
      while (expected.size() > 0 && expected[0].due < edge_count) begin
        check(1'b0, $sformatf("decision due at edge %0d missing", expected[0].due));
        void'(expected.pop_front());
      end

      // Busy while a tree is in flight
      if (last_issue_edge >= 0 && edge_count >= last_issue_edge + 2 &&
          edge_count <= last_issue_edge + longint'(ENGINE_DEPTH) - 2) begin
        check(busy, "busy low with a tree in the pipeline");
      end
    end
  end

  // ==========================================================================
  // Traffic
  // ==========================================================================
  // Back-to-back pulses, each on a channel other than the one before
  task automatic back_to_back(input int count);
    int channel;
    channel = $urandom_range(NUM_CHAN - 1);
    for (int i = 0; i < count; i++) begin
      channel = (channel + 1 + $urandom_range(NUM_CHAN - 2)) % NUM_CHAN;
      issue_pulse(random_pulse(channel));
    end
  endtask

  task automatic random_gaps(input int count);
    for (int i = 0; i < count; i++) begin
      if ($urandom_range(2) != 0) begin
        idle_cycles($urandom_range(40, 1));
      end
      issue_pulse(random_pulse($urandom_range(NUM_CHAN - 1)));
    end
  endtask

  task automatic random_phase(input int trees);
    int pulses;
    configure(trees, int'($urandom_range(2000)) - 1000, 1'b1);
    pulses = (trees >= 32) ? 60 : 1200 / trees;
    back_to_back(pulses);
    random_gaps(pulses);
    back_to_back(pulses / 2);
    drain();
  endtask

  // Finding 1 operands, checked against the exact product as well as the model
  task automatic extreme_case(input int fi, input int shift, input int fj, input int constant);
    pulse_t pulse;
    longint left;
    longint right;
    bit     branch;
    int     features [NUM_FEATURES];
    int     score;
    int     class_id;

    left   = longint'(fi) <<< shift;
    right  = longint'(fj) * longint'(constant);
    branch = (left >= right);

    fill_single_ratio(2, shift, constant);
    load_model(2);
    for (int trees = 1; trees <= 2; trees++) begin
      configure(trees, 0, 1'b0);
      for (int repeat_count = 0; repeat_count < 8; repeat_count++) begin
        pulse = random_pulse(repeat_count % NUM_CHAN);
        pulse.features[0] = FEATURE_W'(fi);
        pulse.features[1] = FEATURE_W'(fj);
        pulse.features[FEAT_FLAGS] = '0;
        for (int f = 0; f < NUM_FEATURES; f++) begin
          features[f] = int'(pulse.features[f]);
        end
        class_id = cm_model_eval(features, repeat_count % NUM_CHAN, score);
        check(score == (branch ? 1000 : -1000) * trees, $sformatf(
              "model score %0d for fi %0d k %0d fj %0d c %0d, exact branch %0d",
              score,
              fi,
              shift,
              fj,
              constant,
              branch
              ));
        check(class_id == (branch ? int'(CLASS_NEUTRON) : int'(CLASS_GAMMA)), $sformatf(
              "model class %0d for exact branch %0d", class_id, branch));
        issue_pulse(pulse);
      end
      drain();
    end
  endtask

  // ==========================================================================
  // Ratio log
  // ==========================================================================
  // Every logged ratio evaluation is rechecked with 64-bit integers
  task automatic check_ratio_log(output int unsigned lines);
    int    file;
    string text;
    int    fi;
    int    shift;
    int    fj;
    int    constant;
    int    result;
    lines = 0;
    file  = $fopen(ratio_log, "r");
    check(file != 0, "ratio log not written");
    if (file == 0) begin
      return;
    end
    while ($fgets(
        text, file
    ) > 0) begin
      if ($sscanf(text, "%d %d %d %d %d", fi, shift, fj, constant, result) != 5) begin
        check(1'b0, $sformatf("ratio log line not understood: %s", text));
        continue;
      end
      lines++;
      check(result == int'((longint'(fi) <<< shift) >= longint'(fj) * longint'(constant)),
            $sformatf("ratio log %0d %0d %0d %0d gives %0d", fi, shift, fj, constant, result));
    end
    $fclose(file);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  int unsigned seed;
  string       test_name;
  int unsigned ratio_lines;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    if (!$value$plusargs("outdir=%s", out_dir)) begin
      out_dir = ".";
    end
    ratio_log = {out_dir, "/ratio.log"};
    void'($urandom(seed));
    errors          = 0;
    decisions       = 0;
    edge_count      = 0;
    last_issue_edge = -1000;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_seen[c] = 0;
    end
    issue        = '0;
    model_access = '0;
    global_cfg   = '0;
    channel_cfg  = '0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      channel_cfg[c].enable = 1'b1;
    end

    cm_model_reset();
    cm_model_ratio_log(ratio_log);

    // Registers start from random values, so reset needs a falling edge
    rst_n = 1'b1;
    #0.2 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    check(!decision.valid && !busy, "decision or busy out of reset");

    case (test_name)
      "random": begin
        fill_random(MAX_TREES);
        load_model(MAX_TREES);
        random_phase(1);
        random_phase(2);
        random_phase(4);
        random_phase(32);
        random_phase(64);
        check(
            class_seen[CLASS_GAMMA] > 0 && class_seen[CLASS_NEUTRON] > 0 &&
              class_seen[CLASS_PILEUP] > 0 && class_seen[CLASS_SATURATED] > 0,
            "not every class was decided");
      end
      "ratio_extreme": begin
        extreme_case(FEATURE_MIN, 15, 1, 1);
        extreme_case(FEATURE_MAX, 15, FEATURE_MIN, 4095);
        extreme_case(FEATURE_MIN, 15, FEATURE_MIN, 4095);
        extreme_case(FEATURE_MAX, 15, FEATURE_MAX, 4095);
        extreme_case(FEATURE_MIN, 0, FEATURE_MAX, 0);
      end
      default: check(1'b0, $sformatf("unknown test %s", test_name));
    endcase

    cm_model_ratio_log("");
    check_ratio_log(ratio_lines);
    check(ratio_lines > 0, "no ratio node was evaluated");
    check(decisions > 0, "no decision checked");

    $display("decisions %0d ratio evaluations %0d classes %0d %0d %0d %0d", decisions, ratio_lines,
             class_seen[0], class_seen[1], class_seen[2], class_seen[3]);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
