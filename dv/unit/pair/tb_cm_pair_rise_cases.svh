// ============================================================================
// tb_cm_pair_rise_cases.svh : hand-computed rising edges of single rises
// ============================================================================

  // ==========================================================================
  // Groups
  // ==========================================================================
  localparam int GROUP_BASE = 1000;
  localparam int GROUP_LEAD = 40;
  localparam int GROUP_LENGTH = 1000;
  localparam int GROUP_COUNT = 6;
  // Largest lag of CH_LOSSES after the slot edge of its sample
  localparam int GROUP_LOSS_LAG = 7;

  int          group_base        [DRIVEN];
  int          group_length      [DRIVEN];
  int unsigned group_dut_before  [DRIVEN] [COUNTER_KINDS];
  int unsigned group_model_before[DRIVEN] [COUNTER_KINDS];
  int          group_loss_mark   [DRIVEN];
  int unsigned groups_checked;
  int          group_none       [$];

  // Pulse shape of the generator's gamma pulse, one code of amplitude
  function automatic real group_shape(input real t);
    if (t <= 0.0) begin
      return 0.0;
    end
    return 0.92 * ($exp(-t / 3.0) - $exp(-t / 0.8)) / 0.62 +
           0.08 * ($exp(-t / 28.0) - $exp(-t / 0.8)) / 0.95;
  endfunction

  // Pulses starting at GROUP_LEAD + start, rounded to the nearest code
  task automatic group_shaped(ref int codes[$], input real amplitudes[$], input real starts[$]);
    codes.delete();
    for (int n = 0; n < GROUP_LENGTH; n++) begin
      real level;
      level = real'(GROUP_BASE);
      for (int p = 0; p < amplitudes.size(); p++) begin
        level += amplitudes[p] * group_shape(real'(n - GROUP_LEAD) - starts[p]);
      end
      codes.push_back(int'(level));
    end
  endtask

  // Levels built from steps, one a sample from GROUP_LEAD on, then a fall
  // that takes a quarter of the excess each sample. The fall never rises,
  // so it has no crossing.
  task automatic group_stepped(ref int codes[$], input int steps[$]);
    int level;
    codes.delete();
    repeat (GROUP_LEAD) codes.push_back(GROUP_BASE);
    level = GROUP_BASE;
    foreach (steps[i]) begin
      level += steps[i];
      codes.push_back(level);
    end
    while (codes.size() < GROUP_LENGTH) begin
      level = GROUP_BASE + (level - GROUP_BASE) * 3 / 4;
      codes.push_back(level);
    end
  endtask

  task automatic group_stimulus(input string where, input int codes[$], input int first,
                                input int expected[$]);
    foreach (expected[i]) begin
      check(codes[first+i] == expected[i], $sformatf(
            "%s: stimulus sample %0d is %0d, expected %0d", where, first + i, codes[first+i],
            expected[i]));
    end
  endtask

  // Codes of one group from the next sample on. The sample at repeat_after
  // is followed by a slot without a sample (an underrun), which needs that
  // sample to arrive one edge before its slot edge. A late first sample of
  // the flat lead-in moves the phase there when it is not, without an
  // underrun of its own.
  task automatic group_plan(input int ch, input int codes[$], input int repeat_after);
    int gaps[$];
    check(planned_code[ch].size() == 0, "a group planned over another");
    check(repeat_after < 0 || repeat_after >= GROUP_LEAD, "repeat inside the lead-in");
    group_base[ch]      = sample_code[ch].size();
    group_length[ch]    = codes.size();
    group_loss_mark[ch] = loss_edges[ch].size();
    for (int kind = 0; kind < COUNTER_KINDS; kind++) begin
      group_dut_before[ch][kind]   = dut_counts[ch][kind];
      group_model_before[ch][kind] = cm_model_counter(ch, kind);
    end
    dut_notes[ch].delete();
    model_notes[ch].delete();

    foreach (codes[i]) begin
      gaps.push_back(2);
    end
    if (repeat_after >= 0) begin
      if (port_slot(ch, next_arrival[ch] + 2 * longint'(repeat_after)) !=
            next_arrival[ch] + 2 * longint'(repeat_after) + 1) begin
        gaps[0] = 3;
      end
      gaps[repeat_after] = 3;
    end
    foreach (codes[i]) begin
      planned_code[ch].push_back(codes[i]);
      planned_gap[ch].push_back(gaps[i]);
    end
  endtask

  // Edges, the trigger and the losses are driven sample indices of the group
  task automatic group_check(input int ch, input string where, input int edges[$],
                             input int trigger, input int losses[$], input bit pileup,
                             input int underruns);
    int          found  [$];
    int unsigned dut_delta  [COUNTER_KINDS];
    int unsigned model_delta[COUNTER_KINDS];
    int          stamp;
    int          mark;
    where = $sformatf("%s channel %0d group from sample %0d", where, ch, group_base[ch]);

    // The testbench's own rule against the hand-computed edges
    for (int n = 0; n < group_length[ch]; n++) begin
      if (edge_form(ch, group_base[ch] + n) > FORM_NONE) begin
        found.push_back(n);
      end
    end
    check(found == edges, $sformatf("%s: the rule gives edges at %p, expected %p", where, found,
                                    edges));

    // Counters
    for (int kind = 0; kind < COUNTER_KINDS; kind++) begin
      dut_delta[kind]   = dut_counts[ch][kind] - group_dut_before[ch][kind];
      model_delta[kind] = cm_model_counter(ch, kind) - group_model_before[ch][kind];
    end
    check(dut_delta[0] == 1 && dut_delta[1] == losses.size() && dut_delta[3] == underruns,
          $sformatf("%s: %0d triggers, %0d losses and %0d underruns, expected 1, %0d and %0d",
                    where, dut_delta[0], dut_delta[1], dut_delta[3], losses.size(), underruns));
    check(model_delta[0] == 1 && model_delta[1] == losses.size() && model_delta[3] == underruns,
          $sformatf("%s: model has %0d triggers, %0d losses and %0d underruns, expected 1, %0d, %0d",
                    where, model_delta[0], model_delta[1], model_delta[3], losses.size(),
                    underruns));

    // Records
    stamp = int'(sample_port[ch][group_base[ch]+trigger] % 8192);
    check(dut_notes[ch].size() == 1 && model_notes[ch].size() == 1, $sformatf(
          "%s: %0d records and %0d from the model, expected 1", where, dut_notes[ch].size(),
          model_notes[ch].size()));
    if (dut_notes[ch].size() == 1 && model_notes[ch].size() == 1) begin
      check(dut_notes[ch][0].stamp == stamp && model_notes[ch][0].stamp == stamp, $sformatf(
            "%s: stamps %0d and %0d from the model, expected sample %0d at %0d", where,
            dut_notes[ch][0].stamp, model_notes[ch][0].stamp, trigger, stamp));
      check(dut_notes[ch][0].flags[FLAG_PILEUP] == pileup &&
              model_notes[ch][0].flags[FLAG_PILEUP] == pileup, $sformatf(
            "%s: pile-up flags %0d and %0d from the model, expected %0d", where,
            dut_notes[ch][0].flags[FLAG_PILEUP], model_notes[ch][0].flags[FLAG_PILEUP], pileup));
    end

    // Each loss counted within the counter lag after its sample's slot edge
    mark = group_loss_mark[ch];
    foreach (losses[i]) begin
      longint port;
      longint slot;
      longint counted;
      port = sample_port[ch][group_base[ch]+losses[i]];
      slot = port_slot(ch, port);
      if (mark + i < loss_edges[ch].size()) begin
        counted = loss_edges[ch][mark+i];
        check(counted > port && counted <= slot + longint'(GROUP_LOSS_LAG), $sformatf(
              "%s: loss %0d counted at edge %0d, sample %0d has its slot edge at %0d", where, i,
              counted, losses[i], slot));
      end
    end
    groups_checked++;
  endtask

  task automatic group_wait();
    wait_cycles(2 * GROUP_LENGTH + 100);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  // A pulse of 3,000 codes at t0 and one of 500 at t0 + 5 on both channels.
  // t0 + 1 is a crossing of both kinds and the trigger (y = 2,086). At t0 + 6
  // the step 2,151 - 2,043 = 108 reaches PU_THR after -318, a step crossing
  // while d = -210. It completes nothing, because e was at or above PU_THR
  // at the edge before (t0 + 1). So each group has two edges in the first
  // pulse's long gate, a loss at t0 + 6 and the pile-up flag.
  task automatic fall_edge();
    int codes[$];
    for (int group = 0; group < GROUP_COUNT; group++) begin
      @(negedge clk);
      for (int ch = 0; ch < DRIVEN; ch++) begin
        group_shaped(codes, {3000.0, 500.0}, {0.0, 5.0});
        group_stimulus("fall_edge", codes, GROUP_LEAD - 1, {
                      1000, 1000, 3086, 3135, 2754, 2361, 2043, 2151, 1983, 1791, 1632, 1509,
                      1418, 1351, 1300});
        group_plan(ch, codes, -1);
      end
      group_wait();
      for (int ch = 0; ch < DRIVEN; ch++) begin
        group_check(ch, "fall_edge", {GROUP_LEAD + 1, GROUP_LEAD + 6}, GROUP_LEAD + 1,
                    {GROUP_LEAD + 6}, 1'b1, 0);
      end
    end
  endtask

  // A pulse of 3,000 codes at t0 whose two samples before the rise are
  // 1,003 and 1,102. At t0, d = 102 crosses PU_THR with e = 99 below it,
  // an edge and the trigger (y = 102). The step crossing at t0 + 1
  // (e = 1,984) completes it, because e was below PU_THR at t0 and d is at
  // or above it at t0. One edge, no loss and no pile-up.
  task automatic one_edge_rise();
    int codes[$];
    for (int group = 0; group < GROUP_COUNT; group++) begin
      @(negedge clk);
      for (int ch = 0; ch < DRIVEN; ch++) begin
        group_shaped(codes, {3000.0}, {0.0});
        codes[GROUP_LEAD-1] = 1003;
        codes[GROUP_LEAD]   = 1102;
        group_stimulus("one_edge_rise", codes, GROUP_LEAD - 2, {
                      1000, 1003, 1102, 3086, 3135, 2754, 2361, 2043, 1804, 1628});
        group_plan(ch, codes, -1);
      end
      group_wait();
      for (int ch = 0; ch < DRIVEN; ch++) begin
        group_check(ch, "one_edge_rise", {GROUP_LEAD}, GROUP_LEAD, group_none, 1'b0, 0);
      end
    end
  endtask

  // Steep rises with one repeated slot, LAG 2. In the middle of the rise
  // (1,600, 2,400, repeat, 3,200) the sample after the repeat is compared
  // with e = 800 and d = 1,400 of 2,400, both at or above PU_THR, so it is
  // no crossing. Right after the first rising sample (1,800, repeat, 2,900)
  // the same holds with e and d of 1,800. Each rise has its edge and
  // trigger at its first rising sample, no loss and no pile-up.
  task automatic repeat_rise();
    int codes[$];
    for (int group = 0; group < GROUP_COUNT; group++) begin
      bit middle;
      middle = group % 2 == 0;
      @(negedge clk);
      for (int ch = 0; ch < DRIVEN; ch++) begin
        if (middle) begin
          group_stepped(codes, {600, 800, 800, 400});
          group_plan(ch, codes, GROUP_LEAD + 1);
        end else begin
          group_stepped(codes, {800, 1100, 300});
          group_plan(ch, codes, GROUP_LEAD);
        end
      end
      group_wait();
      for (int ch = 0; ch < DRIVEN; ch++) begin
        group_check(ch, middle ? "repeat_rise middle" : "repeat_rise first", {GROUP_LEAD},
                    GROUP_LEAD, group_none, 1'b0, 1);
      end
    end
  endtask

  // Steps of 20, 40, 60 and 80, then 150, 600, 1,200 and 1,000, LAG 2 on
  // channel 0 and 4 on channel 1. d reaches PU_THR at the third step (100
  // and 120), an edge and the trigger (y = 120), with e = 60 below PU_THR.
  // The step crossing at the fifth step completes it, because d is at or
  // above PU_THR at the third and fourth steps. One edge, no loss and no
  // pile-up.
  task automatic slow_start();
    int codes[$];
    for (int group = 0; group < GROUP_COUNT; group++) begin
      @(negedge clk);
      for (int ch = 0; ch < DRIVEN; ch++) begin
        group_stepped(codes, {20, 40, 60, 80, 150, 600, 1200, 1000});
        group_plan(ch, codes, -1);
      end
      group_wait();
      for (int ch = 0; ch < DRIVEN; ch++) begin
        group_check(ch, "slow_start", {GROUP_LEAD + 2}, GROUP_LEAD + 2, group_none, 1'b0, 0);
      end
    end
  endtask

  // LAG 4 on channel 0 and 8 on channel 1, three forms twice each.
  //
  // Window: a step of 3,600 (the edge and trigger at t0), ten steps of
  // -300, a step of 150 at m = t0 + 11, a step crossing with d below PU_THR
  // that is an edge and a loss, then steps of 40. d reaches PU_THR at
  // m + LAG - 1 (270 and 430), which completes m, so the group has one loss.
  //
  // Past the window: as above with the slot at m + LAG - 1 repeated. d then
  // crosses at m + LAG alone (120 and 280, with e = 40), so that crossing is
  // an edge and a second loss. Without the repeat d can cross at m + LAG
  // only together with e, because d[n] - d[n - 1] = e[n] - e[m] there.
  //
  // Dip: steps of 40 (LAG 4) or 15 (LAG 8) until d reaches PU_THR with e
  // below it, an edge and the trigger (y = 120 and 105), then -150, so d
  // falls below PU_THR, then a step of 110. That step crossing is an edge
  // and a loss, because d did not stay at or above PU_THR since the edge
  // before. The step of 2,000 after it is a derivative crossing one sample
  // later, which completes it.
  task automatic complete_window();
    int codes[$];
    for (int group = 0; group < GROUP_COUNT; group++) begin
      int form;
      form = group % 3;
      @(negedge clk);
      for (int ch = 0; ch < DRIVEN; ch++) begin
        int lag;
        int steps[$];
        lag = settings[ch].deriv_lag;
        steps.delete();
        if (form < 2) begin
          steps.push_back(3600);
          repeat (10) steps.push_back(-300);
          steps.push_back(150);
          repeat (lag) steps.push_back(40);
          if (form == 1) begin
            void'(steps.pop_back());
          end
        end else if (lag == 4) begin
          steps = {40, 40, 40, -150, 110, 2000};
        end else begin
          steps = {15, 15, 15, 15, 15, 15, 15, -150, 110, 2000};
        end
        group_stepped(codes, steps);
        group_plan(ch, codes, form == 1 ? GROUP_LEAD + 11 + lag - 2 : -1);
      end
      group_wait();
      for (int ch = 0; ch < DRIVEN; ch++) begin
        int lag;
        lag = settings[ch].deriv_lag;
        case (form)
          0:
          group_check(ch, "complete_window in the window", {GROUP_LEAD, GROUP_LEAD + 11},
                      GROUP_LEAD, {GROUP_LEAD + 11}, 1'b1, 0);
          1:
          group_check(ch, "complete_window past the window", {
                      GROUP_LEAD, GROUP_LEAD + 11, GROUP_LEAD + 11 + lag - 1}, GROUP_LEAD, {
                      GROUP_LEAD + 11, GROUP_LEAD + 11 + lag - 1}, 1'b1, 1);
          default:
          group_check(ch, "complete_window dip", {GROUP_LEAD + lag - 2, GROUP_LEAD + lag},
                      GROUP_LEAD + lag - 2, {GROUP_LEAD + lag}, 1'b1, 0);
        endcase
      end
    end
  endtask
