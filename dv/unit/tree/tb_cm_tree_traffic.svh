// ============================================================================
// tb_cm_tree_traffic.svh : pulse issue, scoreboard and random traffic
// ============================================================================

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
