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
  import "DPI-C" function int cm_model_eval_multi(
    input  int features[NUM_FEATURES],
    input  int ch,
    input  int bank,
    output int margin,
    output int model_class
  );
  import "DPI-C" function void cm_model_ratio_log(input string path);
  import "DPI-C" function int cm_feature_vectors(
    input string path,
    input int    seed,
    input int    count,
    input real   rate_cps
  );

  localparam int unsigned NUM_CHAN = NUM_CHANNELS;
  localparam int unsigned NODES = 63;
  localparam int unsigned LEAF_PAIRS = 32;
  localparam int unsigned LEAF_WORD = 64;
  localparam int unsigned ACCESS_TIMEOUT = 200;
  localparam int unsigned DRAIN_CYCLES = 80;
  localparam int FEATURE_MIN = -(1 <<< (FEATURE_W - 1));
  localparam int FEATURE_MAX = (1 <<< (FEATURE_W - 1)) - 1;
  localparam int LEAF_MIN = -(1 <<< (LEAF_W - 1));
  localparam int LEAF_MAX = (1 <<< (LEAF_W - 1)) - 1;
  localparam int SCORE_MIN = -(1 <<< (SCORE_W - 1));
  localparam int SCORE_MAX = (1 <<< (SCORE_W - 1)) - 1;
  localparam int LEAF_INDICES = 2 * LEAF_PAIRS;
  localparam int CLASS_MAPS = 81;
  localparam real VECTOR_RATE = 1.0e6;

  // Register offsets
  localparam int REG_MODEL = 'h18;
  localparam int REG_BASE_SCORE = 'h1C;
  localparam int REG_TREE_MAX = 'h64;
  localparam int REG_BANK_SEL = 'h68;
  localparam int REG_CLASSES = 'h7C;
  localparam int REG_BASE_SCORE_1 = 'h80;
  localparam int REG_CHANNEL = 'h400;
  localparam int CHANNEL_STRIDE = 'h40;
  localparam int CH_SCORE_THRESHOLD = 'h28;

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

  `include "tb_cm_tree_registers.svh"
  `include "tb_cm_tree_traffic.svh"
  `include "tb_cm_tree_multiclass.svh"
  `include "tb_cm_tree_trained.svh"

  // ==========================================================================
  // Sequence
  // ==========================================================================
  int unsigned seed;
  string       test_name;
  int unsigned ratio_lines;
  bit          ratio_nodes;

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
    busy_accesses   = 0;
    edge_count      = 0;
    last_issue_edge = -1000;
    ratio_nodes     = 1'b1;
    record_file     = 0;
    issue           = '0;
    model_access    = '0;
    global_cfg      = '0;
    channel_cfg     = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_seen[b]    = 0;
      tree_counts[b]  = 1;
      class_counts[b] = 1;
      reset_map(b);
      global_cfg.class_map[b] = CLASS_MAP_RESET;
      for (int k = 0; k < MODEL_CLASSES; k++) begin
        base_scores[b][k] = 0;
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        class_seen[b][c] = 0;
      end
      for (int n = 0; n < MODEL_CLASSES; n++) begin
        for (int k = 0; k < MODEL_CLASSES; k++) begin
          winner_seen[b][n][k] = 0;
        end
      end
    end
    for (int k = 0; k < MODEL_CLASSES; k++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        map_seen[k][c] = 0;
      end
      tie_variants[0][k] = 0;
      tie_variants[1][k] = 0;
    end
    for (int c = 0; c < NUM_CHAN; c++) begin
      channel_cfg[c].enable = 1'b1;
    end
    clear_rule_counts();
    shuffle_maps();

    cm_model_reset();
    cm_model_ratio_log(ratio_log);

    // TREE_MAX resets to 1 and limits every MODEL write of the model
    register_write(REG_TREE_MAX, MAX_TREES);

    // Registers start from random values, so reset needs a falling edge
    rst_n = 1'b1;
    #0.2 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    check(!decision.valid && !busy, "decision or busy out of reset");

    // Trees of both banks, loaded once through the window
    case (test_name)
      "random", "bank_random", "bank_standby", "multiclass_random": begin
        fill_random(0, MAX_TREES);
        fill_random(1, MAX_TREES);
      end
      "multiclass_ties": begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          fill_select_nodes(b, 1'b1);
          fill_tie_leaves(b);
        end
      end
      "multiclass_extreme": begin
        ratio_nodes = 1'b0;
        for (int b = 0; b < NUM_BANKS; b++) begin
          fill_select_nodes(b, 1'b0);
          fill_extreme_leaves(b);
        end
      end
      default: ;
    endcase
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (test_name != "ratio_extreme" && test_name != "multiclass_float" &&
          (b == 0 || test_name != "random")) begin
        load_model(b, MAX_TREES);
      end
    end

    case (test_name)
      "random": begin
        static int trees[5] = '{1, 2, 4, 32, 64};
        foreach (trees[i]) begin
          random_phase(trees[i]);
        end
        check(every_class(0), "not every class was decided");
      end
      "ratio_extreme": begin
        static int fi      [5] = '{FEATURE_MIN, FEATURE_MAX, FEATURE_MIN, FEATURE_MAX, FEATURE_MIN};
        static int shift   [5] = '{15, 15, 15, 15, 0};
        static int fj      [5] = '{1, FEATURE_MIN, FEATURE_MIN, FEATURE_MAX, FEATURE_MAX};
        static int constant[5] = '{1, 4095, 4095, 4095, 0};
        foreach (fi[i]) begin
          extreme_case(fi[i], shift[i], fj[i], constant[i]);
        end
      end
      "bank_random": begin
        static int trees_0[7] = '{1, 64, 1, 3, 2, 32, 5};
        static int trees_1[7] = '{64, 1, 2, 1, 32, 31, 17};
        int trees;
        for (int i = 0; i < 10; i++) begin
          if (i < 7) begin
            bank_phase(trees_0[i], trees_1[i]);
          end else begin
            trees = $urandom_range(MAX_TREES, 1);
            bank_phase(trees, other_count(trees));
          end
        end
        check(every_class(0) && every_class(1), "not every class was decided in both banks");
      end
      "bank_standby": begin
        static int running[3] = '{0, 1, 0};
        configure_bank(0, $urandom_range(MAX_TREES, 1), random_base(), 1'b1);
        configure_bank(1, other_count(tree_counts[0]), random_base(), 1'b1);
        global_cfg.tree_max = TREE_COUNT_W'(MAX_TREES);
        foreach (running[i]) begin
          standby_round(running[i]);
        end
        check(bank_seen[0] > 0 && bank_seen[1] > 0, "a bank decided no pulse");
        check(busy_accesses > 0, "no window access was made with trees in flight");
      end
      "multiclass_random": begin
        // T_b = 1 at every class count (a pulse every cycle), T_b < n_b,
        // T_b not a multiple of n_b, and unequal T_b, then random phases
        // until every class map has been used
        static int count_0[15] = '{1, 4, 3, 2, 4, 3, 4, 3, 2, 4, 4, 2, 3, 2, 1};
        static int trees_0[15] = '{1, 1, 1, 1, 3, 2, 1, 7, 5, 13, 64, 64, 3, 2, 32};
        static int count_1[15] = '{4, 2, 1, 3, 3, 4, 2, 4, 3, 1, 3, 1, 4, 4, 3};
        static int trees_1[15] = '{1, 1, 1, 1, 2, 2, 64, 10, 11, 3, 64, 64, 4, 8, 63};
        for (int i = 0; i < 15 || map_next < CLASS_MAPS + 4; i++) begin
          if (i < 15) begin
            multiclass_phase(count_0[i], trees_0[i], count_1[i], trees_1[i]);
          end else begin
            multiclass_phase(random_count(), random_trees(), random_count(), random_trees());
          end
        end
        check(every_class(0) && every_class(1), "not every class was decided in both banks");
        check(every_winner(), "not every model class won at every class count in both banks");
        check(every_map_entry(), "not every map entry decided every class");
        check(every_map(), "not every class map was used");
      end
      "multiclass_ties": begin
        for (int round = 0; round < TIE_ROUNDS; round++) begin
          tie_round(round);
        end
        check(model_misses == 0, $sformatf("%0d model decisions broke the rule", model_misses));
        check_tie_counts();
        check(every_winner(), "not every model class won at every class count in both banks");
      end
      "multiclass_extreme": begin
        for (int round = 0; round < EXTREME_ROUNDS; round++) begin
          extreme_round(round);
        end
        check(model_misses == 0, $sformatf("%0d model decisions broke the rule", model_misses));
        check_margin_range();
        check(every_winner(), "not every model class won at every class count in both banks");
      end
      "multiclass_float": begin
        string       model_path;
        int          events;
        int unsigned issued;
        if (!$value$plusargs("model=%s", model_path)) begin
          model_path = "dv/tests/cases/model_multiclass.apb";
        end
        if (!$value$plusargs("events=%d", events)) begin
          events = 50000;
        end

        // The vector writer resets the model, so the model is set up after it
        ratio_nodes = 1'b0;
        cm_model_ratio_log("");
        check(cm_feature_vectors({out_dir, "/vectors.txt"}, int'(seed), events, VECTOR_RATE) ==
              events, $sformatf("fewer than %0d feature vectors written", events));
        register_write(REG_TREE_MAX, MAX_TREES);
        load_model_file(model_path);
        check(loaded_trees[0] == tree_counts[0], $sformatf(
              "model file loads %0d trees for T = %0d", loaded_trees[0], tree_counts[0]));
        scramble_bank(1);
        set_tree_max();

        record_file = $fopen({out_dir, "/records.log"}, "w");
        check(record_file != 0, "records file not opened");
        vector_pulses({out_dir, "/vectors.txt"}, issued);
        drain();
        $fclose(record_file);
        record_file = 0;
        check(issued == events, $sformatf("%0d of %0d vectors issued", issued, events));
        check(decisions == issued, $sformatf("%0d decisions for %0d pulses", decisions, issued));
        $display("model %s: T %0d n %0d", model_path, tree_counts[0], class_counts[0]);
      end
      default: check(1'b0, $sformatf("unknown test %s", test_name));
    endcase

    cm_model_ratio_log("");
    if (ratio_nodes) begin
      check_ratio_log(ratio_lines);
      check(ratio_lines > 0, "no ratio node was evaluated");
    end
    check(decisions > 0, "no decision checked");

    for (int b = 0; b < NUM_BANKS; b++) begin
      $display("bank %0d decisions %0d classes %0d %0d %0d %0d", b, bank_seen[b], class_seen[b][0],
               class_seen[b][1], class_seen[b][2], class_seen[b][3]);
      for (int n = 1; n <= MODEL_CLASSES; n++) begin
        $display("bank %0d n %0d winners %0d %0d %0d %0d", b, n, winner_seen[b][n-1][0],
                 winner_seen[b][n-1][1], winner_seen[b][n-1][2], winner_seen[b][n-1][3]);
      end
    end
    $display("decisions %0d ratio evaluations %0d window accesses while busy %0d", decisions,
             ratio_lines, busy_accesses);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
