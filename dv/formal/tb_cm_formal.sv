// ============================================================================
// tb_cm_formal.sv : random run of the proof wrapper in simulation
// ============================================================================

module tb_cm_formal;
  import cm_pkg::*;

  localparam int unsigned NUM_CHAN = 4;
  localparam int unsigned CHAN_W = $clog2(NUM_CHAN);
  localparam int unsigned CYCLES = 200000;
  localparam int unsigned RUNS = 8;

  logic                                   clk;
  logic                                   rst_n;
  logic [TREE_COUNT_W-1:0]                tree_max;
  logic [   NUM_BANKS-1:0][TREE_COUNT_W-1:0] tree_count;
  logic [   LATENCY_W-1:0]                latency;
  logic [    NUM_CHAN-1:0][LATENCY_W-1:0] feature_delay;
  logic [     STAMP_W-1:0]                cycle_start;
  logic [      CHAN_W-1:0]                watch_channel;
  logic [  NUM_CHAN/2-1:0]                record_valid;
  logic [  NUM_CHAN/2-1:0]                record_odd;
  logic [  NUM_CHAN/2-1:0]                record_age_two;
  logic [  NUM_CHAN/2-1:0]                record_tag;
  logic                                   swap;
  logic                                   drain_end;
  class_e                                 tree_class;
  logic [    NUM_CHAN-1:0]                neutron;
  logic [    NUM_CHAN-1:0]                gamma;
  logic [    NUM_CHAN-1:0]                pileup;
  logic [    NUM_CHAN-1:0]                saturated;
  logic                                   watch_idle;

  cm_formal_engine #(
      .NUM_CHAN(NUM_CHAN)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cfg_tree_max_i      (tree_max),
      .cfg_tree_count_i    (tree_count),
      .cfg_latency_i       (latency),
      .cfg_feature_delay_i (feature_delay),
      .cfg_cycle_start_i   (cycle_start),
      .cfg_watch_channel_i (watch_channel),
      .env_record_valid_i  (record_valid),
      .env_record_odd_i    (record_odd),
      .env_record_age_two_i(record_age_two),
      .env_record_tag_i    (record_tag),
      .env_swap_i          (swap),
      .env_drain_end_i     (drain_end),
      .env_tree_class_i    (tree_class),
      .rel_out_neutron_o   (neutron),
      .rel_out_gamma_o     (gamma),
      .rel_out_pileup_o    (pileup),
      .rel_out_saturated_o (saturated),
      .watch_idle_o        (watch_idle)
  );

  // ==========================================================================
  // Clock
  // ==========================================================================
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Settings
  // ==========================================================================
  int unsigned seed;
  int unsigned trees;
  int unsigned wait_bound;
  int unsigned spacing;
  int unsigned delay_max;
  int unsigned load_percent;
  logic        full_bank;

  task automatic pick_settings(input int unsigned run);
    int unsigned latency_min;
    int unsigned dead_time;
    // T_max = 1, 2 and 3 twice each, where the wait covers are met, then any
    // T_max. One bank takes T_max and the other any count up to it, except in
    // the first three runs, which keep both at T_max and L near L_min.
    trees       = run < 6 ? run % 3 + 1 : $urandom_range(64, 1);
    wait_bound  = (NUM_CHAN - 1) * trees + ((trees > 2) ? trees - 1 : 1);
    delay_max   = $urandom_range(3) == 0 ? 612 : $urandom_range(20, 2);
    latency_min = delay_max + AGE_MAX + wait_bound + trees - 1 + ENGINE_DEPTH + RELEASE_SETUP;
    latency     = LATENCY_W'($urandom_range(2) == 0 && run >= 3 ? $urandom_range(4095, latency_min) :
                                                                  $urandom_range(latency_min + 8, latency_min));
    dead_time   = (wait_bound + 2) / 2;
    if ((int'(latency) + 15) / 16 > dead_time) dead_time = (int'(latency) + 15) / 16;
    spacing = 2 * dead_time;
    tree_max = TREE_COUNT_W'(trees);
    full_bank = 1'($urandom());
    tree_count[full_bank]  = TREE_COUNT_W'(trees);
    tree_count[!full_bank] = TREE_COUNT_W'(run < 3 ? trees : $urandom_range(trees, 1));
    for (int ch = 0; ch < NUM_CHAN; ch++) begin
      feature_delay[ch] = LATENCY_W'($urandom_range(delay_max, 2));
    end
    cycle_start   = STAMP_W'($urandom());
    watch_channel = CHAN_W'($urandom());
    load_percent  = run % 2 == 0 ? 100 : $urandom_range(100, 5);
  endtask

  // ==========================================================================
  // Records
  // ==========================================================================
  // Each channel waits its spacing after a record, then offers one at random
  int unsigned gap      [NUM_CHAN];
  int unsigned strobes;
  int unsigned watched;
  int unsigned pause;

  always @(posedge clk) begin
    if (!rst_n) begin
      record_valid <= '0;
      record_tag   <= '0;
      swap         <= 1'b0;
      drain_end    <= 1'b0;
      pause = 0;
      for (int ch = 0; ch < NUM_CHAN; ch++) gap[ch] = spacing;
    end else begin
      logic [NUM_CHAN/2-1:0] valid;
      logic [NUM_CHAN/2-1:0] odd;
      logic [NUM_CHAN/2-1:0] tag;
      logic                  tag_taken;
      valid  = '0;
      odd    = '0;
      tag    = '0;
      tag_taken = 1'b0;
      for (int ch = 0; ch < NUM_CHAN; ch++) begin
        if (gap[ch] < spacing) gap[ch]++;
      end
      // Records stop now and then for a little over L cycles, as when RUN is
      // cleared, so that a drain can end early on an empty path
      if (pause > 0) begin
        pause--;
      end else if ($urandom_range(4095) == 0) begin
        pause = int'(latency) + 64;
      end
      for (int pair = 0; pair < NUM_CHAN / 2; pair++) begin
        int unsigned ch;
        odd[pair] = 1'($urandom());
        ch = 2 * pair + odd[pair];
        if (pause == 0 && gap[ch] >= spacing && $urandom_range(99) < load_percent) begin
          valid[pair] = 1'b1;
          gap[ch]     = 0;
          if (ch == int'(watch_channel) && watch_idle && !tag_taken && $urandom_range(3) == 0) begin
            tag[pair] = 1'b1;
            tag_taken    = 1'b1;
            watched++;
          end
        end
      end
      record_valid   <= valid;
      record_odd     <= odd;
      record_age_two <= (NUM_CHAN / 2)'($urandom());
      record_tag     <= tag;
      tree_class     <= class_e'($urandom());
      // A swap is requested at random and taken once the other bank is
      // standby. An early drain end is taken only when the path is empty.
      swap           <= $urandom_range(63) == 0;
      drain_end      <= $urandom_range(7) == 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) strobes += $countones({neutron, gamma, pileup, saturated});
  end

  // ==========================================================================
  // Cover report
  // ==========================================================================
  // Every cover of the proof that is reachable must be hit. The grant at W on
  // even channels and at T = 3 is proved unreachable, so its count is shown only.
  int unsigned missed;

  task automatic report_cover(input string name, input int unsigned hits, input bit reachable);
    $display("cover %s hit %0d times%s", name, hits, reachable ? "" : ", proved unreachable");
    if (reachable && hits == 0) missed++;
  endtask

  task automatic report_covers();
    missed = 0;
    for (int ch = 0; ch < NUM_CHAN; ch++) begin
      report_cover($sformatf("grant_at_bound[%0d]", ch), u_dut.u_checker.hits_at_bound[ch], ch % 2 == 1);
      report_cover($sformatf("grant_at_tight[%0d]", ch), u_dut.u_checker.hits_at_tight[ch], 1'b1);
      report_cover($sformatf("grant_at_tight_three[%0d]", ch), u_dut.u_checker.hits_at_tight_three[ch],
                   1'b1);
      report_cover($sformatf("release[%0d]", ch), u_dut.u_checker.hits_release[ch], 1'b1);
    end
    report_cover("grant_at_bound_three", u_dut.u_checker.hits_at_bound_three, 1'b0);
    report_cover("back_to_back", u_dut.u_checker.hits_back_to_back, 1'b1);
    report_cover("same_edge", u_dut.u_checker.hits_same_edge, 1'b1);
    report_cover("watch_done", u_dut.u_checker.hits_watch_done, 1'b1);
    report_cover("watch_behind", u_dut.u_checker.hits_watch_behind, 1'b1);
    report_cover("queue_two", u_dut.u_checker.hits_queue_two, 1'b1);
    report_cover("wrap", u_dut.u_checker.hits_wrap, 1'b1);
    report_cover("bank_mixed", u_dut.u_checker.hits_bank_mixed, 1'b1);
    report_cover("bank_back_to_back", u_dut.u_checker.hits_bank_back_to_back, 1'b1);
    report_cover("bank_hold_old", u_dut.u_checker.hits_bank_hold_old, 1'b1);
    report_cover("bank_hold_new", u_dut.u_checker.hits_bank_hold_new, 1'b1);
    report_cover("bank_drain_end", u_dut.u_checker.hits_bank_drain_end, 1'b1);
    report_cover("bank_swap_back", u_dut.u_checker.hits_bank_swap_back, 1'b1);
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    strobes = 0;
    watched = 0;

    // Settings change only in reset, as the proof takes them stable
    for (int run = 0; run < RUNS; run++) begin
      rst_n = 1'b1;
      #0.2 rst_n = 1'b0;
      pick_settings(run);
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      $display("run %0d: T_max %0d, T_b %0d and %0d, L %0d, spacing %0d", run, trees, tree_count[0],
               tree_count[1], latency, spacing);
      repeat (CYCLES / RUNS) @(posedge clk);
    end

    $display("strobes %0d, watched pulses %0d", strobes, watched);
    report_covers();
    if (strobes > 0 && watched > 0 && missed == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d covers not hit, %0d strobes, %0d watched pulses", missed, strobes,
               watched);
    end
    $finish;
  end

endmodule
