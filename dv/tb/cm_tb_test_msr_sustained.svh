// ============================================================================
// cm_tb_test_msr_sustained.svh : sustained multiplicity analyzer rate
// ============================================================================

  // ==========================================================================
  // Sustained rate with correlated bursts
  // ==========================================================================
  // The settings come from plusargs so that they can follow a separate study.
  // At 16 x 1 Mcps about half the pulses fall in a channel's dead time or
  // pile up, so few pairs of a burst survive; an efficiency of 1 and a gate
  // of twice the die-away keep the excess of reals above five standard
  // deviations within 320,000 edges a run.
  real    msr_burst_rate;
  real    msr_efficiency;
  real    msr_die_away;
  real    msr_poisson;
  real    msr_sigma_needed;
  int     msr_plus_p;
  int     msr_plus_g;
  int     msr_plus_d;
  int     msr_plus_classes;
  longint msr_plus_count;

  task automatic msr_sustained_settings();
    if (!$value$plusargs("burst_rate=%f", msr_burst_rate)) msr_burst_rate = 2.0e6;
    if (!$value$plusargs("efficiency=%f", msr_efficiency)) msr_efficiency = 1.0;
    if (!$value$plusargs("die_away=%f", msr_die_away)) msr_die_away = 8.0;
    if (!$value$plusargs("poisson_rate=%f", msr_poisson)) msr_poisson = 1.0e6;
    if (!$value$plusargs("msr_sigma=%f", msr_sigma_needed)) msr_sigma_needed = 5.0;
    if (!$value$plusargs("msr_p=%d", msr_plus_p)) msr_plus_p = 0;
    if (!$value$plusargs("msr_g=%d", msr_plus_g)) msr_plus_g = 32;
    if (!$value$plusargs("msr_d=%d", msr_plus_d)) msr_plus_d = 2048;
    if (!$value$plusargs("msr_classes=%d", msr_plus_classes)) msr_plus_classes = 2;
    if (!$value$plusargs("msr_count=%d", msr_plus_count)) msr_plus_count = 320000;
  endtask

  // Reals per trigger and the estimate of its standard deviation
  function automatic void msr_reals(longint triggers, longint ra_sum, longint a_sum, string what,
                                    output real reals, output real sigma);
    reals = triggers == 0 ? 0.0 : real'(ra_sum - a_sum) / real'(triggers);
    sigma = triggers == 0 ? 0.0 : $sqrt(real'(ra_sum + a_sum)) / real'(triggers);
    $display("MSR %s: S %0d, RA_SUM %0d, A_SUM %0d, reals per trigger %0.5f, sigma %0.5f",
             what, triggers, ra_sum, a_sum, reals, sigma);
  endfunction

  task automatic msr_sustained();
    longint      first[MSR_RESULTS_ALL];
    longint      both[MSR_RESULTS_ALL];
    real         reals[3];
    real         sigma[3];
    real         unused_reals;
    real         unused_sigma;
    real         difference;
    real         spread;
    real         start;
    int          detected;
    int          pulses;
    string       label;
    label = "msr_sustained";
    msr_sustained_settings();
    $display("MSR settings: Poisson %0.0f cps per channel, bursts %0.0f per second, efficiency %0.3f, die-away %0.2f samples, P %0d, G %0d, D %0d, CLASSES 0x%0h, count time %0d edges, %0.1f sigma needed",
             msr_poisson, msr_burst_rate, msr_efficiency, msr_die_away, msr_plus_p, msr_plus_g,
             msr_plus_d, msr_plus_classes, msr_plus_count, msr_sigma_needed);
    boot();
    generator_defaults();
    pg_set(-1, "amp_min", 200.0);
    pg_set(-1, "amp_max", 4000.0);
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels('1);
    load_model("model_trained.apb");
    safe_latency();
    cm_tb.u_ring.configure(RING_ADDR, 'h40000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 90, 90, 4);
    start_run();
    host_start(10000);
    samples(80);
    msr_setup(msr_plus_p, msr_plus_g, msr_plus_d, msr_plus_count, (msr_plus_classes << 16) | 'hFFFF, label);
    msr_clear(label);

    // Poisson pulses on every channel and correlated bursts across them
    pg_burst_set("efficiency", msr_efficiency);
    pg_burst_set("die_away", msr_die_away);
    pg_burst_set("amp_min", 200.0);
    pg_burst_set("amp_max", 4000.0);
    pg_burst_set("rate_cps", msr_burst_rate);
    pg_set(-1, "rate_cps", msr_poisson);
    cycles(4000);

    // Two runs added up, every result read between them
    msr_start({label, " run 1"});
    msr_compare({label, " run 1"});
    first = msr_last;
    msr_start({label, " run 2"});
    msr_compare({label, " runs 1 and 2"});
    both = msr_last;

    // The same settings on Poisson pulses alone
    pg_burst_set("rate_cps", 0.0);
    cycles(4000);
    msr_clear({label, " Poisson only"});
    msr_start({label, " Poisson only"});
    msr_compare({label, " Poisson only"});

    pg_set(-1, "rate_cps", 0.0);
    samples(400);
    host_stop();
    stop_run(label, 1'b0);

    pulses = 0;
    for (int index = 0; index < pg_burst_count(); index++) begin
      if (pg_burst_truth(index, start, detected) >= 0) pulses += detected;
    end
    $display("MSR bursts: %0d drawn, %0d pulses from them", pg_burst_count(), pulses);
    msr_reals(first[MSR_R_TRIGGERS], first[MSR_R_RA_SUM], first[MSR_R_A_SUM], "correlated run 1",
              unused_reals, unused_sigma);
    msr_reals(both[MSR_R_TRIGGERS] - first[MSR_R_TRIGGERS], both[MSR_R_RA_SUM] - first[MSR_R_RA_SUM],
              both[MSR_R_A_SUM] - first[MSR_R_A_SUM], "correlated run 2", unused_reals, unused_sigma);
    msr_reals(both[MSR_R_TRIGGERS], both[MSR_R_RA_SUM], both[MSR_R_A_SUM], "correlated runs 1 and 2",
              reals[0], sigma[0]);
    msr_reals(msr_last[MSR_R_TRIGGERS], msr_last[MSR_R_RA_SUM], msr_last[MSR_R_A_SUM], "Poisson only",
              reals[1], sigma[1]);
    difference = reals[0] - reals[1];
    spread     = $sqrt(sigma[0] * sigma[0] + sigma[1] * sigma[1]);
    $display("MSR excess reals per trigger %0.5f, sigma %0.5f (%0.2f sigma); each sigma is sqrt(RA_SUM + A_SUM) / S, the two combined in quadrature",
             difference, spread, spread > 0.0 ? difference / spread : 0.0);
    if (msr_sigma_needed <= 0.0) begin
      $display("MSR comparison with the Poisson-only run skipped on this line (+msr_sigma=0); every result was still checked against the model");
    end else if (spread <= 0.0 || difference < msr_sigma_needed * spread) begin
      tb_error($sformatf("%s: correlated reals per trigger exceed the Poisson-only ones by %0.5f, below %0.1f sigma of %0.5f",
                         label, difference, msr_sigma_needed, spread));
    end
  endtask
