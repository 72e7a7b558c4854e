// ============================================================================
// tb_cm_tree_multiclass.svh : selected-leaf models, known scores, ties and extremes
// ============================================================================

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
