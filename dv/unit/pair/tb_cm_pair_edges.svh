// ============================================================================
// tb_cm_pair_edges.svh : rising edges of the driven samples
// ============================================================================

  // ==========================================================================
  // Rule state per channel
  // ==========================================================================
  localparam int FORM_UNKNOWN = -1;
  localparam int FORM_NONE = 0;
  localparam int FORM_LEVEL = 1;
  localparam int FORM_STEP = 2;

  // Edge form of every driven sample, FORM_NONE before the first seed
  int     sample_form      [DRIVEN] [$];

  longint rule_run         [DRIVEN];
  bit     rule_known       [DRIVEN];
  longint rule_last_slot   [DRIVEN];
  int     rule_history     [DRIVEN] [LAG_MAX];
  longint rule_slot        [DRIVEN];
  bit     rule_slope_high  [DRIVEN];
  bit     rule_step_high   [DRIVEN];
  bit     rule_edge_seen   [DRIVEN];
  longint rule_edge_slot   [DRIVEN];
  bit     rule_edge_d_low  [DRIVEN];
  bit     rule_edge_e_low  [DRIVEN];
  bit     rule_d_between   [DRIVEN];
  bit     rule_e_between   [DRIVEN];
  bit     rule_d_held      [DRIVEN];

  initial begin
    for (int ch = 0; ch < DRIVEN; ch++) begin
      rule_run[ch]   = -1;
      rule_known[ch] = 1'b0;
    end
  end

  // One slot of a seeded channel. A repeated slot is not compared and leaves
  // the comparisons and the last edge as they were.
  function automatic int rule_step(input int ch, input int code, input bit repeated,
                                   input bit seed);
    int lag;
    int threshold;
    int signal;
    int slope;
    int step;
    int form;
    bit slope_high;
    bit step_high;
    bit slope_cross;
    bit step_cross;
    bit slope_completes;
    bit step_completes;
    lag       = settings[ch].deriv_lag;
    threshold = settings[ch].pileup_threshold;
    signal    = settings[ch].polarity != 0 ? 16383 - code : code;

    // Samples before the seed are s[n0], d[n0 - 1] and e[n0 - 1] are 0
    if (seed) begin
      for (int i = 0; i < LAG_MAX; i++) begin
        rule_history[ch][i] = signal;
      end
      rule_slope_high[ch] = 0 >= threshold;
      rule_step_high[ch]  = 0 >= threshold;
      rule_edge_seen[ch]  = 1'b0;
      rule_slot[ch]       = 0;
    end

    slope = signal - rule_history[ch][lag-1];
    step  = signal - rule_history[ch][0];
    form  = FORM_NONE;
    if (!repeated) begin
      slope_high      = slope >= threshold;
      step_high       = step >= threshold;
      slope_cross     = slope_high && !rule_slope_high[ch];
      step_cross      = step_high && !rule_step_high[ch];
      slope_completes = slope_cross && rule_edge_seen[ch] && rule_edge_d_low[ch] &&
                        !rule_d_between[ch] &&
                        rule_slot[ch] - rule_edge_slot[ch] <= longint'(lag) - 1;
      step_completes  = step_cross && rule_edge_seen[ch] && rule_edge_e_low[ch] &&
                        !rule_e_between[ch] && rule_d_held[ch];
      if (slope_cross && !slope_completes) begin
        form = FORM_LEVEL;
      end else if (step_cross && !step_completes) begin
        form = FORM_STEP;
      end

      if (form != FORM_NONE) begin
        rule_edge_seen[ch]  = 1'b1;
        rule_edge_slot[ch]  = rule_slot[ch];
        rule_edge_d_low[ch] = !slope_high;
        rule_edge_e_low[ch] = !step_high;
        rule_d_between[ch]  = 1'b0;
        rule_e_between[ch]  = 1'b0;
        rule_d_held[ch]     = slope_high;
      end else begin
        rule_d_between[ch] = rule_d_between[ch] || slope_cross;
        rule_e_between[ch] = rule_e_between[ch] || step_cross;
        rule_d_held[ch]    = rule_d_held[ch] && slope_high;
      end
      rule_slope_high[ch] = slope_high;
      rule_step_high[ch]  = step_high;
    end

    for (int i = LAG_MAX - 1; i > 0; i--) begin
      rule_history[ch][i] = rule_history[ch][i-1];
    end
    rule_history[ch][0] = signal;
    rule_slot[ch]++;
    return form;
  endfunction

  // A sample arriving at edge port. The seed is the first sample with its
  // slot edge at or after start_edge + 2. A slot skipped since the last
  // sample is an underrun and repeats that sample. Two samples in one slot
  // are not followed, and the channel's forms are unknown until its next
  // seed.
  task automatic rule_sample(input int ch, input longint port, input int code);
    longint slot;
    bit     seed;
    slot = (port + 1) % 2 == longint'(ch) ? port + 1 : port + 2;
    seed = slot >= start_edge + 2 && rule_run[ch] != start_edge;
    if (seed) begin
      rule_run[ch]   = start_edge;
      rule_known[ch] = 1'b1;
    end else if (rule_run[ch] >= 0 && slot <= rule_last_slot[ch]) begin
      rule_known[ch] = 1'b0;
    end

    if (rule_run[ch] < 0) begin
      sample_form[ch].push_back(FORM_NONE);
    end else if (!rule_known[ch]) begin
      sample_form[ch].push_back(FORM_UNKNOWN);
    end else begin
      if (!seed) begin
        for (longint skipped = rule_last_slot[ch] + 2; skipped < slot; skipped += 2) begin
          void'(rule_step(ch, sample_code[ch][sample_code[ch].size()-1], 1'b1, 1'b0));
        end
      end
      sample_form[ch].push_back(rule_step(ch, code, 1'b0, seed));
    end
    rule_last_slot[ch] = slot;
  endtask

  // ==========================================================================
  // Queries
  // ==========================================================================
  // Functions cannot call check, so an unknown form is failed here
  function automatic int edge_form(input int ch, input int n);
    if (sample_form[ch][n] == FORM_UNKNOWN) begin
      errors++;
      $display("TEST FAILED at edge %0d: channel %0d sample %0d: edge asked after an overrun",
               edge_now, ch, n);
    end
    return sample_form[ch][n];
  endfunction

  function automatic int edges_between(input int ch, input int low, input int high);
    int count;
    count = 0;
    for (int n = low; n <= high; n++) begin
      count += int'(edge_form(ch, n) > FORM_NONE);
    end
    return count;
  endfunction
