// ============================================================================
// cm_tb_test_msr_edges.svh : multiplicity analyzer gates at their limits
// ============================================================================

  // ==========================================================================
  // Gates at their limits
  // ==========================================================================
  // Write latency of the analyzer registers, from the last write
  function automatic longint msr_write_latency();
    return msr_op_done - msr_op_setup;
  endfunction

  // Strobes on the first edges of runs at the smallest lags, with START
  // written so that it completes at a planned edge. The runs alternate the
  // parity of n0 against that of the strobes.
  task automatic msr_first_edges(input string label);
    int counts[6] = '{2, 1, 3, 1, 2, 2};
    for (int pass = 0; pass < 4; pass++) begin
      longint start_edge;
      longint first;
      longint latency_w;
      int     gate;
      int     ch;
      int     slot;
      string  name;
      gate = pass < 2 ? 1 : 2;
      name = $sformatf("%s P 0 G %0d D %0d, pass %0d", label, gate, gate, pass);
      msr_setup(0, gate, gate, 40, 'h000F_FFFF, name);
      latency_w  = msr_write_latency();
      start_edge = tb_edge + longint'(latency) + 400;
      if (start_edge[0] != (1'(pass % 2) ^ msr_parity())) start_edge++;
      first = start_edge + 1;
      ch    = 0;
      slot  = 0;
      for (longint edge_k = first + 1; edge_k <= first + 12; edge_k++) begin
        if (edge_k[0] != msr_parity()) continue;
        for (int index = 0; index < counts[slot]; index++) begin
          msr_strobe_at(ch, edge_k, 2000.0);
          ch++;
        end
        slot++;
      end
      msr_write_at(REG_MSR_CTRL, MSR_START, start_edge - latency_w, MSR_ACCEPT, name);
      if (msr_op_done != start_edge) begin
        tb_error($sformatf("%s: START completed at edge %0d, planned %0d", name, msr_op_done, start_edge));
      end
      msr_compare(name);
    end
  endtask

  // Sixteen strobes on one edge, pairs, and neighbours two edges apart,
  // each run ended by a host stop
  task automatic msr_same_edge(input string label);
    for (int pass = 0; pass < 2; pass++) begin
      string name;
      int    gate;
      gate = pass + 1;
      name = $sformatf("%s P 0 G %0d D %0d", label, gate, gate);
      msr_setup(0, gate, gate, 0, 'h000F_FFFF, name);
      msr_start(name);
      for (int round = 0; round < 4; round++) begin
        real    height;
        longint edge_k;
        height = 1500.0 + 400.0 * round;
        for (int ch = 0; ch < NUM_CHANNELS; ch++) fire(ch, 1.0, height, round % 2);
        samples(300);
        for (int ch = 0; ch < 8; ch += 2) begin
          fire(ch, 1.0, height, 0);
          fire(ch + 1, 1.0, height, 1);
        end
        samples(300);
        #(AT_HOST);
        edge_k = tb_edge + longint'(latency) + 300;
        if (edge_k[0] != msr_parity()) edge_k++;
        msr_strobe_at(8, edge_k, 2000.0);
        msr_strobe_at(9, edge_k + 2, 2000.0);
        msr_strobe_at(10, edge_k + 2, 2000.0);
        msr_strobe_at(11, edge_k + 4, 2000.0);
        msr_strobe_at(12, edge_k + 4, 2000.0);
        msr_strobe_at(13, edge_k + 4, 2000.0);
        samples(300);
      end
      samples(latency / 2 + 200);
      msr_stop(name);
      msr_compare(name);
      if (msr_widest_edge() != NUM_CHANNELS) begin
        tb_error($sformatf("%s: at most %0d strobes on one edge, sixteen planned", name, msr_widest_edge()));
      end
    end
  endtask

  // P 1023, G 4095 and D 8191, the largest D + G, with sixteen strobes every
  // 600 edges so that both gates hold 63 events or more
  task automatic msr_deep_gates(input string label);
    msr_setup(1023, 4095, 8191, 12000, 'h000F_FFFF, label);
    msr_start(label);
    while (tb_edge < msr_run_u - longint'(latency) - 400) begin
      real height;
      height = amplitude(600, 5000);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) fire(ch, 1.0, height, coin());
      samples(300);
    end
    msr_compare(label);
    tb_note($sformatf("%s: R+A bin 63 %0d, A bin 63 %0d", label, msr_last[63], msr_last[MSR_R_A+63]));
    if (msr_last[63] == 0 || msr_last[MSR_R_A+63] == 0) begin
      tb_error($sformatf("%s: the 63-or-more bins were not reached (%0d and %0d)", label, msr_last[63],
                         msr_last[MSR_R_A+63]));
    end
  endtask

  // A count time of 3,000 edges, strobes on the edges around c0 and around
  // the end edge u; the two runs put the strobe parity on both sides of each
  task automatic msr_count_end(input string label);
    for (int pass = 0; pass < 2; pass++) begin
      longint start_edge;
      longint edges_before;
      longint latency_w;
      string  name;
      int     ch;
      name = $sformatf("%s run %0d", label, pass);
      msr_setup(8, 64, 2048, 3000, 'h000F_FFFF, name);
      latency_w  = msr_write_latency();
      edges_before = msr_last[MSR_R_EDGES];
      start_edge = tb_edge + 200;
      if (start_edge[0] != (1'(pass) ^ msr_parity())) start_edge++;
      msr_write_at(REG_MSR_CTRL, MSR_START, start_edge - latency_w, MSR_ACCEPT, name);
      if (msr_op_done != start_edge) begin
        tb_error($sformatf("%s: START completed at edge %0d, planned %0d", name, msr_op_done, start_edge));
      end
      ch = 0;
      for (longint edge_k = msr_run_c0 - 2; edge_k <= msr_run_c0 + 1; edge_k++) begin
        if (edge_k[0] != msr_parity()) continue;
        msr_strobe_at(ch, edge_k, 2000.0);
        msr_strobe_at(ch + 1, edge_k, 2000.0);
        ch += 2;
      end
      for (int index = 0; index < 20; index++) begin
        fire(8 + index % 8, 1.0, amplitude(400, 5000), coin());
        samples(60);
      end
      msr_wait_edge(msr_run_u - longint'(latency) - 300);
      for (longint edge_k = msr_run_u - 2; edge_k <= msr_run_u + 1; edge_k++) begin
        if (edge_k[0] != msr_parity()) continue;
        msr_strobe_at(ch, edge_k, 2000.0);
        msr_strobe_at(ch + 1, edge_k, 2000.0);
        ch += 2;
      end
      msr_compare(name);
      if (msr_last[MSR_R_EDGES] - edges_before != 3000) begin
        tb_error($sformatf("%s: EDGES gained %0d, count time 3000", name, msr_last[MSR_R_EDGES] - edges_before));
      end
    end
  endtask

  // A stop during FILLING counts nothing and keeps START_TS; a stop while
  // idle changes nothing
  task automatic msr_fill_stop(input string label);
    longint      kept[MSR_RESULTS_ALL];
    int unsigned status_kept;
    int unsigned status_seen;
    msr_setup(8, 64, 8191, 0, 'h000F_FFFF, label);
    kept = msr_last;
    msr_start(label);
    for (int ch = 0; ch < 4; ch++) fire(ch, 1.0 + 20 * ch, amplitude(400, 5000), 0);
    cycles(latency + 1000);
    msr_stop(label);
    msr_compare(label);
    foreach (kept[r]) begin
      if (msr_last[r] != kept[r]) begin
        tb_error($sformatf("%s: result %0d changed from %0d to %0d by a run stopped while FILLING",
                           label, r, kept[r], msr_last[r]));
      end
    end
    msr_status(label, status_kept);
    msr_stop({label, ": STOP while idle"});
    msr_status({label, ": STOP while idle"}, status_seen);
    if (status_seen != status_kept) begin
      tb_error($sformatf("%s: STOP while idle changed MSR_STATUS from 0x%03h to 0x%03h", label,
                         status_kept, status_seen));
    end
  endtask

  // A bank swap under Poisson pulses while the analyzer counts
  task automatic msr_bank_swap(input string label);
    msr_setup(8, 64, 2048, 0, 'h000F_FFFF, label);
    msr_start(label);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) pg_set(ch, "rate_cps", 300.0e3);
    cycles(4000);
    arm_swap(tb_edge + SWAP_MARGIN);
    wait_swap(label);
    wait_drained(label);
    cycles(4000);
    pg_set(-1, "rate_cps", 0.0);
    samples(latency / 2 + 400);
    msr_stop(label);
    msr_compare(label);
  endtask

  task automatic msr_edges();
    int counts[2];
    boot();
    msr_block_begin("model_one_tree.apb", "model_random_T8.apb", '1, 0);
    msr_calibrate();
    msr_first_edges("msr_edges first edges");
    msr_same_edge("msr_edges same edge");
    msr_clear("msr_edges clear");
    msr_compare("msr_edges after a clear");
    foreach (msr_last[r]) begin
      if (msr_last[r] != 0 && r != MSR_R_START_TS) tb_error($sformatf("msr_edges: result %0d is %0d after a clear", r, msr_last[r]));
    end
    msr_deep_gates("msr_edges P 1023 G 4095 D 8191");
    msr_count_end("msr_edges count time");
    msr_fill_stop("msr_edges stop while FILLING");
    msr_bank_swap("msr_edges bank swap");
    // Sixteen records on one edge at T = 1 leave the engine faster than the
    // event ring takes them, so the event queue may drop; each drop is counted
    stop_run("msr_edges", 1'b1);
    check_record_banks("msr_edges", counts);
    if (counts[0] == 0 || counts[1] == 0) tb_error("msr_edges: records of one bank only");
  endtask
