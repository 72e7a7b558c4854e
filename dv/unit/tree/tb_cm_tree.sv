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
  int tree_counts [NUM_BANKS];
  int class_counts[NUM_BANKS];
  int class_maps  [NUM_BANKS][MODEL_CLASSES];
  int base_scores [NUM_BANKS][MODEL_CLASSES];
  int thresholds  [NUM_BANKS][ NUM_CHAN];

  function automatic int random_threshold();
    return int'($urandom_range(400000)) - 200000;
  endfunction

  function automatic int random_base();
    return int'($urandom_range(2000)) - 1000;
  endfunction

  function automatic int random_base_wide();
    case ($urandom_range(
        5
    ))
      0: return LEAF_MIN;
      1: return LEAF_MAX;
      2: return random_base();
      default: return int'($urandom_range(65535)) + LEAF_MIN;
    endcase
  endfunction

  function automatic int random_threshold_wide();
    case ($urandom_range(
        9
    ))
      0: return SCORE_MIN;
      1: return SCORE_MAX;
      2, 3: return int'($urandom_range(4000)) - 2000;
      4, 5, 6: return int'($urandom_range(80000)) - 40000;
      default: return random_threshold();
    endcase
  endfunction

  function automatic int base_address(input int model_class);
    return (model_class == 0) ? REG_BASE_SCORE : REG_BASE_SCORE_1 + 4 * (model_class - 1);
  endfunction

  // CLASSES and the four base scores of a bank, to the ports and the model
  task automatic write_classes(input int bank);
    logic [APB_DATA_W-1:0] classes;
    classes = APB_DATA_W'(class_counts[bank]);
    global_cfg.class_last[bank] = MODEL_CLASS_W'(class_counts[bank] - 1);
    for (int k = 0; k < MODEL_CLASSES; k++) begin
      global_cfg.class_map[bank][k] = class_e'(class_maps[bank][k]);
      global_cfg.base_score[bank][k] = BASE_SCORE_W'(base_scores[bank][k]);
      classes |= APB_DATA_W'(class_maps[bank][k]) << (8 + 2 * k);
    end
    register_write(REG_BANK_SEL, bank);
    register_write(REG_CLASSES, classes);
    for (int k = 0; k < MODEL_CLASSES; k++) begin
      register_write(base_address(k), base_scores[bank][k] & 'hFFFF);
    end
  endtask

  task automatic write_threshold(input int bank, input int channel, input int threshold);
    thresholds[bank][channel] = threshold;
    channel_cfg[channel].score_threshold[bank] = SCORE_W'(threshold);
    register_write(REG_BANK_SEL, bank);
    register_write(REG_CHANNEL + CHANNEL_STRIDE * channel + CH_SCORE_THRESHOLD,
                   threshold & 'hFFFFFF);
  endtask

  task automatic write_tree_count(input int bank, input int trees);
    tree_counts[bank] = trees;
    global_cfg.tree_count[bank] = TREE_COUNT_W'(trees);
    register_write(REG_BANK_SEL, bank);
    register_write(REG_MODEL, trees);
  endtask

  task automatic reset_map(input int bank);
    for (int k = 0; k < MODEL_CLASSES; k++) begin
      class_maps[bank][k] = int'(CLASS_MAP_RESET[k]);
    end
  endtask

  // Class map number 0 to 80, one base-3 digit per model class
  task automatic numbered_map(input int bank, input int number);
    int rest;
    rest = number;
    for (int k = 0; k < MODEL_CLASSES; k++) begin
      class_maps[bank][k] = rest % 3;
      rest = rest / 3;
    end
  endtask

  // One-score bank with the reset class map. The base scores of model
  // classes 1 to 3 are random because a one-score bank never reads them.
  task automatic configure_bank(input int bank, input int trees, input int base,
                                input bit random_thresholds);
    write_tree_count(bank, trees);
    class_counts[bank] = 1;
    reset_map(bank);
    base_scores[bank][0] = base;
    for (int k = 1; k < MODEL_CLASSES; k++) begin
      base_scores[bank][k] = random_base_wide();
    end
    write_classes(bank);
    for (int c = 0; c < NUM_CHAN; c++) begin
      write_threshold(bank, c, random_thresholds ? random_threshold() : 0);
    end
  endtask

  // Random tree count, classes, base scores and thresholds on the ports of a
  // bank no pulse uses, so a pulse that takes any of them fails its checks
  task automatic scramble_bank(input int bank);
    tree_counts[bank] = $urandom_range(MAX_TREES, 1);
    global_cfg.tree_count[bank] = TREE_COUNT_W'(tree_counts[bank]);
    global_cfg.class_last[bank] = MODEL_CLASS_W'($urandom());
    for (int k = 0; k < MODEL_CLASSES; k++) begin
      global_cfg.class_map[bank][k] = class_e'($urandom_range(2));
      global_cfg.base_score[bank][k] = BASE_SCORE_W'($urandom());
    end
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
    int     classes;
    int     class_id;
    int     model_class;
    int     margin;
    pulse_t pulse;
  } expect_t;

  expect_t     expected        [$];
  longint      last_issue_edge;
  int unsigned decisions;
  int unsigned bank_seen       [NUM_BANKS];
  int unsigned class_seen      [NUM_BANKS][NUM_CLASSES];
  int unsigned busy_accesses;

  // Winners by bank, class count and model class, and the decision class
  // that the map gave each winner when no flag decided
  int unsigned winner_seen     [NUM_BANKS][MODEL_CLASSES][MODEL_CLASSES];
  int unsigned map_seen        [MODEL_CLASSES][NUM_CLASSES];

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
    pulse.cfd_offset = CFD_OFFSET_W'(int'($urandom_range(30)) - 16);
    pulse.baseline   = SAMPLE_W'($urandom());
    pulse.seq        = SEQ_W'($urandom());
    return pulse;
  endfunction

  function automatic int evaluate(input pulse_t pulse, input int bank, output int margin,
                                  output int model_class);
    int features[NUM_FEATURES];
    for (int f = 0; f < NUM_FEATURES; f++) begin
      features[f] = int'(pulse.features[f]);
    end
    return cm_model_eval_multi(features, int'(pulse.channel), bank, margin, model_class);
  endfunction

  // Issues trees 0..T_b-1 of the bank on consecutive edges, from the next edge
  task automatic issue_pulse(input pulse_t pulse, input int bank);
    expect_t entry;
    int      margin;
    int      model_class;
    int      trees;
    entry.class_id    = evaluate(pulse, bank, margin, model_class);
    entry.margin      = margin;
    entry.model_class = model_class;
    entry.bank        = bank;
    entry.classes     = class_counts[bank];
    entry.pulse       = pulse;
    trees             = tree_counts[bank];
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

  function automatic bit flag_decided(input pulse_t pulse);
    return pulse.features[FEAT_FLAGS][FLAG_SATURATED] || pulse.features[FEAT_FLAGS][FLAG_PILEUP];
  endfunction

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
                "channel %0d bank %0d n %0d class %0d, expected %0d",
                entry.pulse.channel,
                entry.bank,
                entry.classes,
                decision.class_id,
                entry.class_id
                ));
          check(int'(decision.model_class) == entry.model_class, $sformatf(
                "channel %0d bank %0d n %0d model class %0d, expected %0d",
                entry.pulse.channel,
                entry.bank,
                entry.classes,
                decision.model_class,
                entry.model_class
                ));
          check(int'(decision.score) == entry.margin, $sformatf(
                "channel %0d bank %0d n %0d margin %0d, expected %0d",
                entry.pulse.channel,
                entry.bank,
                entry.classes,
                decision.score,
                entry.margin
                ));
          check(decision.pulse == entry.pulse, $sformatf(
                "pulse context changed: %h, expected %h", decision.pulse, entry.pulse));
          if (record_file != 0) begin
            record_decision(decision);
          end
          bank_seen[entry.bank]++;
          class_seen[entry.bank][entry.class_id]++;
          winner_seen[entry.bank][entry.classes-1][entry.model_class]++;
          if (!flag_decided(entry.pulse)) begin
            map_seen[entry.model_class][entry.class_id]++;
          end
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

  // Every model class that can win at each class count, in both banks
  function automatic bit every_winner();
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int n = 1; n <= MODEL_CLASSES; n++) begin
        for (int k = 0; k < ((n > 2) ? n : 2); k++) begin
          if (winner_seen[b][n-1][k] == 0) begin
            return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  // Every decision class at every map entry
  function automatic bit every_map_entry();
    for (int k = 0; k < MODEL_CLASSES; k++) begin
      for (int c = 0; c < NUM_CLASSES - 1; c++) begin
        if (map_seen[k][c] == 0) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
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

  // Each call site of a task that waits for the clock is a copy of it in
  // the Verilator model, so every phase draws its pulses through one call
  // of traffic in a loop to keep the build short
  localparam int BACK_TO_BACK = 0;
  localparam int RANDOM_GAPS = 1;
  localparam int ALTERNATE = 2;
  localparam int STEPS = 4;

  typedef int steps_t[STEPS];

  // Back-to-back pulses, each on a channel other than the one before, pulses
  // after random gaps, or back-to-back pulses whose bank changes at every pulse
  task automatic traffic(input int pattern, input int count, input int banks);
    int channel;
    int bank;
    channel = $urandom_range(NUM_CHAN - 1);
    bank    = $urandom_range(1);
    for (int i = 0; i < count; i++) begin
      case (pattern)
        BACK_TO_BACK: begin
          channel = (channel + 1 + $urandom_range(NUM_CHAN - 2)) % NUM_CHAN;
          bank    = pick_bank(banks);
        end
        RANDOM_GAPS: begin
          if ($urandom_range(2) != 0) begin
            idle_cycles($urandom_range(40, 1));
          end
          channel = $urandom_range(NUM_CHAN - 1);
          bank    = pick_bank(banks);
        end
        default: begin
          bank    = 1 - bank;
          channel = $urandom_range(NUM_CHAN - 1);
        end
      endcase
      issue_pulse(random_pulse(channel), bank);
    end
  endtask

  // Traffic steps of a phase in order, a count of 0 skipping its step
  task automatic run_steps(input steps_t patterns, input steps_t counts, input steps_t banks);
    for (int step = 0; step < STEPS; step++) begin
      traffic(patterns[step], counts[step], banks[step]);
    end
  endtask

  function automatic int pulses_for(input int trees);
    return (trees >= 32) ? 60 : 1200 / trees;
  endfunction

  task automatic random_phase(input int trees);
    int pulses;
    configure(trees, random_base(), 1'b1);
    pulses = pulses_for(trees);
    run_steps('{BACK_TO_BACK, RANDOM_GAPS, BACK_TO_BACK, BACK_TO_BACK}, '{pulses, pulses,
                                                                          pulses / 2, 0},
              '{1, 1, 1, 1});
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
    run_steps('{BACK_TO_BACK, RANDOM_GAPS, ALTERNATE, BACK_TO_BACK}, '{pulses, pulses, pulses,
                                                                       pulses / 2}, '{3, 3, 3, 3});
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
    int     model_class;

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
        class_id = evaluate(pulse, 0, score, model_class);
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
        check(model_class == (branch ? 0 : 1), $sformatf(
              "model class %0d won for exact branch %0d", model_class, branch));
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
    run_steps('{BACK_TO_BACK, RANDOM_GAPS, ALTERNATE, BACK_TO_BACK}, '{pulses_for(trees),
                                                                       pulses_for(trees) / 2, 40,
                                                                       0}, '{1 << standby, 3, 3, 3}
              );
    drain();
  endtask

  // ==========================================================================
  // Multi-class random traffic
  // ==========================================================================
  int map_order[CLASS_MAPS];
  int map_next;
  bit map_used [CLASS_MAPS];

  task automatic shuffle_maps();
    for (int i = 0; i < CLASS_MAPS; i++) begin
      map_order[i] = i;
      map_used[i]  = 1'b0;
    end
    for (int i = CLASS_MAPS - 1; i > 0; i--) begin
      int j;
      int swap;
      j            = $urandom_range(i);
      swap         = map_order[i];
      map_order[i] = map_order[j];
      map_order[j] = swap;
    end
    map_next = 0;
  endtask

  // Next map of the shuffled list, so a run of 81 banks sees every map
  task automatic next_map(input int bank);
    int number;
    number = map_order[map_next%CLASS_MAPS];
    map_next++;
    map_used[number] = 1'b1;
    numbered_map(bank, number);
  endtask

  function automatic bit every_map();
    foreach (map_used[i]) begin
      if (!map_used[i]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic random_classes(input int bank, input int count, input int trees);
    write_tree_count(bank, trees);
    class_counts[bank] = count;
    next_map(bank);
    for (int k = 0; k < MODEL_CLASSES; k++) begin
      base_scores[bank][k] = random_base_wide();
    end
    write_classes(bank);
    for (int c = 0; c < NUM_CHAN; c++) begin
      write_threshold(bank, c, random_threshold_wide());
    end
  endtask

  task automatic multiclass_phase(input int count_0, input int trees_0, input int count_1,
                                  input int trees_1);
    int pulses;
    random_classes(0, count_0, trees_0);
    random_classes(1, count_1, trees_1);
    set_tree_max();
    pulses = pulses_for((trees_0 + trees_1 + 1) / 2) / 2;
    run_steps('{BACK_TO_BACK, RANDOM_GAPS, ALTERNATE, BACK_TO_BACK}, '{pulses, pulses / 2,
                                                                       pulses / 2, pulses / 2},
              '{3, 3, 3, 3});
    drain();
  endtask

  function automatic int random_count();
    return $urandom_range(MODEL_CLASSES, 1);
  endfunction

  function automatic int random_trees();
    return ($urandom_range(1) != 0) ? $urandom_range(9, 1) : $urandom_range(MAX_TREES, 1);
  endfunction

  // ==========================================================================
  // Selected-leaf models
  // ==========================================================================
  // Level d of every tree tests the sign of feature d, so a pulse picks its
  // leaf index with the signs of features 0 to 5. With ratio set, odd levels
  // use ratio nodes with c = 0, which branch on the same sign.
  task automatic fill_select_nodes(input int bank, input bit ratio);
    node_t node;
    for (int t = 0; t < MAX_TREES; t++) begin
      for (int d = 0; d < TREE_DEPTH; d++) begin
        for (int p = 0; p < (1 << d); p++) begin
          node = '0;
          if (!ratio || d % 2 == 0) begin
            node.threshold.ratio     = 1'b0;
            node.threshold.feature_i = FEATURE_IDX_W'(d);
            node.threshold.threshold = '0;
          end else begin
            node.ratio.ratio     = 1'b1;
            node.ratio.feature_i = FEATURE_IDX_W'(d);
            node.ratio.feature_j = random_index();
            node.ratio.shift     = RATIO_K_W'($urandom());
            node.ratio.constant  = '0;
          end
          node_image[bank][t][(1<<d)-1+p] = node;
        end
      end
    end
  endtask

  function automatic int leaf_value(input int bank, input int tree, input int index);
    logic [LEAF_PAIR_W-1:0] pair;
    pair = leaf_image[bank][tree][index/2];
    if (index % 2 == 0) begin
      return int'($signed(pair[LEAF_W-1:0]));
    end
    return int'($signed(pair[LEAF_PAIR_W-1:LEAF_W]));
  endfunction

  task automatic set_leaf(input int bank, input int tree, input int index, input int value);
    if (index % 2 == 0) begin
      leaf_image[bank][tree][index/2][LEAF_W-1:0] = LEAF_W'(value);
    end else begin
      leaf_image[bank][tree][index/2][LEAF_PAIR_W-1:LEAF_W] = LEAF_W'(value);
    end
  endtask

  function automatic pulse_t select_pulse(input int channel, input int index);
    pulse_t pulse;
    pulse = random_pulse(channel);
    pulse.features[FEAT_FLAGS] = '0;
    case ($urandom_range(
        15
    ))
      0: pulse.features[FEAT_FLAGS][FLAG_SATURATED] = 1'b1;
      1: pulse.features[FEAT_FLAGS][FLAG_PILEUP] = 1'b1;
      default: ;
    endcase
    for (int d = 0; d < TREE_DEPTH; d++) begin
      if ((index >> (TREE_DEPTH - 1 - d)) % 2 != 0) begin
        pulse.features[d] = FEATURE_W'(($urandom_range(7) == 0) ? 0 : $urandom_range(FEATURE_MAX));
      end else begin
        pulse.features[d] = FEATURE_W'(-1 - int'($urandom_range(FEATURE_MAX)));
      end
    end
    return pulse;
  endfunction

  // Scores of a selected leaf index, summed here from the leaf image
  task automatic class_sums(input int bank, input int index, output longint sums[MODEL_CLASSES]);
    for (int k = 0; k < MODEL_CLASSES; k++) begin
      sums[k] = longint'(base_scores[bank][k]);
    end
    for (int t = 0; t < tree_counts[bank]; t++) begin
      sums[t%class_counts[bank]] += longint'(leaf_value(bank, t, index));
    end
  endtask

  function automatic longint best_other(input longint sums[MODEL_CLASSES], input int count);
    longint best;
    best = sums[1];
    for (int k = 2; k < count; k++) begin
      if (sums[k] > best) begin
        best = sums[k];
      end
    end
    return best;
  endfunction

  function automatic longint margin_of(input longint sums[MODEL_CLASSES], input int count);
    return (count == 1) ? sums[0] : sums[0] - best_other(sums, count);
  endfunction

  function automatic int winner_of(input longint sums[MODEL_CLASSES], input int count,
                                   input longint margin, input longint threshold);
    int winner;
    if (margin >= threshold) begin
      return 0;
    end
    winner = 1;
    for (int k = 2; k < count; k++) begin
      if (sums[k] > sums[winner]) begin
        winner = k;
      end
    end
    return winner;
  endfunction

  // ==========================================================================
  // Known-score pulses
  // ==========================================================================
  // Outcomes of the decision rule met by known-score pulses, by class count
  int unsigned at_threshold   [MODEL_CLASSES];
  int unsigned below_threshold[MODEL_CLASSES];
  int unsigned class0_tie     [MODEL_CLASSES];
  int unsigned best_tie       [MODEL_CLASSES][8];
  int unsigned lower_tie      [MODEL_CLASSES];
  int unsigned class0_test    [MODEL_CLASSES][MODEL_CLASSES][2];
  int unsigned pair_order     [MODEL_CLASSES][MODEL_CLASSES][3];
  int unsigned model_misses;
  longint      margin_high    [MODEL_CLASSES];
  longint      margin_low     [MODEL_CLASSES];

  task automatic clear_rule_counts();
    model_misses = 0;
    for (int n = 0; n < MODEL_CLASSES; n++) begin
      at_threshold[n]    = 0;
      below_threshold[n] = 0;
      class0_tie[n]      = 0;
      lower_tie[n]       = 0;
      margin_high[n]     = longint'(SCORE_MIN) - 1;
      margin_low[n]      = longint'(SCORE_MAX) + 1;
      for (int mask = 0; mask < 8; mask++) begin
        best_tie[n][mask] = 0;
      end
      for (int k = 0; k < MODEL_CLASSES; k++) begin
        class0_test[n][k] = '{0, 0};
        pair_order[n][k]  = '{0, 0, 0};
      end
    end
  endtask

  task automatic count_outcome(input longint sums[MODEL_CLASSES], input int count,
                               input longint margin, input longint threshold, input int winner);
    longint best;
    int     mask;
    int     ties;
    if (margin == threshold) begin
      at_threshold[count-1]++;
    end
    if (margin == threshold - 1) begin
      below_threshold[count-1]++;
    end
    // Class 0 tests s_0 - s_k >= threshold, and the other classes compare
    // in pairs
    if (count == 1) begin
      class0_test[0][0][sums[0] >= threshold]++;
      return;
    end
    for (int k = 1; k < count; k++) begin
      class0_test[count-1][k][sums[0] - sums[k] >= threshold]++;
      for (int j = 1; j < k; j++) begin
        pair_order[j][k][(sums[j] > sums[k]) ? 0 : (sums[j] == sums[k]) ? 1 : 2]++;
      end
    end
    best = best_other(sums, count);
    if (sums[0] == best) begin
      class0_tie[count-1]++;
    end
    if (winner == 0) begin
      return;
    end
    mask = 0;
    ties = 0;
    for (int k = 1; k < count; k++) begin
      if (sums[k] == best) begin
        mask |= 1 << (k - 1);
        ties++;
      end
    end
    if (ties >= 2) begin
      best_tie[count-1][mask]++;
    end
    for (int j = 1; j < count; j++) begin
      for (int k = j + 1; k < count; k++) begin
        if (sums[j] == sums[k] && sums[j] < best) begin
          lower_tie[count-1]++;
        end
      end
    end
  endtask

  // The model's decision is first checked against the rule applied here to
  // the summed scores, then the pulse is issued and checked at the port
  task automatic issue_known(input int bank, input int channel, input int index);
    pulse_t pulse;
    longint sums     [MODEL_CLASSES];
    longint margin;
    longint threshold;
    int     winner;
    int     class_id;
    int     model_margin;
    int     model_winner;
    int     model_class_id;

    pulse = select_pulse(channel, index);
    class_sums(bank, index, sums);
    margin    = margin_of(sums, class_counts[bank]);
    threshold = longint'(thresholds[bank][channel]);
    winner    = winner_of(sums, class_counts[bank], margin, threshold);
    if (pulse.features[FEAT_FLAGS][FLAG_SATURATED]) begin
      class_id = int'(CLASS_SATURATED);
    end else if (pulse.features[FEAT_FLAGS][FLAG_PILEUP]) begin
      class_id = int'(CLASS_PILEUP);
    end else begin
      class_id = class_maps[bank][winner];
    end

    model_class_id = evaluate(pulse, bank, model_margin, model_winner);
    if (longint'(model_margin) != margin || model_winner != winner || model_class_id != class_id)
        begin
      model_misses++;
      check(1'b0, $sformatf(
            "model gives margin %0d class %0d winner %0d, rule %0d %0d %0d (bank %0d n %0d T %0d index %0d)",
            model_margin,
            model_class_id,
            model_winner,
            margin,
            class_id,
            winner,
            bank,
            class_counts[bank],
            tree_counts[bank],
            index
            ));
    end
    if (margin > margin_high[class_counts[bank]-1]) begin
      margin_high[class_counts[bank]-1] = margin;
    end
    if (margin < margin_low[class_counts[bank]-1]) begin
      margin_low[class_counts[bank]-1] = margin;
    end
    if (!flag_decided(pulse)) begin
      count_outcome(sums, class_counts[bank], margin, threshold, winner);
    end
    issue_pulse(pulse, bank);
  endtask

  // ==========================================================================
  // Ties
  // ==========================================================================
  localparam int TIE_LEAF = 300;
  localparam int TIE_SPREAD = 6000;
  localparam int TIE_GAP = 3000;
  localparam int TIE_DELTA = 2000;

  int tie_targets[NUM_BANKS];
  int tie_variants[NUM_BANKS][MODEL_CLASSES];

  // Index 0 adds nothing, 1 and 2 add one and minus one per tree, 3 adds the
  // largest leaf and the others small random leaves, so every base score
  // stays in range
  task automatic fill_tie_leaves(input int bank);
    for (int t = 0; t < MAX_TREES; t++) begin
      for (int i = 0; i < LEAF_INDICES; i++) begin
        case (i)
          0: set_leaf(bank, t, i, 0);
          1: set_leaf(bank, t, i, 1);
          2: set_leaf(bank, t, i, -1);
          3: set_leaf(bank, t, i, TIE_LEAF);
          default: set_leaf(bank, t, i, int'($urandom_range(2 * TIE_LEAF)) - TIE_LEAF);
        endcase
      end
    end
  endtask

  function automatic int tie_patterns(input int count);
    return (count == 4) ? 6 : (count == 3) ? 3 : 1;
  endfunction

  // Scores at the target index: the best other classes tie at x in the
  // pattern, and s_0 = x + delta gives m = delta
  task automatic tie_setup(input int bank, input int count, input int trees);
    longint wanted  [MODEL_CLASSES];
    longint leaves  [MODEL_CLASSES];
    longint x;
    longint margin;
    int     variant;
    int     pattern;
    int     target;

    write_tree_count(bank, trees);
    class_counts[bank] = count;
    next_map(bank);
    variant = tie_variants[bank][count-1];
    tie_variants[bank][count-1]++;
    pattern = variant % tie_patterns(count);
    target  = $urandom_range(LEAF_INDICES - 1);
    if (variant % 5 == 0) begin
      target = variant % 4;
    end
    tie_targets[bank] = target;

    x = longint'($urandom_range(2 * TIE_SPREAD)) - longint'(TIE_SPREAD);
    for (int k = 1; k < MODEL_CLASSES; k++) begin
      wanted[k] = x - 1 - longint'($urandom_range(TIE_GAP - 1));
    end
    case (count)
      2: wanted[1] = x;
      3: begin
        case (pattern)
          0: begin
            wanted[1] = x;
            wanted[2] = x;
          end
          1: wanted[2] = x;
          default: begin
            wanted[1] = x;
            wanted[2] = x - 1;
          end
        endcase
      end
      4: begin
        case (pattern)
          0: begin
            wanted[1] = x;
            wanted[2] = x;
          end
          1: begin
            wanted[1] = x;
            wanted[3] = x;
          end
          2: begin
            wanted[2] = x;
            wanted[3] = x;
          end
          3: begin
            wanted[1] = x;
            wanted[2] = x;
            wanted[3] = x;
          end
          4: begin
            wanted[2] = wanted[1];
            wanted[3] = x;
          end
          default: begin
            wanted[1] = x;
            wanted[3] = wanted[2];
          end
        endcase
      end
      default: ;
    endcase
    case ((variant / tie_patterns(count)) % 3)
      0: wanted[0] = x;
      1: wanted[0] = x + (($urandom_range(1) != 0) ? 1 : -1);
      default: wanted[0] = x + longint'($urandom_range(2 * TIE_DELTA)) - longint'(TIE_DELTA);
    endcase
    margin = (count == 1) ? wanted[0] : wanted[0] - x;

    for (int k = 0; k < MODEL_CLASSES; k++) begin
      base_scores[bank][k] = 0;
    end
    class_sums(bank, target, leaves);
    for (int k = 0; k < MODEL_CLASSES; k++) begin
      if (k < count) begin
        base_scores[bank][k] = int'(wanted[k] - leaves[k]);
        check(base_scores[bank][k] >= LEAF_MIN && base_scores[bank][k] <= LEAF_MAX, $sformatf(
              "tie base score %0d out of range", base_scores[bank][k]));
      end else begin
        base_scores[bank][k] = random_base_wide();
      end
    end
    write_classes(bank);

    // Thresholds at m, one above m (m one below) and one below m
    for (int c = 0; c < NUM_CHAN; c++) begin
      case (c % 4)
        0: write_threshold(bank, c, int'(margin));
        1: write_threshold(bank, c, int'(margin) + 1);
        2: write_threshold(bank, c, int'(margin) - 1);
        default: write_threshold(bank, c, int'(margin) + int'($urandom_range(10)) - 5);
      endcase
    end
  endtask

  localparam int TIE_TREE_CHOICES = 11;
  localparam int TIE_ROUNDS = 72;
  localparam int TIE_PULSES = 48;

  function automatic int tie_trees(input int choice);
    case (choice % TIE_TREE_CHOICES)
      0: return 1;
      1: return 2;
      2: return 3;
      3: return 4;
      4: return 5;
      5: return 6;
      6: return 7;
      7: return 9;
      8: return 12;
      9: return 31;
      default: return MAX_TREES;
    endcase
  endfunction

  task automatic tie_round(input int round);
    int bank;
    int index;
    tie_setup(0, 1 + round % MODEL_CLASSES, tie_trees(round + round / MODEL_CLASSES));
    tie_setup(1, 1 + (round + 1) % MODEL_CLASSES, tie_trees(3 * round + 5));
    set_tree_max();
    for (int i = 0; i < TIE_PULSES; i++) begin
      bank  = $urandom_range(1);
      index = ($urandom_range(3) != 0) ? tie_targets[bank] : $urandom_range(LEAF_INDICES - 1);
      if ($urandom_range(7) == 0) begin
        idle_cycles($urandom_range(30, 1));
      end
      issue_known(bank, $urandom_range(NUM_CHAN - 1), index);
    end
    drain();
  endtask

  task automatic check_tie_counts();
    for (int n = 1; n <= MODEL_CLASSES; n++) begin
      check(at_threshold[n-1] > 0, $sformatf("n %0d: no margin at the threshold", n));
      check(below_threshold[n-1] > 0, $sformatf("n %0d: no margin one below the threshold", n));
      if (n >= 2) begin
        check(class0_tie[n-1] > 0, $sformatf("n %0d: s_0 never tied the best other class", n));
      end
    end
    check(best_tie[2][3] > 0, "n 3: classes 1 and 2 never tied best");
    check(best_tie[3][3] > 0, "n 4: classes 1 and 2 never tied best");
    check(best_tie[3][5] > 0, "n 4: classes 1 and 3 never tied best");
    check(best_tie[3][6] > 0, "n 4: classes 2 and 3 never tied best");
    check(best_tie[3][7] > 0, "n 4: classes 1, 2 and 3 never tied best");
    check(lower_tie[3] > 0, "n 4: no tie below the best other class");
    for (int n = 1; n <= MODEL_CLASSES; n++) begin
      for (int k = (n == 1) ? 0 : 1; k < n; k++) begin
        check(class0_test[n-1][k][0] > 0 && class0_test[n-1][k][1] > 0, $sformatf(
              "n %0d: the test of class 0 against class %0d did not take both outcomes", n, k));
      end
    end
    for (int k = 2; k < MODEL_CLASSES; k++) begin
      for (int j = 1; j < k; j++) begin
        check(pair_order[j][k][0] > 0 && pair_order[j][k][1] > 0 && pair_order[j][k][2] > 0,
              $sformatf("classes %0d and %0d did not compare greater, equal and less", j, k));
      end
    end
    for (int n = 1; n <= MODEL_CLASSES; n++) begin
      $display("n %0d: at threshold %0d, one below %0d, s_0 tie %0d, best ties %0d %0d %0d %0d, lower ties %0d",
               n, at_threshold[n-1], below_threshold[n-1], class0_tie[n-1], best_tie[n-1][3],
               best_tie[n-1][5], best_tie[n-1][6], best_tie[n-1][7], lower_tie[n-1]);
    end
  endtask

  // ==========================================================================
  // Extreme leaves
  // ==========================================================================
  // Leaf index {mode, pattern}: tree t takes the largest leaf when bit
  // key(t) of the pattern is set and the smallest otherwise, with key
  // t mod 4, t mod 3, t mod 2 or 0 for modes 0 to 3. The mode that matches
  // n_b gives each model class its own sign.
  task automatic fill_extreme_leaves(input int bank);
    int key;
    for (int t = 0; t < MAX_TREES; t++) begin
      for (int i = 0; i < LEAF_INDICES; i++) begin
        case (i / 16)
          0: key = t % 4;
          1: key = t % 3;
          2: key = t % 2;
          default: key = 0;
        endcase
        set_leaf(bank, t, i, ((i >> key) % 2 != 0) ? LEAF_MAX : LEAF_MIN);
      end
    end
  endtask

  localparam int EXTREME_ROUNDS = 30;

  // Round r gives bank 0 the class count and base score signs of entry r and
  // bank 1 those of entry 29 - r
  task automatic extreme_entry(input int entry, output int count, output int signs);
    if (entry < 2) begin
      count = 1;
      signs = entry;
    end else if (entry < 6) begin
      count = 2;
      signs = entry - 2;
    end else if (entry < 14) begin
      count = 3;
      signs = entry - 6;
    end else begin
      count = 4;
      signs = entry - 14;
    end
  endtask

  task automatic extreme_setup(input int bank, input int entry);
    longint sums  [MODEL_CLASSES];
    longint margin;
    longint high;
    longint low;
    int     count;
    int     signs;

    extreme_entry(entry, count, signs);
    write_tree_count(bank, MAX_TREES);
    class_counts[bank] = count;
    next_map(bank);
    for (int k = 0; k < MODEL_CLASSES; k++) begin
      if (k < count) begin
        base_scores[bank][k] = ((signs >> k) % 2 != 0) ? LEAF_MAX : LEAF_MIN;
      end else begin
        base_scores[bank][k] = ($urandom_range(1) != 0) ? LEAF_MAX : LEAF_MIN;
      end
    end
    write_classes(bank);

    high = longint'(SCORE_MIN);
    low  = longint'(SCORE_MAX);
    for (int i = 0; i < LEAF_INDICES; i++) begin
      class_sums(bank, i, sums);
      margin = margin_of(sums, count);
      high   = (margin > high) ? margin : high;
      low    = (margin < low) ? margin : low;
    end
    for (int c = 0; c < NUM_CHAN; c++) begin
      case (c % 8)
        0: write_threshold(bank, c, SCORE_MIN);
        1: write_threshold(bank, c, SCORE_MAX);
        2: write_threshold(bank, c, int'(high));
        3: write_threshold(bank, c, int'(high) + 1);
        4: write_threshold(bank, c, int'(low));
        5: write_threshold(bank, c, int'(low) + 1);
        6: write_threshold(bank, c, 0);
        default: write_threshold(bank, c, random_threshold_wide());
      endcase
    end
  endtask

  // Every index of both banks once, in random order
  task automatic extreme_round(input int round);
    int order[2*LEAF_INDICES];
    extreme_setup(0, round);
    extreme_setup(1, EXTREME_ROUNDS - 1 - round);
    set_tree_max();
    for (int i = 0; i < 2 * LEAF_INDICES; i++) begin
      order[i] = i;
    end
    for (int i = 2 * LEAF_INDICES - 1; i > 0; i--) begin
      int j;
      int swap;
      j        = $urandom_range(i);
      swap     = order[i];
      order[i] = order[j];
      order[j] = swap;
    end
    for (int i = 0; i < 2 * LEAF_INDICES; i++) begin
      issue_known(order[i] / LEAF_INDICES, $urandom_range(NUM_CHAN - 1), order[i] % LEAF_INDICES);
    end
    drain();
  endtask

  // Largest and smallest margins at T = 64, from the tree counts of the classes
  task automatic check_margin_range();
    longint counts[MODEL_CLASSES];
    longint fewest;
    longint most;
    longint high;
    longint low;
    int     share;
    for (int n = 1; n <= MODEL_CLASSES; n++) begin
      for (int k = 0; k < n; k++) begin
        share     = (int'(MAX_TREES) - k + n - 1) / n;
        counts[k] = longint'(share);
      end
      if (n == 1) begin
        high = longint'(LEAF_MAX) * (counts[0] + 1);
        low  = longint'(LEAF_MIN) * (counts[0] + 1);
      end else begin
        fewest = counts[1];
        most   = counts[1];
        for (int k = 2; k < n; k++) begin
          fewest = (counts[k] < fewest) ? counts[k] : fewest;
          most   = (counts[k] > most) ? counts[k] : most;
        end
        high = longint'(LEAF_MAX) * (counts[0] + 1) - longint'(LEAF_MIN) * (fewest + 1);
        low  = longint'(LEAF_MIN) * (counts[0] + 1) - longint'(LEAF_MAX) * (most + 1);
      end
      check(margin_high[n-1] == high, $sformatf(
            "n %0d: largest margin %0d, reachable %0d", n, margin_high[n-1], high));
      check(margin_low[n-1] == low, $sformatf(
            "n %0d: smallest margin %0d, reachable %0d", n, margin_low[n-1], low));
      $display("n %0d: margins %0d to %0d", n, margin_low[n-1], margin_high[n-1]);
    end
  endtask

  // ==========================================================================
  // Trained model and recorded decisions
  // ==========================================================================
  localparam int WINDOW_BASE = 'h8000;
  localparam int WINDOW_TREE = 'h200;
  localparam int WINDOW_LEAVES = 'h100;

  int loaded_trees[NUM_BANKS];

  // One write of a model file, to the ports and the model
  task automatic apply_write(input int addr, input logic [APB_DATA_W-1:0] data, inout int bank);
    int offset;
    int tree;
    int word;
    int channel;
    if (addr >= WINDOW_BASE) begin
      offset = addr - WINDOW_BASE;
      tree   = offset / WINDOW_TREE;
      offset = offset % WINDOW_TREE;
      word   = (offset < WINDOW_LEAVES) ? offset / 4 : LEAF_WORD + (offset - WINDOW_LEAVES) / 4;
      if (word < LEAF_WORD) begin
        node_image[bank][tree][word] = data[NODE_W-1:0];
      end else begin
        leaf_image[bank][tree][word-LEAF_WORD] = data;
      end
      model_write(bank, tree, word, data);
      loaded_trees[bank] = (tree + 1 > loaded_trees[bank]) ? tree + 1 : loaded_trees[bank];
      return;
    end
    channel = (addr - REG_CHANNEL) / CHANNEL_STRIDE;
    case (addr)
      REG_BANK_SEL: begin
        bank = int'(data[0]);
        register_write(REG_BANK_SEL, bank);
      end
      REG_TREE_MAX: begin
        global_cfg.tree_max = TREE_COUNT_W'(data);
        register_write(REG_TREE_MAX, data);
      end
      REG_MODEL: write_tree_count(bank, int'(data[TREE_COUNT_W-1:0]));
      REG_CLASSES: begin
        class_counts[bank] = int'(data[2:0]);
        for (int k = 0; k < MODEL_CLASSES; k++) begin
          class_maps[bank][k] = int'(data[8+2*k+:2]);
        end
        write_classes(bank);
      end
      REG_BASE_SCORE, REG_BASE_SCORE_1, REG_BASE_SCORE_1 + 4, REG_BASE_SCORE_1 + 8: begin
        base_scores[bank][(addr == REG_BASE_SCORE) ? 0 : (addr - REG_BASE_SCORE_1) / 4 + 1] =
            int'($signed(data[BASE_SCORE_W-1:0]));
        write_classes(bank);
      end
      default: begin
        if (addr >= REG_CHANNEL && channel < int'(NUM_CHAN) &&
            addr == REG_CHANNEL + CHANNEL_STRIDE * channel + CH_SCORE_THRESHOLD) begin
          write_threshold(bank, channel, int'($signed(data[SCORE_W-1:0])));
        end else begin
          check(1'b0, $sformatf("model file writes %08h to register %04h", data, addr));
        end
      end
    endcase
  endtask

  // Model file of "ADDR DATA" lines in hexadecimal, # comments
  task automatic load_model_file(input string path);
    int                    file;
    string                 text;
    int                    addr;
    logic [APB_DATA_W-1:0] data;
    int                    bank;
    int                    writes;
    bank   = 0;
    writes = 0;
    loaded_trees[0] = 0;
    loaded_trees[1] = 0;
    file = $fopen(path, "r");
    check(file != 0, $sformatf("model file %s not found", path));
    if (file == 0) begin
      return;
    end
    while ($fgets(
        text, file
    ) > 0) begin
      for (int i = 0; i < text.len(); i++) begin
        if (text[i] == "#") begin
          text = text.substr(0, i - 1);
          break;
        end
      end
      if ($sscanf(text, "%h %h", addr, data) == 2) begin
        apply_write(addr, data, bank);
        writes++;
      end
    end
    $fclose(file);
    check(writes > 0, $sformatf("no write in model file %s", path));
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (loaded_trees[b] > 0) begin
        read_back(b, loaded_trees[b], 1'b0);
      end
    end
  endtask

  int record_file;

  // Channel, class, margin, features 0 to 7 and the winning model class
  // Every field is copied to an int before it is printed, because Verilator
  // printed wrong values for fields of the struct argument
  task automatic record_decision(input decision_t seen);
    int values[NUM_FEATURES+4];
    values[0] = int'(seen.pulse.channel);
    values[1] = int'(seen.class_id);
    values[2] = int'(seen.score);
    for (int f = 0; f < NUM_FEATURES; f++) begin
      values[3+f] = int'(seen.pulse.features[f]);
    end
    values[NUM_FEATURES+3] = int'(seen.model_class);
    $fwrite(record_file, "%0d", values[0]);
    for (int i = 1; i < NUM_FEATURES + 4; i++) begin
      $fwrite(record_file, " %0d", values[i]);
    end
    $fwrite(record_file, "\n");
  endtask

  // Pulses of the vector file back to back on bank 0, spread over the channels
  task automatic vector_pulses(input string path, output int unsigned count);
    int     file;
    string  text;
    int     values [NUM_FEATURES];
    pulse_t pulse;
    count = 0;
    file  = $fopen(path, "r");
    check(file != 0, $sformatf("vector file %s not found", path));
    if (file == 0) begin
      return;
    end
    while ($fgets(
        text, file
    ) > 0) begin
      if ($sscanf(text, "%d %d %d %d %d %d %d %d", values[0], values[1], values[2], values[3],
                  values[4], values[5], values[6], values[7]) != NUM_FEATURES) begin
        check(1'b0, $sformatf("vector line not understood: %s", text));
        continue;
      end
      pulse = random_pulse(count % NUM_CHAN);
      for (int f = 0; f < NUM_FEATURES; f++) begin
        pulse.features[f] = FEATURE_W'(values[f]);
      end
      issue_pulse(pulse, 0);
      count++;
    end
    $fclose(file);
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
