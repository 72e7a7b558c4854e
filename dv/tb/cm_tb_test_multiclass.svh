// ============================================================================
// cm_tb_test_multiclass.svh : multi-class model tests
// ============================================================================

  localparam string MULTICLASS_TRAINED = "model_multiclass.apb";
  localparam string MULTICLASS_RANDOM  = "model_random_C4_T22.apb";

  // ==========================================================================
  // Class page of a bank
  // ==========================================================================
  // Word 0 is CLASSES, words 1 to 3 are BASE_SCORE_1 to BASE_SCORE_3
  localparam int CLASS_WORDS = 4;

  int unsigned class_page[NUM_BANKS][CLASS_WORDS];

  function automatic int class_addr(int index);
    return index == 0 ? REG_CLASSES : REG_BASE_SCORE_1 + 4 * (index - 1);
  endfunction

  function automatic int unsigned class_fields(int index);
    return index == 0 ? CLASSES_FIELDS : 'h0000_FFFF;
  endfunction

  function automatic int base_score_addr(int model_class);
    return model_class == 0 ? REG_BASE_SCORE : class_addr(model_class);
  endfunction

  function automatic int unsigned classes_word(int count, int unsigned map);
    return (map << 8) | count;
  endfunction

  function automatic void class_page_reset();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      class_page[bank] = '{CLASSES_RESET, 0, 0, 0};
    end
  endfunction

  task automatic class_page_expect(input int bank, input string what);
    for (int index = 0; index < CLASS_WORDS; index++) begin
      regs_check(class_addr(index), class_page[bank][index],
                 $sformatf("%s, bank %0d register 0x%03h", what, bank, class_addr(index)));
    end
  endtask

  task automatic class_write(input int bank, input int index, input int unsigned data,
                             input int strb, input bit idle, input string what);
    regs_write(class_addr(index), data, strb, idle, 1'b0, what);
    class_page[bank][index] = strobe_merge(class_page[bank][index], data, strb) & class_fields(index);
  endtask

  // Refused with PSLVERR and CFG_ERROR, the register read back unchanged
  task automatic class_refuse(input int bank, input int index, input int unsigned data,
                              input int strb, input bit idle, input string what);
    irq_clear_all();
    regs_write(class_addr(index), data, strb, idle, 1'b1, what);
    irq_expect(IRQ_CFG_ERROR, 1'b1, what);
    regs_check(class_addr(index), class_page[bank][index], {what, ", value kept"});
  endtask

  // Every CLASSES value out of range, at any strobes that bring it in
  task automatic class_range_refusals(input int bank, input bit idle, input string label);
    int counts[3] = '{0, 5, 7};
    int unsigned legal;
    legal = class_page[bank][0];
    foreach (counts[index]) begin
      class_refuse(bank, 0, (legal & ~'h7) | counts[index], 'hF, idle,
                   $sformatf("%s: N %0d", label, counts[index]));
    end
    class_refuse(bank, 0, 'hFFFF_FF00, 'h1, idle, $sformatf("%s: N 0 in byte 0 alone", label));
    for (int model_class = 0; model_class < MODEL_CLASSES; model_class++) begin
      int unsigned field;
      field = 32'h3 << (8 + 2 * model_class);
      class_refuse(bank, 0, legal | field, 'hF, idle,
                   $sformatf("%s: MAP_%0d saturated", label, model_class));
      class_refuse(bank, 0, (legal & ~'hFF) | field, 'h2, idle,
                   $sformatf("%s: MAP_%0d saturated in byte 1 alone", label, model_class));
    end
  endtask

  // ==========================================================================
  // Class registers
  // ==========================================================================
  task automatic classes_idle(input int bank);
    string label;
    label = $sformatf("bank %0d idle", bank);
    cm_tb.u_apb.write(REG_BANK_SEL, bank);
    class_page_expect(bank, {label, " reset value"});
    regs_check(REG_BASE_SCORE, 0, {label, " BASE_SCORE reset value"});
    regs_check(REG_MODEL, 1, {label, " MODEL reset value"});
    class_range_refusals(bank, 1'b1, label);

    // Every count, fields beyond 15:0 and 2:0 ignored
    for (int count = 1; count <= MODEL_CLASSES; count++) begin
      class_write(bank, 0, 'hFFFF_00F8 | classes_word(count, 'h96), 'hF, 1'b1,
                  $sformatf("%s: N %0d", label, count));
      class_page_expect(bank, $sformatf("%s: N %0d", label, count));
    end

    // Range checks see the merged word
    class_write(bank, 0, classes_word(0, 'h2A), 'h2, 1'b1, {label, ": maps in byte 1, N 0 unstrobed"});
    class_write(bank, 0, 'h0000_C000, 'h0, 1'b1, {label, ": saturated map without strobes"});
    class_write(bank, 0, classes_word(2 + bank, 'h12), 'h1, 1'b1, {label, ": N in byte 0"});
    class_page_expect(bank, {label, " after strobed writes"});

    // Base scores of classes 1 to 3, with merges
    for (int index = 1; index < CLASS_WORDS; index++) begin
      class_write(bank, index, 'hDEAD_8000 | (16 * bank + index), 'hF, 1'b1,
                  $sformatf("%s: BASE_SCORE_%0d", label, index));
      class_write(bank, index, 'h0000_7F00, 'h2, 1'b1,
                  $sformatf("%s: BASE_SCORE_%0d high byte", label, index));
    end
    class_page_expect(bank, {label, " after base score writes"});
  endtask

  task automatic multiclass_registers();
    boot();
    class_page_reset();
    regs_accepted = 0;
    regs_refused  = 0;
    regs_check(REG_VERSION, 'h0006_0000, "VERSION");
    for (int bank = 0; bank < NUM_BANKS; bank++) classes_idle(bank);
    cm_tb.u_apb.write(REG_BANK_SEL, 0);
    class_page_expect(0, "bank 0 after bank 1 was written");

    // Bank 0 runs two classes on one tree, so class 1 keeps its base score
    generator_defaults();
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels(16'h0003);
    load_model("model_one_tree.apb");
    class_write(0, 0, classes_word(2, 'h21), 'hF, 1'b1, "bank 0 two classes");
    class_write(0, 1, 'h0000_0040, 'hF, 1'b1, "bank 0 BASE_SCORE_1");
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h4000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 70, 70, 6);
    start_run();
    host_start(6000);
    samples(80);

    // Active bank: reads accepted, every write refused
    fire(0, 1.0, amplitude(400, 5000), coin());
    class_page_expect(0, "active bank while running");
    for (int index = 0; index < CLASS_WORDS; index++) begin
      class_refuse(0, index, index == 0 ? classes_word(3, 'h21) : 'h1111, 'hF, 1'b0,
                   $sformatf("active bank register 0x%03h while running", class_addr(index)));
    end
    class_range_refusals(0, 1'b0, "active bank while running");
    samples(200);

    // Standby bank without a swap armed: written and read back
    fire(1, 1.0, amplitude(400, 5000), coin());
    cm_tb.u_apb.write(REG_BANK_SEL, 1);
    class_page_expect(1, "standby bank while running");
    class_write(1, 0, classes_word(4, 'h96), 'hF, 1'b0, "standby CLASSES while running");
    for (int index = 1; index < CLASS_WORDS; index++) begin
      class_write(1, index, 'h0000_0100 * index + 'h21, 'hF, 1'b0,
                  $sformatf("standby BASE_SCORE_%0d while running", index));
    end
    class_page_expect(1, "standby bank written while running");
    class_range_refusals(1, 1'b0, "standby bank while running");
    samples(200);

    // Standby bank while a swap is armed: reads accepted, writes refused
    fire(0, 1.0, amplitude(400, 5000), coin());
    regs_write(REG_SWAP_LO, 32'(tb_edge + 1_000_000), 'hF, 1'b0, 1'b0, "SWAP_LO far ahead");
    regs_write(REG_SWAP_HI, 0, 'hF, 1'b0, 1'b0, "SWAP_HI far ahead");
    regs_write(REG_SWAP_CTRL, 1, 'hF, 1'b0, 1'b0, "ARM far ahead");
    class_page_expect(1, "standby bank while armed");
    for (int index = 0; index < CLASS_WORDS; index++) begin
      class_refuse(1, index, index == 0 ? classes_word(1, 'h21) : 'h2222, 'hF, 1'b0,
                   $sformatf("standby register 0x%03h while armed", class_addr(index)));
    end
    regs_write(REG_SWAP_CTRL, 0, 'hF, 1'b0, 1'b0, "disarm");
    regs_check(REG_SWAP_CTRL, 0, "disarm");
    regs_check(REG_BANK_STATUS, 'h10, "BANK_STATUS after the disarm");
    cm_tb.u_apb.write(REG_BANK_SEL, 0);
    samples(200);

    host_stop();
    stop_run("multiclass_registers", 1'b0);
    class_page_expect(0, "active bank after the run");
    cm_tb.u_apb.write(REG_BANK_SEL, 1);
    class_page_expect(1, "standby bank after the run");
    tb_note($sformatf("multiclass_registers: %0d writes accepted, %0d refused", regs_accepted,
                      regs_refused));

    // Reset restores both pages
    cm_tb.apply_reset(8);
    boot();
    class_page_reset();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cm_tb.u_apb.write(REG_BANK_SEL, bank);
      class_page_expect(bank, $sformatf("bank %0d after reset", bank));
      regs_check(REG_BASE_SCORE, 0, $sformatf("bank %0d BASE_SCORE after reset", bank));
    end
  endtask

  // ==========================================================================
  // Decisions of hand-built models
  // ==========================================================================
  // Every node of a tree's rightmost path tests feature 0 against -2^20,
  // which every value meets, so each tree adds the high leaf of pair 31 and
  // the scores are fixed by the table. Channel 0 takes the row's threshold,
  // channel 1 one above it, and channel 2 the row's threshold with saturated
  // pulses.
  localparam int          DECISION_CASES = 12;
  localparam int unsigned NODE_ALWAYS    = 'h0010_0000;

  int decision_count[DECISION_CASES]     = '{1, 1, 2, 3, 3, 3, 4, 4, 4, 4, 2, 2};
  int decision_trees[DECISION_CASES]     = '{1, 3, 2, 3, 6, 2, 8, 4, 4, 5, 3, 64};
  int decision_base[DECISION_CASES][4]   = '{'{60, 0, 0, 0}, '{-30, 0, 0, 0}, '{20, -10, 0, 0},
                                             '{5, 0, 0, 0}, '{0, 0, 0, 0}, '{0, 0, 500, 0},
                                             '{0, 0, 0, 0}, '{-100, 70, 70, 70},
                                             '{0, 10, 60, 60}, '{0, 0, 0, 0}, '{-50, -20, 0, 0},
                                             '{32767, -32768, 0, 0}};
  int decision_leaf[DECISION_CASES][4]   = '{'{40, 0, 0, 0}, '{10, 0, 0, 0}, '{30, 40, 0, 0},
                                             '{0, 40, 40, 0}, '{3, 5, 15, 0}, '{100, 200, 0, 0},
                                             '{1, 5, 5, 9}, '{0, 0, 0, 0}, '{10, 0, 0, 0},
                                             '{30, 10, 20, 25}, '{-5, 10, 0, 0},
                                             '{32767, -32768, 0, 0}};
  int decision_threshold[DECISION_CASES] = '{100, 0, 20, -35, -24, -400, -16, -170, -50, 35, -50,
                                             2162655};
  int decision_map[DECISION_CASES]       = '{'h21, 'h21, 'h96, 'h24, 'h21, 'h12, 'h96, 'h21, 'h21,
                                             'h24, 'h21, 'h96};

  // Scores by the specification's sum, margin and winner
  task automatic decision_expect(input int row, input int threshold, output int margin,
                                 output int winner, output bit tie);
    int score[4];
    int best;
    int count;
    count = decision_count[row];
    for (int k = 0; k < 4; k++) score[k] = decision_base[row][k];
    for (int tree = 0; tree < decision_trees[row]; tree++) begin
      score[tree % count] += decision_leaf[row][tree % count];
    end
    best = 0;
    for (int k = 1; k < count; k++) if (k == 1 || score[k] > best) best = score[k];
    margin = score[0] - best;
    tie    = 1'b0;
    if (margin >= threshold) begin
      winner = 0;
    end else begin
      winner = 1;
      for (int k = 2; k < count; k++) if (score[k] > score[winner]) winner = k;
      for (int k = 1; k < count; k++) if (k != winner && score[k] == score[winner]) tie = 1'b1;
    end
  endtask

  task automatic decision_load(input int row);
    int unsigned leaf;
    set_trees(decision_trees[row]);
    for (int tree = 0; tree < decision_trees[row]; tree++) begin
      int base;
      base = MODEL_WINDOW + MODEL_TREE_STRIDE * tree;
      for (int level = 0; level < 6; level++) begin
        cm_tb.u_apb.write(base + 4 * ((2 << level) - 2), NODE_ALWAYS);
      end
      leaf = decision_leaf[row][tree % decision_count[row]] & 'hFFFF;
      cm_tb.u_apb.write(base + MODEL_LEAF_OFFSET + 4 * 31, (leaf << 16) | leaf);
    end
    for (int k = 0; k < 4; k++) cm_tb.u_apb.write(base_score_addr(k), decision_base[row][k] & 'hFFFF);
    cm_tb.u_apb.write(REG_CLASSES, classes_word(decision_count[row], decision_map[row]));
    for (int ch = 0; ch < 3; ch++) begin
      cm_tb.u_apb.write(ch_reg(ch, CH_SCORE_THRESHOLD),
                        (decision_threshold[row] + (ch == 1 ? 1 : 0)) & 'hFF_FFFF);
    end
  endtask

  // Each record against the table, and the model's own evaluation of its features
  task automatic decision_check(input int row, ref int checked, ref int ties);
    int margin;
    int winner;
    bit tie;
    int expected_class;
    foreach (cm_tb.u_ring.records[index]) begin
      logic [63:0] word0;
      logic [20:0] flags;
      int          ch;
      int          features[8];
      int          model_margin;
      int          model_class;
      string       what;
      word0 = cm_tb.u_ring.records[index].entry[0];
      flags = cm_tb.u_ring.records[index].entry[4][41:21];
      ch    = int'(word0[3:0]);
      decision_expect(row, decision_threshold[row] + (ch == 1 ? 1 : 0), margin, winner, tie);
      if (flags[FLAG_SATURATED]) expected_class = int'(CLASS_SATURATED);
      else if (flags[FLAG_PILEUP]) expected_class = int'(CLASS_PILEUP);
      else expected_class = (decision_map[row] >> (2 * winner)) & 3;
      what = $sformatf("multiclass_decisions row %0d, channel %0d", row, ch);
      if (int'($signed(word0[47:24])) != margin || int'(word0[62:61]) != winner
          || int'(word0[5:4]) != expected_class) begin
        tb_error($sformatf("%s: record has score %0d, model class %0d, class %0d; expected %0d, %0d, %0d",
                           what, $signed(word0[47:24]), word0[62:61], word0[5:4], margin, winner,
                           expected_class));
      end else begin
        checked++;
        if (tie) begin
          ties++;
          cm_tb.u_cover.u_multiclass.sample(-1, MULTICLASS_TIE);
        end
      end
      features[0] = int'($signed(cm_tb.u_ring.records[index].entry[2][20:0]));
      features[1] = int'($signed(cm_tb.u_ring.records[index].entry[2][41:21]));
      features[2] = int'($signed(cm_tb.u_ring.records[index].entry[2][62:42]));
      features[3] = int'($signed(cm_tb.u_ring.records[index].entry[3][20:0]));
      features[4] = int'($signed(cm_tb.u_ring.records[index].entry[3][41:21]));
      features[5] = int'($signed(cm_tb.u_ring.records[index].entry[3][62:42]));
      features[6] = int'($signed(cm_tb.u_ring.records[index].entry[4][20:0]));
      features[7] = int'($signed(flags));
      void'(cm_model_eval_multi(features, ch, 0, model_margin, model_class));
      if (model_margin != margin || model_class != winner) begin
        tb_error($sformatf("%s: model evaluates margin %0d, model class %0d; expected %0d, %0d", what,
                           model_margin, model_class, margin, winner));
      end
    end
  endtask

  task automatic multiclass_decisions();
    int checked;
    int ties;
    boot();
    generator_defaults();
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels(16'h0007);
    cm_tb.u_ring.configure(RING_ADDR, 'h4000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 70, 70, 6);
    checked = 0;
    ties    = 0;
    for (int row = 0; row < DECISION_CASES; row++) begin
      string label;
      label = $sformatf("multiclass_decisions row %0d (n %0d, T %0d)", row, decision_count[row],
                        decision_trees[row]);
      decision_load(row);
      safe_latency();
      start_run();
      samples(80);

      // Each channel's pulses stay outside its dead time, which grows with T_max
      for (int index = 0; index < 6; index++) begin
        fire(index % 2, 1.0, amplitude(400, 5000), coin());
        samples(prng_range(prng, 150, 250) + 8 * decision_trees[row]);
      end
      fire(2, 1.0, 20000.0, coin());
      samples(300);
      stop_run(label, 1'b0);
      decision_check(row, checked, ties);
    end
    tb_note($sformatf("multiclass_decisions: %0d records as the table gives, %0d decided by a tie",
                      checked, ties));
    if (checked != 7 * DECISION_CASES) begin
      tb_error($sformatf("multiclass_decisions: %0d records checked, %0d pulses fired", checked,
                         7 * DECISION_CASES));
    end
  endtask

  // ==========================================================================
  // Record counts by bank and model class
  // ==========================================================================
  task automatic class_counts(input string label);
    int counts[NUM_BANKS][MODEL_CLASSES];
    counts = '{default: 0};
    foreach (cm_tb.u_ring.records[index]) begin
      counts[cm_tb.u_ring.records[index].entry[0][6]][cm_tb.u_ring.records[index].entry[0][62:61]]++;
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      tb_note($sformatf("%s: bank %0d records of model classes 0 to 3: %0d %0d %0d %0d", label, bank,
                        counts[bank][0], counts[bank][1], counts[bank][2], counts[bank][3]));
    end
  endtask

  // ==========================================================================
  // Sustained rate across two swaps of multi-class banks
  // ==========================================================================
  task automatic multiclass_sustained(input int microseconds);
    swap_sustained("multiclass_sustained", microseconds, MULTICLASS_TRAINED, MULTICLASS_RANDOM, "");
    class_counts("multiclass_sustained");
  endtask

  // ==========================================================================
  // Disarm at the swap edge under traffic
  // ==========================================================================
  // The disarm write is timed by the latency of the arming write just before
  // it, and an offset that the bus missed is tried again.
  task automatic host_edge();
    @(posedge cm_tb.clk);
    #(AT_HOST);
  endtask

  task automatic multiclass_disarm_race();
    longint offsets[5] = '{-3, -2, -1, 0, 1};
    bit     done[5];
    int     remaining;
    int     counts[2];
    string  label;
    label = "multiclass_disarm_race";
    boot();
    swap_reset();
    generator_defaults();
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels('1);
    load_model(MULTICLASS_TRAINED);
    bank_trees[0] = tree_count;
    load_bank(1, MULTICLASS_RANDOM, 1'b0);
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h40000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 80, 80, 4);
    start_run();
    samples(80);
    pg_set(-1, "rate_cps", 200.0e3);
    samples(2000);

    done      = '{default: 1'b0};
    remaining = 5;
    for (int attempt = 0; attempt < 20 && remaining > 0; attempt++) begin
      int          slot;
      longint      swap_time;
      longint      armed;
      longint      latency_write;
      longint      disarmed;
      longint      offset;
      bit          error;
      bit          swapped;
      int unsigned value;
      string       what;
      slot = 0;
      while (done[slot]) slot++;

      // Arm, then disarm timed to complete at e_s + offset
      host_edge();
      swap_time = tb_edge + 600;
      cm_tb.u_apb.write_known(REG_SWAP_LO, swap_time[31:0], 'hF, 1'b0, error);
      cm_tb.u_apb.write_known(REG_SWAP_HI, 32'(swap_time[47:32]), 'hF, 1'b0, error);
      host_edge();
      armed = tb_edge;
      cm_tb.u_apb.write_known(REG_SWAP_CTRL, 1, 'hF, 1'b0, error);
      if (error) tb_error($sformatf("%s: ARM refused", label));
      latency_write = tb_edge - armed;
      while (tb_edge < swap_time + offsets[slot] - latency_write) host_edge();
      cm_tb.u_apb.write_known(REG_SWAP_CTRL, 0, 'hF, 1'b0, error);
      if (error) tb_error($sformatf("%s: disarm refused", label));
      disarmed = tb_edge;
      offset   = disarmed - swap_time;
      swapped  = swap_time <= disarmed + 1;
      what     = $sformatf("%s: disarm completed at e_s %s %0d", label, offset < 0 ? "-" : "+",
                           offset < 0 ? -offset : offset);

      // Outcome by BANK_STATUS.ACTIVE, ARM and the model's swap list
      cycles(40);
      swap_read(REG_SWAP_CTRL, what, value);
      if (value[0] !== 1'b0) tb_error($sformatf("%s: ARM reads 1 after the disarm", what));
      if (swapped) begin
        active_bank = 1 - active_bank;
        swaps_made++;
        swap_times.push_back(swap_time);
      end
      swap_read(REG_BANK_STATUS, what, value);
      if (int'(value[0]) != active_bank) begin
        tb_error($sformatf("%s: BANK_STATUS 0x%02h, bank %0d active expected", what, value,
                           active_bank));
      end
      if (cm_model_swap_count() != swaps_made
          || (swapped && cm_model_swap_edge(swaps_made - 1) != swap_time)) begin
        tb_error($sformatf("%s: model holds %0d swaps, %0d expected", what, cm_model_swap_count(),
                           swaps_made));
      end
      tb_note($sformatf("%s: %s, BANK_STATUS 0x%02h", what, swapped ? "swapped" : "cancelled", value));
      if (swapped) wait_drained(what);
      for (int index = 0; index < 5; index++) begin
        if (offsets[index] == offset && !done[index]) begin
          done[index] = 1'b1;
          remaining--;
        end
      end
      samples(100);
    end
    foreach (done[index]) begin
      if (!done[index]) tb_error($sformatf("%s: no disarm completed at e_s %0d", label, offsets[index]));
    end

    pg_set(-1, "rate_cps", 0.0);
    samples(400);
    stop_run(label, 1'b0);
    check_record_banks(label, counts);
    if (counts[0] == 0 || counts[1] == 0) tb_error($sformatf("%s: records of one bank only", label));
    class_counts(label);

    // Page, ARM and swap-time writes at each edge around a change of state
    edge_seen = '{default: 0};
    start_run();
    samples(40);
    swap_edge_writes(label);
    stop_run({label, " writes at the swap edge and the end of the drain"}, 1'b0);
    idle_edge_writes(label);
    edge_summary(label);
  endtask
