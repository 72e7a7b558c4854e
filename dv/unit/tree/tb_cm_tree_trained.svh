// ============================================================================
// tb_cm_tree_trained.svh : trained model, recorded decisions and ratio log
// ============================================================================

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
