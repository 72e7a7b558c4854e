// ============================================================================
// tb_cm_pair_idle_write.svh : PU_THR written while idle
// ============================================================================

  // ==========================================================================
  // Test
  // ==========================================================================
  // No noise and no pulse before the write, so s is flat and d and e are 0
  // at every sample around it. PU_THR goes from 100 to 0 while the run is
  // stopped, as the register block allows. Under either threshold neither
  // rule holds on a flat signal, so no sample there is a rising edge. The
  // bound front-end checker applies both rules at every sample, and a pulse
  // after the next run start shows that the channel still triggers.
  task automatic idle_threshold();
    stop_run();
    for (int ch = 0; ch < DRIVEN; ch++) begin
      settings[ch].pileup_threshold = 0;
      apply_channel(ch, settings[ch], edge_now);
    end
    wait_cycles(100);
    start_run();
    single_pulses(2, 300, 3000);
  endtask
