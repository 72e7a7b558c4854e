// ============================================================================
// cm_tb_test_gain_loop.svh : gain tracking loop steps of the top-level tests
// ============================================================================

  // ==========================================================================
  // Loop registers and timing
  // ==========================================================================
  localparam int LOOP_CTRL      = 'h180;
  localparam int LOOP_EDGE      = 'h184;
  localparam int LOOP_HALF      = 'h188;
  localparam int LOOP_WEIGHT    = 'h18C;
  localparam int LOOP_THRESHOLD = 'h190;
  localparam int LOOP_STEP      = 'h194;
  localparam int LOOP_LIMIT     = 'h198;
  localparam int LOOP_LIVE      = 'h1C0;

  localparam int LOOP_IRQ_LIMIT = 15;

  // G_1, G_2 and the read lags of GAIN_LIVE's G and A and of GAIN_LIMIT
  localparam longint LOOP_UPDATE_LAG     = 4;
  localparam longint LOOP_LOAD_LEAD      = 20;
  localparam longint LOOP_READ_GAIN_LAG  = 6;
  localparam longint LOOP_READ_ACCUM_LAG = 5;
  localparam longint LOOP_READ_LIMIT_LAG = 7;

  // Energy scale: a wanted gain of 4,096 with a shift of 12 gives the gain a
  // resolution of 1 in 4,096. THR, PRE, LONG and SUM_SHIFT keep their reset
  // values, which the lock gain is computed with.
  localparam int  LOOP_ENERGY_SHIFT  = 12;
  localparam int  LOOP_GAIN_WANTED   = 4096;
  localparam int  LOOP_TRIGGER       = 100;
  localparam int  LOOP_PRE           = 8;
  localparam int  LOOP_LONG          = 64;
  localparam int  LOOP_SUM_SHIFT     = 0;
  localparam int  LOOP_SINKS         = 'h003F0B6D;

  // Cs-137 line with 10% FWHM at its Compton edge
  localparam real LOOP_LINE_KEV      = 661.657;
  localparam real LOOP_RESOLUTION    = 0.10;
  localparam real LOOP_CODES_PER_KEV = 20.0;

  // Reference spectrum scan
  localparam int  LOOP_SCAN_WIDTH    = 512;
  localparam int  LOOP_SCAN_BINS     = 192;

  // ==========================================================================
  // Loop state of the tests
  // ==========================================================================
  int          loop_edge_energy;
  int          loop_half_width;
  int          loop_low_weight;
  int          loop_high_weight;
  int          loop_threshold;
  int          loop_step;
  int          loop_limit;
  bit [15:0]   loop_tracked;
  int          loop_base     [NUM_CHANNELS];
  int          loop_gain     [NUM_CHANNELS];
  int          loop_accum    [NUM_CHANNELS];
  string       loop_kind     [NUM_CHANNELS];

  // Gain track, one row of sixteen reads a period, each with the edge at
  // which its transfer completed
  longint      loop_track_edge [$];
  longint      loop_track_read [$];
  int          loop_track_gain [$];
  int          loop_track_accum[$];
  longint      loop_limit_read [$];
  int unsigned loop_limit_value[$];
  bit          loop_sampling;
  bit          loop_sampler_active;

  // Bursts of back-to-back reads of one tracked channel
  longint      loop_burst_read   [$];
  int          loop_burst_channel[$];
  int          loop_burst_gain   [$];
  int          loop_burst_accum  [$];
  bit          loop_burst_active;
  int          loop_samples;
  int unsigned loop_untracked_reads;

  // Reference loop: flags since the settings, and each channel's counted
  // decisions of the last run with G and A after them
  bit [15:0]   loop_reference_limits;
  longint      loop_reference_flagged[NUM_CHANNELS];
  longint      loop_reference_decide [NUM_CHANNELS][$];
  int          loop_reference_gain   [NUM_CHANNELS][$];
  int          loop_reference_accum  [NUM_CHANNELS][$];
  int          loop_reference_first  [NUM_CHANNELS][2];

  // Gamma records of the last run in the two windows
  longint      loop_low_count [NUM_CHANNELS];
  longint      loop_high_count[NUM_CHANNELS];
  longint      loop_gammas    [NUM_CHANNELS];

  function automatic int loop_live(int ch);
    return LOOP_LIVE + 4 * ch;
  endfunction

  // ==========================================================================
  // Register access
  // ==========================================================================
  task automatic loop_configure();
    cm_tb.u_apb.write(LOOP_THRESHOLD, 32767);
    cm_tb.u_apb.write(LOOP_EDGE, 32'(loop_edge_energy) & 'h1FFFFF);
    cm_tb.u_apb.write(LOOP_HALF, loop_half_width);
    cm_tb.u_apb.write(LOOP_WEIGHT, (loop_high_weight << 8) | loop_low_weight);
    cm_tb.u_apb.write(LOOP_THRESHOLD, loop_threshold);
    cm_tb.u_apb.write(LOOP_STEP, (loop_limit << 16) | loop_step);
    cm_tb.u_apb.write(LOOP_LIMIT, 'hFFFF);
    cm_tb.u_apb.write(REG_IRQ_STATUS, 1 << LOOP_IRQ_LIMIT);
    loop_reference_limits = '0;
    foreach (loop_reference_flagged[ch]) loop_reference_flagged[ch] = -1;
  endtask

  task automatic loop_set_base(input int ch, input int base);
    loop_base[ch] = base;
    cm_tb.u_apb.write(ch_reg(ch, CH_ENERGY), (LOOP_ENERGY_SHIFT << 16) | base);
  endtask

  // GAIN_LIVE of one channel, compared with the model by the APB driver,
  // which returns at the completion edge
  task automatic loop_read(input int ch, output int gain, output int accum, output longint done);
    int unsigned value;
    cm_tb.u_apb.read_ok(loop_live(ch), value);
    done  = tb_edge;
    gain  = int'(value[15:0]);
    accum = int'($signed(value[31:16]));
  endtask

  // Every channel's G and A, and GAIN_LIMIT. An untracked channel must hold
  // exactly its G_0 with A at 0.
  task automatic loop_sample(input string label, input bit keep_row);
    int unsigned limits;
    longint      done[NUM_CHANNELS];
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      loop_read(ch, loop_gain[ch], loop_accum[ch], done[ch]);
      if (!loop_tracked[ch]) begin
        loop_untracked_reads++;
        if (loop_gain[ch] != loop_base[ch] || loop_accum[ch] != 0) begin
          tb_error($sformatf("%s: untracked channel %0d reads G %0d and A %0d, G_0 is %0d", label,
                             ch, loop_gain[ch], loop_accum[ch], loop_base[ch]));
        end
      end
    end
    cm_tb.u_apb.read_ok(LOOP_LIMIT, limits);
    loop_limit_read.push_back(tb_edge);
    loop_limit_value.push_back(limits);
    if (keep_row) begin
      loop_track_edge.push_back(tb_edge);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        loop_track_read.push_back(done[ch]);
        loop_track_gain.push_back(loop_gain[ch]);
        loop_track_accum.push_back(loop_accum[ch]);
      end
    end
    loop_samples++;
  endtask

  // Periodic reads while the run goes on. The stop waits for the sampler to
  // leave, so that its last row cannot interleave with a later one.
  task automatic loop_sampler_start(input int period, input string label);
    loop_sampling       = 1'b1;
    loop_sampler_active = 1'b1;
    fork
      begin
        while (loop_sampling) begin
          for (int waited = 0; waited < period && loop_sampling; waited += 100) cycles(100);
          if (loop_sampling) loop_sample(label, 1'b1);
        end
        loop_sampler_active = 1'b0;
      end
    join_none
  endtask

  // Every `period` edges one tracked channel, a new one each time, is read
  // back to back for `length` edges. Its reads then complete at every
  // distance from its decisions, so each read lag is met exactly.
  task automatic loop_bursts_start(input int period, input int length);
    loop_burst_active = 1'b1;
    fork
      begin
        int ch;
        ch = 0;
        while (loop_sampling) begin
          longint start;
          for (int waited = 0; waited < period && loop_sampling; waited += 100) cycles(100);
          while (!loop_tracked[ch]) ch = (ch + 1) % NUM_CHANNELS;
          start = tb_edge;
          while (loop_sampling && tb_edge < start + longint'(length)) begin
            int     gain;
            int     accum;
            longint done;
            loop_read(ch, gain, accum, done);
            loop_burst_read.push_back(done);
            loop_burst_channel.push_back(ch);
            loop_burst_gain.push_back(gain);
            loop_burst_accum.push_back(accum);
          end
          ch = (ch + 1) % NUM_CHANNELS;
        end
        loop_burst_active = 1'b0;
      end
    join_none
  endtask

  task automatic loop_sampler_stop();
    loop_sampling = 1'b0;
    wait (!loop_sampler_active && !loop_burst_active);
  endtask

  // ==========================================================================
  // Records of the last run
  // ==========================================================================
  // Gammas of every channel in each window, taken from the entries of the
  // event ring, which the ring scoreboard has compared with the model
  function automatic void loop_count_windows();
    foreach (loop_low_count[ch]) begin
      loop_low_count[ch]  = 0;
      loop_high_count[ch] = 0;
      loop_gammas[ch]     = 0;
    end
    foreach (cm_tb.u_ring.kept[index]) begin
      int unsigned ch;
      int          energy;
      ch     = cm_tb.u_ring.entry_channel(cm_tb.u_ring.kept[index]);
      energy = int'($signed(cm_tb.u_ring.kept[index][4][20:0]));
      if (cm_tb.u_ring.entry_class(cm_tb.u_ring.kept[index]) != int'(CLASS_GAMMA)) continue;
      loop_gammas[ch]++;
      if (energy >= loop_edge_energy - loop_half_width && energy < loop_edge_energy) begin
        loop_low_count[ch]++;
      end else if (energy >= loop_edge_energy && energy < loop_edge_energy + loop_half_width) begin
        loop_high_count[ch]++;
      end
    end
  endfunction

  function automatic void loop_track_clear();
    loop_track_edge.delete();
    loop_track_read.delete();
    loop_track_gain.delete();
    loop_track_accum.delete();
    loop_limit_read.delete();
    loop_limit_value.delete();
    loop_burst_read.delete();
    loop_burst_channel.delete();
    loop_burst_gain.delete();
    loop_burst_accum.delete();
  endfunction

  // ==========================================================================
  // Histogram set-up
  // ==========================================================================
  // Every class goes to the event ring and the histogram, whose energy axis
  // spans about 1.6 E_c
  task automatic loop_histogram_setup();
    int shift;
    shift = 0;
    while ((64 << shift) < loop_edge_energy + loop_edge_energy / 2 + loop_edge_energy / 8) shift++;
    cm_tb.u_apb.write(REG_HIST_ENERGY, shift << 24);
    cm_tb.u_apb.write(REG_HIST_SCORE, (6 << 24) | ('h1000000 - 2048));
    for (int ch = 0; ch < NUM_CHANNELS; ch++) cm_tb.u_apb.write(ch_reg(ch, CH_SINKS), LOOP_SINKS);
  endtask

  task automatic loop_histogram_check(input string label);
    int unsigned drops;
    hist_bins_expect(label, 1'b0);
    cm_tb.u_apb.read_ok(REG_FAB_DROP_HIST, drops);
    if (drops != 0) tb_error($sformatf("%s: FAB_DROP_HIST %0d", label, drops));
    cm_tb.u_apb.read_ok(REG_HIST_DROPS, drops);
    if (drops != 0) tb_error($sformatf("%s: HIST_DROPS %0d", label, drops));
  endtask

  // ==========================================================================
  // Generator
  // ==========================================================================
  // Every channel's gammas come from the Compton spectrum; neutrons keep the
  // amplitudes of the trained-model tests
  task automatic loop_source();
    generator_defaults();
    pg_set(-1, "amp_min", 200.0);
    pg_set(-1, "amp_max", 4000.0);
    pg_compton(-1, 1, LOOP_LINE_KEV, LOOP_RESOLUTION, pg_compton_edge(LOOP_LINE_KEV),
               LOOP_CODES_PER_KEV);
    pg_gain_constant(-1, 1.0);
  endtask

  // Sample of channel ch that arrives at the current edge
  function automatic real loop_sample_index(int ch);
    return real'((tb_edge - cm_tb.u_adc.first_edge[ch]) / 2);
  endfunction

  function automatic real loop_fractions(int ch, int edge_energy, int half, real gain, real factor,
                                         output real low, output real high);
    return pg_lock_fractions(ch, LOOP_TRIGGER, LOOP_PRE, LOOP_LONG, LOOP_SUM_SHIFT,
                             LOOP_ENERGY_SHIFT, 0, edge_energy, half, gain, factor, low, high);
  endfunction

  // G* of channel ch for the loop settings and its gain factor at `sample`
  function automatic real loop_lock_gain(int ch, real sample);
    return pg_lock_gain(ch, LOOP_TRIGGER, LOOP_PRE, LOOP_LONG, LOOP_SUM_SHIFT, LOOP_ENERGY_SHIFT, 0,
                        loop_edge_energy, loop_half_width, loop_low_weight, loop_high_weight,
                        pg_gain_at(ch, sample));
  endfunction

  // ==========================================================================
  // Settings from the reference spectrum
  // ==========================================================================
  // The spectrum of the wanted gain is tabulated in bins of the energy
  // feature. E_c is placed where the edge has fallen to two thirds of its
  // maximum and H is 20% of E_c, the widest of the usual range, for the
  // most window gammas. The reference window ratio N_high / N_low is
  // returned.
  task automatic loop_choose_edge(input string label, output real ratio);
    real density[LOOP_SCAN_BINS];
    real low;
    real high;
    real level;
    int  top;
    int  peak;
    int  crossing;
    top = -1;
    for (int bin = 0; bin < LOOP_SCAN_BINS; bin++) begin
      if (loop_fractions(0, (bin + 1) * LOOP_SCAN_WIDTH, LOOP_SCAN_WIDTH, real'(LOOP_GAIN_WANTED),
                         1.0, low, high) < 0.0) begin
        tb_error($sformatf("%s: the generator refuses the spectrum scan at bin %0d", label, bin));
        ratio = 0.0;
        return;
      end
      density[bin] = low;
      if (low > 0.0) top = bin;
    end
    if (top < 8 || top >= LOOP_SCAN_BINS - 1) begin
      tb_error($sformatf("%s: the reference spectrum ends at bin %0d of the %0d scanned", label, top,
                         LOOP_SCAN_BINS));
      ratio = 0.0;
      return;
    end

    // Edge maximum in the upper half of the spectrum, then two thirds of it
    peak = top / 2;
    for (int bin = top / 2; bin <= top; bin++) if (density[bin] > density[peak]) peak = bin;
    level    = density[peak] * 2.0 / 3.0;
    crossing = peak;
    while (crossing <= top && density[crossing] > level) crossing++;
    loop_edge_energy = int'(real'(crossing) * LOOP_SCAN_WIDTH
                            + real'(LOOP_SCAN_WIDTH) * (density[crossing - 1] - level)
                            / (density[crossing - 1] - density[crossing]));
    loop_half_width = (loop_edge_energy + 2) / 5;

    void'(loop_fractions(0, loop_edge_energy, loop_half_width, real'(LOOP_GAIN_WANTED), 1.0, low,
                         high));
    ratio = low > 0.0 ? high / low : 0.0;
    $display("GAIN %s reference spectrum at G = %0d: edge maximum at E = %0d, E_c %0d, H %0d, window fractions low %0.4f high %0.4f, N_high / N_low %0.4f",
             label, LOOP_GAIN_WANTED, peak * LOOP_SCAN_WIDTH + LOOP_SCAN_WIDTH / 2,
             loop_edge_energy, loop_half_width, low, high, ratio);
  endtask

  // Weights of 1 to 8 nearest the ratio, the smaller pair on a tie
  function automatic void loop_weights_for(real ratio);
    real best;
    best = 1.0e9;
    for (int high_weight = 1; high_weight <= 8; high_weight++) begin
      for (int low_weight = 1; low_weight <= 8; low_weight++) begin
        real miss;
        miss = real'(low_weight) / real'(high_weight) - ratio;
        if (miss < 0.0) miss = -miss;
        if (miss < best - 1.0e-9) begin
          best             = miss;
          loop_low_weight  = low_weight;
          loop_high_weight = high_weight;
        end
      end
    end
  endfunction

  // ==========================================================================
  // Run set-up
  // ==========================================================================
  task automatic loop_block_begin();
    loop_source();
    cm_tb.u_adc.set_phase(16'(prng_next(prng)));
    cm_tb.u_adc.start();
    enable_channels('1);
    load_model("model_trained.apb");
    safe_latency();
  endtask

  // Loop settings, G_0 of every channel, the tracked mask and the histogram
  task automatic loop_block_settings();
    loop_configure();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) loop_set_base(ch, loop_base[ch]);
    cm_tb.u_apb.write(LOOP_CTRL, 32'(loop_tracked));
    loop_histogram_setup();
    cm_tb.u_ring.configure(RING_ADDR, 'h40000);
    cm_tb.u_axi.configure_delays(prng_next(prng), 90, 90, 4);
    $display("GAIN settings: E_c %0d, H %0d, a %0d, b %0d, K %0d, S %0d, M %0d, tracked 0x%04h",
             loop_edge_energy, loop_half_width, loop_low_weight, loop_high_weight, loop_threshold,
             loop_step, loop_limit, loop_tracked);
  endtask

  // One run of 16 x 1 Mcps. Every record and strobe is compared with the
  // model, and the ring's entries are kept for the window counts.
  task automatic loop_run(input string label, input longint edges, input int read_period);
    cm_tb.u_ring.keep = 1'b1;
    start_run();
    host_start(10000);
    samples(80);
    loop_sample(label, 1'b1);
    loop_sampler_start(read_period, label);
    loop_bursts_start(20000, 2000);
    pg_set(-1, "rate_cps", 1.0e6);
    while (edges > 0) begin
      cycles(edges > 100000 ? 100000 : int'(edges));
      edges -= 100000;
    end
    pg_set(-1, "rate_cps", 0.0);
    samples(latency / 2 + 400);
    loop_sampler_stop();
    host_stop();
    stop_run(label, 1'b0);
    cm_tb.u_ring.keep = 1'b0;
    loop_sample(label, 1'b1);
    loop_count_windows();
    loop_reference(label);
  endtask

  // ==========================================================================
  // Reports
  // ==========================================================================
  function automatic string loop_signed(real value);
    return $sformatf("%s%0.2f", value < 0.0 ? "-" : "+", value < 0.0 ? -value : value);
  endfunction

  function automatic string loop_padded(string text, int width);
    string padded;
    padded = text;
    while (padded.len() < width) padded = {padded, " "};
    return padded;
  endfunction

  task automatic loop_print_track(input string label);
    string line;
    line = "";
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (loop_tracked[ch]) line = {line, $sformatf(" %6d", ch)};
    end
    $display("GAIN %s track: G of each tracked channel, by the edge k at which the row's reads ended", label);
    $display("GAIN %s track %10s%s", label, "edge k", line);
    foreach (loop_track_edge[row]) begin
      line = "";
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (loop_tracked[ch]) line = {line, $sformatf(" %6d", loop_track_gain[NUM_CHANNELS * row + ch])};
      end
      $display("GAIN %s track %10d%s", label, loop_track_edge[row], line);
    end
  endtask

  // Per channel: G_0, the final G, G*, their difference, the model's steps
  // and the gamma window counts of the run. A tracked channel's final G
  // must lie within 3% of G*.
  task automatic loop_print_final(input string label, input real sample[NUM_CHANNELS],
                                  input bit check_lock);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      int  up;
      int  down;
      real lock;
      real miss;
      cm_model_gain_step_count(ch, up, down);
      lock = loop_lock_gain(ch, sample[ch]);
      miss = lock > 0.0 ? 100.0 * (real'(loop_gain[ch]) - lock) / lock : 0.0;
      $display("GAIN %s channel %2d %s G_0 %5d  G %5d  G* %8.1f  %s%%  steps up %4d down %4d  gammas %6d  low window %5d  high window %5d",
               label, ch, loop_padded(loop_kind[ch], 30), loop_base[ch], loop_gain[ch], lock,
               loop_signed(miss), up, down, loop_gammas[ch], loop_low_count[ch],
               loop_high_count[ch]);
      if (loop_tracked[ch] && check_lock) begin
        if (lock <= 0.0) begin
          tb_error($sformatf("%s: the generator gives no lock gain for channel %0d", label, ch));
        end else if (miss > 3.0 || miss < -3.0) begin
          tb_error($sformatf("%s: channel %0d ends at G %0d, %s%% from G* %0.1f", label, ch,
                             loop_gain[ch], loop_signed(miss), lock));
        end
      end
    end
  endtask
