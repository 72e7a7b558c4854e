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
  import "DPI-C" function int cm_model_eval_bank(
    input  int features[NUM_FEATURES],
    input  int ch,
    input  int bank,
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

  // Register offsets
  localparam int REG_MODEL = 'h18;
  localparam int REG_BASE_SCORE = 'h1C;
  localparam int REG_TREE_MAX = 'h64;
  localparam int REG_BANK_SEL = 'h68;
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

  // ==========================================================================
  // Model window
  // ==========================================================================
  logic [     NODE_W-1:0] node_image[NUM_BANKS][MAX_TREES][     NODES];
  logic [LEAF_PAIR_W-1:0] leaf_image[NUM_BANKS][MAX_TREES][LEAF_PAIRS];

  task automatic model_access_once(input int bank, input bit write, input int tree,
                                   input int word, input logic [APB_DATA_W-1:0] data,
                                   output logic [APB_DATA_W-1:0] rdata);
    int unsigned waited;
    @(posedge clk);
    model_access.valid <= 1'b1;
    model_access.write <= write;
    model_access.bank  <= bank[0];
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
    check(model_ready, $sformatf("no model_ready for bank %0d tree %0d word %0d", bank, tree, word
          ));
    rdata = model_rdata;
  endtask

  function automatic int window_address(input int tree, input int word);
    if (word < LEAF_WORD) begin
      return 'h8000 + 'h200 * tree + 4 * word;
    end
    return 'h8000 + 'h200 * tree + 'h100 + 4 * (word - LEAF_WORD);
  endfunction

  task automatic register_write(input int addr, input logic [APB_DATA_W-1:0] data);
    check(cm_model_apb_write(addr, data, 'hF, edge_count, 1) == 0, $sformatf(
          "model refused write of %08h to %04h", data, addr));
  endtask

  // BANK_SEL goes to the model with every window word, so the word lands in
  // the bank that the port access reached
  task automatic model_write(input int bank, input int tree, input int word,
                             input logic [APB_DATA_W-1:0] data);
    logic [APB_DATA_W-1:0] unused;
    model_access_once(bank, 1'b1, tree, word, data, unused);
    register_write(REG_BANK_SEL, bank);
    check(cm_model_apb_write(window_address(tree, word), data, 'hF, edge_count, 1) == 0, $sformatf(
          "model refused window write bank %0d tree %0d word %0d", bank, tree, word));
  endtask

  function automatic bit is_window_word(input int word);
    return word < NODES || (word >= LEAF_WORD && word < LEAF_WORD + LEAF_PAIRS);
  endfunction

  // Reads every word of trees 0..count-1, or the first and last trees and
  // one word in eight of the others
  task automatic read_back(input int bank, input int count, input bit every_word);
    logic        [APB_DATA_W-1:0] rdata;
    int unsigned                  reads;
    reads = 0;
    for (int t = 0; t < count; t++) begin
      for (int word = 0; word < LEAF_WORD + LEAF_PAIRS; word++) begin
        if (!is_window_word(word)) begin
          continue;
        end
        if (!every_word && t != 0 && t != count - 1 && $urandom_range(7) != 0) begin
          continue;
        end
        model_access_once(bank, 1'b0, t, word, '0, rdata);
        reads++;
        if (word < LEAF_WORD) begin
          check(rdata[NODE_W-1:0] == node_image[bank][t][word], $sformatf(
                "bank %0d tree %0d node %0d read %07h, wrote %07h",
                bank,
                t,
                word,
                rdata[NODE_W-1:0],
                node_image[bank][t][word]
                ));
        end else begin
          check(rdata == leaf_image[bank][t][word-LEAF_WORD], $sformatf(
                "bank %0d tree %0d leaf pair %0d read %08h, wrote %08h",
                bank,
                t,
                word - LEAF_WORD,
                rdata,
                leaf_image[bank][t][word-LEAF_WORD]
                ));
        end
      end
    end
    check(reads > 0, "no model word read back");
  endtask

  task automatic load_model(input int bank, input int count);
    for (int t = 0; t < count; t++) begin
      for (int h = 0; h < NODES; h++) begin
        model_write(bank, t, h, APB_DATA_W'(node_image[bank][t][h]));
      end
      for (int p = 0; p < LEAF_PAIRS; p++) begin
        model_write(bank, t, LEAF_WORD + p, leaf_image[bank][t][p]);
      end
    end
    read_back(bank, count, 1'b0);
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

  task automatic fill_random(input int bank, input int count);
    for (int t = 0; t < count; t++) begin
      for (int h = 0; h < NODES; h++) begin
        node_image[bank][t][h] = random_node();
      end
      for (int p = 0; p < LEAF_PAIRS; p++) begin
        leaf_image[bank][t][p] = $urandom();
      end
    end
  endtask

  // Every node the same ratio node, so its branch picks the leaf of every level
  task automatic fill_single_ratio(input int bank, input int count, input int shift,
                                   input int constant);
    node_t node;
    node                 = '0;
    node.ratio.ratio     = 1'b1;
    node.ratio.feature_i = FEATURE_IDX_W'(0);
    node.ratio.feature_j = FEATURE_IDX_W'(1);
    node.ratio.shift     = RATIO_K_W'(shift);
    node.ratio.constant  = RATIO_C_W'(constant);
    for (int t = 0; t < count; t++) begin
      for (int h = 0; h < NODES; h++) begin
        node_image[bank][t][h] = node;
      end
      for (int p = 0; p < LEAF_PAIRS; p++) begin
        leaf_image[bank][t][p] = {16'sd1000, -16'sd1000};
      end
    end
  endtask

  // ==========================================================================
  // Configuration
  // ==========================================================================
  int tree_counts[NUM_BANKS];

  function automatic int random_threshold();
    return int'($urandom_range(400000)) - 200000;
  endfunction

  function automatic int random_base();
    return int'($urandom_range(2000)) - 1000;
  endfunction

  task automatic configure_bank(input int bank, input int trees, input int base,
                                input bit random_thresholds);
    tree_counts[bank] = trees;
    global_cfg.tree_count[bank] = TREE_COUNT_W'(trees);
    global_cfg.base_score[bank][0] = BASE_SCORE_W'(base);
    register_write(REG_BANK_SEL, bank);
    register_write(REG_MODEL, trees);
    register_write(REG_BASE_SCORE, base & 'hFFFF);
    for (int c = 0; c < NUM_CHAN; c++) begin
      int threshold;
      threshold = random_thresholds ? random_threshold() : 0;
      channel_cfg[c].score_threshold[bank] = SCORE_W'(threshold);
      register_write(REG_CHANNEL + CHANNEL_STRIDE * c + CH_SCORE_THRESHOLD, threshold & 'hFFFFFF);
    end
  endtask

  // Random tree count, base score and thresholds on the ports of a bank no
  // pulse uses, so a pulse that takes any of them fails its checks
  task automatic scramble_bank(input int bank);
    tree_counts[bank] = $urandom_range(MAX_TREES, 1);
    global_cfg.tree_count[bank] = TREE_COUNT_W'(tree_counts[bank]);
    global_cfg.base_score[bank][0] = BASE_SCORE_W'($urandom());
    for (int c = 0; c < NUM_CHAN; c++) begin
      channel_cfg[c].score_threshold[bank] = SCORE_W'(random_threshold());
    end
  endtask

  task automatic set_tree_max();
    global_cfg.tree_max = TREE_COUNT_W'((tree_counts[0] > tree_counts[1]) ? tree_counts[0] :
                                        tree_counts[1]);
  endtask

  // Bank 0 alone, as a model that never swaps
  task automatic configure(input int trees, input int base, input bit random_thresholds);
    configure_bank(0, trees, base, random_thresholds);
    scramble_bank(1);
    set_tree_max();
  endtask

  function automatic int other_count(input int trees);
    int count;
    count = $urandom_range(MAX_TREES - 1, 1);
    return (count >= trees) ? count + 1 : count;
  endfunction

  // ==========================================================================
  // Issue and scoreboard
  // ==========================================================================
  typedef struct {
    longint due;
    int     bank;
    int     class_id;
    int     score;
    pulse_t pulse;
  } expect_t;

  expect_t     expected        [          $];
  longint      last_issue_edge;
  int unsigned decisions;
  int unsigned bank_seen       [NUM_BANKS];
  int unsigned class_seen      [NUM_BANKS]    [NUM_CLASSES];
  int unsigned busy_accesses;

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

  function automatic int evaluate(input pulse_t pulse, input int bank, output int score);
    int features[NUM_FEATURES];
    for (int f = 0; f < NUM_FEATURES; f++) begin
      features[f] = int'(pulse.features[f]);
    end
    return cm_model_eval_bank(features, int'(pulse.channel), bank, score);
  endfunction

  // Issues trees 0..T_b-1 of the bank on consecutive edges, from the next edge
  task automatic issue_pulse(input pulse_t pulse, input int bank);
    expect_t entry;
    int      score;
    int      trees;
    entry.class_id = evaluate(pulse, bank, score);
    entry.score    = score;
    entry.bank     = bank;
    entry.pulse    = pulse;
    trees          = tree_counts[bank];
    for (int t = 0; t < trees; t++) begin
      @(posedge clk);
      issue.valid <= 1'b1;
      issue.first <= (t == 0);
      issue.last  <= (t == trees - 1);
      issue.bank  <= bank[0];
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
          check(int'(decision.bank) == entry.bank, $sformatf(
                "channel %0d bank %0d, expected %0d",
                entry.pulse.channel,
                decision.bank,
                entry.bank
                ));
          check(int'(decision.class_id) == entry.class_id, $sformatf(
                "channel %0d bank %0d class %0d, expected %0d",
                entry.pulse.channel,
                entry.bank,
                decision.class_id,
                entry.class_id
                ));
          check(int'(decision.score) == entry.score, $sformatf(
                "channel %0d bank %0d score %0d, expected %0d",
                entry.pulse.channel,
                entry.bank,
                decision.score,
                entry.score
                ));
          check(decision.pulse == entry.pulse, $sformatf(
                "pulse context changed: %h, expected %h", decision.pulse, entry.pulse));
          bank_seen[entry.bank]++;
          class_seen[entry.bank][entry.class_id]++;
        end
      end
      while (expected.size() > 0 && expected[0].due < edge_count) begin
        check(1'b0, $sformatf("decision due at edge %0d missing", expected[0].due));
        void'(expected.pop_front());
      end

      // Window accesses met by engine traffic
      if (model_access.valid && busy) begin
        busy_accesses++;
      end

      // Busy while a tree is in flight
      if (last_issue_edge >= 0 && edge_count >= last_issue_edge + 2 &&
          edge_count <= last_issue_edge + longint'(ENGINE_DEPTH) - 2) begin
        check(busy, "busy low with a tree in the pipeline");
      end
    end
  end

  function automatic bit every_class(input int bank);
    return class_seen[bank][CLASS_GAMMA] > 0 && class_seen[bank][CLASS_NEUTRON] > 0 &&
        class_seen[bank][CLASS_PILEUP] > 0 && class_seen[bank][CLASS_SATURATED] > 0;
  endfunction

  // ==========================================================================
  // Traffic
  // ==========================================================================
  // Bank mask: bit b set when bank b may be drawn
  function automatic int pick_bank(input int banks);
    if (banks == 3) begin
      return $urandom_range(1);
    end
    return (banks == 2) ? 1 : 0;
  endfunction

  // Back-to-back pulses, each on a channel other than the one before
  task automatic back_to_back(input int count, input int banks);
    int channel;
    channel = $urandom_range(NUM_CHAN - 1);
    for (int i = 0; i < count; i++) begin
      channel = (channel + 1 + $urandom_range(NUM_CHAN - 2)) % NUM_CHAN;
      issue_pulse(random_pulse(channel), pick_bank(banks));
    end
  endtask

  task automatic random_gaps(input int count, input int banks);
    for (int i = 0; i < count; i++) begin
      if ($urandom_range(2) != 0) begin
        idle_cycles($urandom_range(40, 1));
      end
      issue_pulse(random_pulse($urandom_range(NUM_CHAN - 1)), pick_bank(banks));
    end
  endtask

  // Back-to-back pulses whose bank changes at every pulse
  task automatic alternate(input int count);
    int bank;
    bank = $urandom_range(1);
    for (int i = 0; i < count; i++) begin
      bank = 1 - bank;
      issue_pulse(random_pulse($urandom_range(NUM_CHAN - 1)), bank);
    end
  endtask

  function automatic int pulses_for(input int trees);
    return (trees >= 32) ? 60 : 1200 / trees;
  endfunction

  task automatic random_phase(input int trees);
    int pulses;
    configure(trees, random_base(), 1'b1);
    pulses = pulses_for(trees);
    back_to_back(pulses, 1);
    random_gaps(pulses, 1);
    back_to_back(pulses / 2, 1);
    drain();
  endtask

  // Both banks in use with unequal tree counts and their own base scores
  // and thresholds
  task automatic bank_phase(input int trees_0, input int trees_1);
    int pulses;
    int base;
    base = random_base();
    configure_bank(0, trees_0, base, 1'b1);
    configure_bank(1, trees_1, base + 1 + $urandom_range(500), 1'b1);
    set_tree_max();
    pulses = pulses_for((trees_0 + trees_1 + 1) / 2);
    back_to_back(pulses, 3);
    random_gaps(pulses, 3);
    alternate(pulses);
    back_to_back(pulses / 2, 3);
    drain();
  endtask

  // Finding 1 operands, checked against the exact product as well as the model
  task automatic extreme_case(input int fi, input int shift, input int fj, input int constant);
    pulse_t pulse;
    longint left;
    longint right;
    bit     branch;
    int     score;
    int     class_id;

    left   = longint'(fi) <<< shift;
    right  = longint'(fj) * longint'(constant);
    branch = (left >= right);

    fill_single_ratio(0, 2, shift, constant);
    load_model(0, 2);
    for (int trees = 1; trees <= 2; trees++) begin
      configure(trees, 0, 1'b0);
      for (int repeat_count = 0; repeat_count < 8; repeat_count++) begin
        pulse = random_pulse(repeat_count % NUM_CHAN);
        pulse.features[0] = FEATURE_W'(fi);
        pulse.features[1] = FEATURE_W'(fj);
        pulse.features[FEAT_FLAGS] = '0;
        class_id = evaluate(pulse, 0, score);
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
        issue_pulse(pulse, 0);
      end
      drain();
    end
  endtask

  // ==========================================================================
  // Standby bank access
  // ==========================================================================
  bit standby_loaded;

  task automatic run_until_loaded(input int bank);
    int pulses;
    pulses = 0;
    while (!standby_loaded) begin
      if ($urandom_range(7) == 0) begin
        idle_cycles($urandom_range(20, 1));
      end
      issue_pulse(random_pulse($urandom_range(NUM_CHAN - 1)), bank);
      pulses++;
    end
    check(pulses > 0, $sformatf("no pulse of bank %0d ran during the standby load", bank));
  endtask

  // New trees, tree count, base score and thresholds for the standby bank,
  // each word read back, while the engine runs pulses of the other bank
  task automatic standby_round(input int running);
    int standby;
    int trees;
    standby = 1 - running;
    trees = other_count(tree_counts[running]);
    fill_random(standby, MAX_TREES);
    standby_loaded = 1'b0;
    fork
      run_until_loaded(running);
      begin
        for (int t = 0; t < MAX_TREES; t++) begin
          for (int h = 0; h < NODES; h++) begin
            model_write(standby, t, h, APB_DATA_W'(node_image[standby][t][h]));
          end
          for (int p = 0; p < LEAF_PAIRS; p++) begin
            model_write(standby, t, LEAF_WORD + p, leaf_image[standby][t][p]);
          end
        end
        configure_bank(standby, trees, random_base(), 1'b1);
        read_back(standby, MAX_TREES, 1'b1);
        standby_loaded = 1'b1;
      end
    join
    drain();
    read_back(running, MAX_TREES, 1'b0);

    // The new bank alone, then both
    back_to_back(pulses_for(trees), 1 << standby);
    random_gaps(pulses_for(trees) / 2, 3);
    alternate(40);
    drain();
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
    busy_accesses   = 0;
    edge_count      = 0;
    last_issue_edge = -1000;
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_seen[b] = 0;
      tree_counts[b] = 1;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        class_seen[b][c] = 0;
      end
    end
    issue        = '0;
    model_access = '0;
    global_cfg   = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      global_cfg.class_map[b] = CLASS_MAP_RESET;
    end
    channel_cfg  = '0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      channel_cfg[c].enable = 1'b1;
    end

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

    case (test_name)
      "random": begin
        fill_random(0, MAX_TREES);
        load_model(0, MAX_TREES);
        random_phase(1);
        random_phase(2);
        random_phase(4);
        random_phase(32);
        random_phase(64);
        check(every_class(0), "not every class was decided");
      end
      "ratio_extreme": begin
        extreme_case(FEATURE_MIN, 15, 1, 1);
        extreme_case(FEATURE_MAX, 15, FEATURE_MIN, 4095);
        extreme_case(FEATURE_MIN, 15, FEATURE_MIN, 4095);
        extreme_case(FEATURE_MAX, 15, FEATURE_MAX, 4095);
        extreme_case(FEATURE_MIN, 0, FEATURE_MAX, 0);
      end
      "bank_random": begin
        int trees;
        fill_random(0, MAX_TREES);
        fill_random(1, MAX_TREES);
        load_model(0, MAX_TREES);
        load_model(1, MAX_TREES);
        bank_phase(1, 64);
        bank_phase(64, 1);
        bank_phase(1, 2);
        bank_phase(3, 1);
        bank_phase(2, 32);
        bank_phase(32, 31);
        bank_phase(5, 17);
        for (int i = 0; i < 3; i++) begin
          trees = $urandom_range(MAX_TREES, 1);
          bank_phase(trees, other_count(trees));
        end
        check(every_class(0) && every_class(1), "not every class was decided in both banks");
      end
      "bank_standby": begin
        fill_random(0, MAX_TREES);
        fill_random(1, MAX_TREES);
        load_model(0, MAX_TREES);
        load_model(1, MAX_TREES);
        configure_bank(0, $urandom_range(MAX_TREES, 1), random_base(), 1'b1);
        configure_bank(1, other_count(tree_counts[0]), random_base(), 1'b1);
        global_cfg.tree_max = TREE_COUNT_W'(MAX_TREES);
        standby_round(0);
        standby_round(1);
        standby_round(0);
        check(bank_seen[0] > 0 && bank_seen[1] > 0, "a bank decided no pulse");
        check(busy_accesses > 0, "no window access was made with trees in flight");
      end
      default: check(1'b0, $sformatf("unknown test %s", test_name));
    endcase

    cm_model_ratio_log("");
    check_ratio_log(ratio_lines);
    check(ratio_lines > 0, "no ratio node was evaluated");
    check(decisions > 0, "no decision checked");

    for (int b = 0; b < NUM_BANKS; b++) begin
      $display("bank %0d decisions %0d classes %0d %0d %0d %0d", b, bank_seen[b], class_seen[b][0],
               class_seen[b][1], class_seen[b][2], class_seen[b][3]);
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
