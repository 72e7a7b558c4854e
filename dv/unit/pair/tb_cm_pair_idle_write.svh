// ============================================================================
// tb_cm_pair_idle_write.svh : PU_THR written while idle
// ============================================================================

  // ==========================================================================
  // Rising edges while stopped
  // ==========================================================================
  bit idle_edges_open;
  int idle_edges     [DRIVEN];

  always @(posedge clk) begin
    if (idle_edges_open && u_front.update2 && u_front.rising) begin
      idle_edges[int'(u_front.ch2)]++;
    end
  end

  // ==========================================================================
  // Test
  // ==========================================================================
  // No noise and no pulse before the write, so s is flat and d and e are 0
  // at every sample around it. PU_THR goes from 100 to 0 while the run is
  // stopped, as the register block allows. The last sample on 100 has
  // d = 0 < 100 and the first on 0 has d = 0 >= 0, so that sample is a
  // rising edge, and no other sample of the flat signal is. The design's
  // edges are counted against the testbench's own rule, and the bound
  // front-end checker compares every sample. A pulse after the next run start
  // shows that the channel still triggers.
  task automatic idle_threshold();
    int first[DRIVEN];
    int last [DRIVEN];

    stop_run();
    for (int ch = 0; ch < DRIVEN; ch++) begin
      first[ch]      = sample_code[ch].size();
      idle_edges[ch] = 0;
    end
    idle_edges_open = 1'b1;
    for (int ch = 0; ch < DRIVEN; ch++) begin
      settings[ch].pileup_threshold = 0;
      apply_channel(ch, settings[ch], edge_now);
    end
    wait_cycles(100);
    idle_edges_open = 1'b0;
    for (int ch = 0; ch < DRIVEN; ch++) begin
      last[ch] = sample_code[ch].size() - 8;
      $display("idle_threshold channel %0d: %0d rising edges around the write", ch, idle_edges[ch]);
      check(edges_between(ch, first[ch], last[ch]) == 1, $sformatf(
            "idle_threshold channel %0d: the rule gives %0d rising edges around the write", ch,
            edges_between(ch, first[ch], last[ch])));
      check(idle_edges[ch] == 1, $sformatf(
            "idle_threshold channel %0d: %0d rising edges around the write, the rule gives 1", ch,
            idle_edges[ch]));
    end
    start_run();
    single_pulses(2, 300, 3000);
  endtask
