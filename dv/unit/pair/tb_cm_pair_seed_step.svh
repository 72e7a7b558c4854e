// ============================================================================
// tb_cm_pair_seed_step.svh : run starts at PU_THR 0
// ============================================================================

  // ==========================================================================
  // Seeds of the runs
  // ==========================================================================
  localparam int SEED_STEP_RUNS = 16;

  int unsigned seed_step_runs;
  int unsigned seed_step_drops[DRIVEN];

  function automatic longint port_slot(input int ch, input longint port);
    return (port + 1) % 2 == longint'(ch) ? port + 1 : port + 2;
  endfunction

  // Index of the seed of the run started at run_edge: the first sample whose
  // slot edge is at or after run_edge + 2 (no sample repeats in this test)
  function automatic int seed_index(input int ch, input longint run_edge);
    for (int n = 0; n < sample_port[ch].size(); n++) begin
      if (port_slot(ch, sample_port[ch][n]) >= run_edge + 2) begin
        return n;
      end
    end
    return -1;
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================
  // With PU_THR = 0 the sample after the seed is a rising edge only if the
  // step of the seed is taken from a sample before the run, because
  // e[n0 - 1] = e[n0] = 0. The noise makes the sample before the seed the
  // larger one and the step after it at or above 0 at about a quarter of
  // the run starts, which are counted here. The rule itself is checked at
  // every sample by the bound front-end checker.
  task automatic seed_step();
    for (int run = 0; run < SEED_STEP_RUNS; run++) begin
      longint run_edge;
      stop_run();
      start_run();
      run_edge = start_edge;
      for (int ch = 0; ch < DRIVEN; ch++) begin
        int seed;
        seed = seed_index(ch, run_edge);
        if (seed < 1 || seed + 1 >= sample_code[ch].size()) begin
          check(1'b0, $sformatf("seed_step run %0d, channel %0d: no seed found", run, ch));
          continue;
        end
        if (sample_code[ch][seed-1] > sample_code[ch][seed] &&
              sample_code[ch][seed+1] >= sample_code[ch][seed]) begin
          seed_step_drops[ch]++;
        end
      end
      single_pulses(1, 300, 3000);
      seed_step_runs++;
    end
    $display("seed_step: %0d runs, seeds below the sample before them %0d and %0d",
             seed_step_runs, seed_step_drops[0], seed_step_drops[1]);
  endtask
