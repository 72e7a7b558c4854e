// ============================================================================
// tb_cm_tree_registers.svh : model window, model contents and bank configuration
// ============================================================================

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
