// ============================================================================
// tb_cm_formal_rel.sv : release stage harness for the fine field proof
// ============================================================================

module tb_cm_formal_rel
  import cm_pkg::*;
#(
    parameter int unsigned PROOF_CHAN  = 4,
    parameter int unsigned PROOF_DEPTH = 4
)
`ifdef FORMAL
(
    input logic                                  clk_i,
    input logic [   LATENCY_W-1:0]               cfg_latency_i,
    input logic [   CHANNEL_W-1:0]               cfg_watch_channel_i,
    input logic                                  env_watch_pick_i,
    input logic [     STAMP_W-1:0]               env_lead_i,
    input decision_t                             env_decision_i
);
`else
();
`endif

  // ==========================================================================
  // Reduced size
  // ==========================================================================
  // At four channels the wait bound is W = 3 T + max(T - 1, 1), 4 at T_max =
  // 1, so two releases of a channel are 2 DT - 1 = 5 edges apart. A lead of
  // 17 edges lets a queue fill its four entries, and one of 21 could
  // overflow it.
  localparam int unsigned PROOF_SPACING  = 5;
  localparam int unsigned PROOF_LIFE_MAX = 20;

  // The proof builds the reduced release stage only. Simulation also runs
  // one of the full size beside it, with its own decisions.
`ifdef FORMAL
  localparam int unsigned SIZES = 1;
`else
  localparam int unsigned SIZES = 2;
  localparam int unsigned CYCLES = 240000;
  localparam int unsigned RUNS = 12;
`endif

  // The reset clears flops at once and also disables the assertions, which
  // sample it on the clock
  logic clk;
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

`ifdef FORMAL
  // Reset is asserted in the first cycle only. It comes from an initialized
  // flop rather than a free input, so that the counter is a constant of each
  // step of a bounded run.
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assign clk   = clk_i;
  assign rst_n = !first_q;
`endif

  for (genvar size = 0; size < SIZES; size++) begin : g_size
    localparam int unsigned NUM_CHAN    = size == 0 ? PROOF_CHAN : NUM_CHANNELS;
    localparam int unsigned QUEUE_DEPTH = size == 0 ? PROOF_DEPTH : REL_QUEUE_DEPTH;
    localparam int unsigned CHAN_W      = $clog2(NUM_CHAN);
    localparam int unsigned SPACING     = size == 0 ? PROOF_SPACING : 17;

    // Simulation takes any lead up to 4,095 edges and keeps the queue bound
    // itself
`ifdef FORMAL
    localparam int unsigned LIFE_MAX = PROOF_LIFE_MAX;
`else
    localparam int unsigned LIFE_MAX = 4094;
`endif

    logic      [LATENCY_W-1:0] latency;
    logic      [  STAMP_W-1:0] cycle_start;
    logic      [   CHAN_W-1:0] watch_channel;
    logic                      watch_pick;
    decision_t                 decision;

    // ========================================================================
    // Release counter
    // ========================================================================
    logic [STAMP_W-1:0] count_q;
    logic [STAMP_W-1:0] cycle;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else begin
        count_q <= count_q + 1'b1;
      end
    end

    assign cycle = count_q + cycle_start;

    // ========================================================================
    // Release stage
    // ========================================================================
    global_cfg_t                           global_cfg;
    logic        [NUM_CHAN-1:0]             neutron;
    logic        [NUM_CHAN-1:0]             gamma;
    logic        [NUM_CHAN-1:0]             pileup;
    logic        [NUM_CHAN-1:0]             saturated;
    logic        [NUM_CHAN-1:0][FINE_W-1:0] fine;

    // The late and busy flags go to cm_regs, which is not modelled. The unit
    // checker asserts that the late flag is never raised.
    /* verilator lint_off UNUSEDSIGNAL */
    logic                                   late;
    logic                                   busy;
    /* verilator lint_on UNUSEDSIGNAL */

    assign global_cfg = '{
            run: 1'b1,
            tree_max: TREE_COUNT_W'(1),
            tree_count: {NUM_BANKS{TREE_COUNT_W'(1)}},
            base_score: '0,
            class_last: '0,
            class_map: {NUM_BANKS{CLASS_MAP_RESET}},
            latency: latency,
            sync_value: '0
        };

    cm_rel #(
        .NUM_CHAN   (NUM_CHAN),
        .QUEUE_DEPTH(QUEUE_DEPTH)
    ) u_rel (
        .clk_i              (clk),
        .rst_ni             (rst_n),
        .tree_rel_decision_i(decision),
        .regs_rel_global_i  (global_cfg),
        .time_rel_cycle_i   (cycle),
        .rel_out_neutron_o  (neutron),
        .rel_out_gamma_o    (gamma),
        .rel_out_pileup_o   (pileup),
        .rel_out_saturated_o(saturated),
        .rel_tof_fine_o     (fine),
        .rel_regs_late_o    (late),
        .rel_regs_busy_o    (busy)
    );

    // ========================================================================
    // Release stage state
    // ========================================================================
    localparam int unsigned SLOT_W      = $clog2(QUEUE_DEPTH);
    localparam int unsigned STORE_DEPTH = NUM_CHAN * QUEUE_DEPTH;

    logic   [NUM_CHAN-1:0][   SLOT_W-1:0]              queue_read_ptr;
    logic   [NUM_CHAN-1:0][   SLOT_W-1:0]              queue_write_ptr;
    logic   [NUM_CHAN-1:0][QUEUE_DEPTH-1:0][STAMP_W-1:0] queue_time;
    class_e [NUM_CHAN-1:0][QUEUE_DEPTH-1:0]              queue_class;
    logic   [STORE_DEPTH-1:0][FINE_W-1:0]               ram_word;

    for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_queue
      assign queue_read_ptr[ch]  = u_rel.g_channel[ch].u_queue.read_ptr_q;
      assign queue_write_ptr[ch] = u_rel.g_channel[ch].u_queue.write_ptr_q;
      for (genvar slot = 0; slot < QUEUE_DEPTH; slot++) begin : g_slot
        assign queue_time[ch][slot]  = u_rel.g_channel[ch].u_queue.storage_q[slot][STAMP_W+1:2];
        assign queue_class[ch][slot] = class_e'(u_rel.g_channel[ch].u_queue.storage_q[slot][1:0]);
      end
    end

    for (genvar word = 0; word < STORE_DEPTH; word++) begin : g_word
      assign ram_word[word] = u_rel.u_fine_ram.memory_q[word];
    end

    cm_formal_rel #(
        .NUM_CHAN   (NUM_CHAN),
        .QUEUE_DEPTH(QUEUE_DEPTH),
        .LIFE_MAX   (LIFE_MAX),
        .SPACING    (SPACING)
    ) u_checker (
        .clk_i              (clk),
        .rst_ni             (rst_n),
        .cycle_i            (cycle),
        .latency_i          (latency),
        .watch_channel_i    (watch_channel),
        .watch_pick_i       (watch_pick),
        .tree_rel_decision_i(decision),
        .rel_out_neutron_i  (neutron),
        .rel_out_gamma_i    (gamma),
        .rel_out_pileup_i   (pileup),
        .rel_out_saturated_i(saturated),
        .rel_tof_fine_i     (fine),
        .queue_count_i      (u_rel.queue_count),
        .queue_ready_i      (u_rel.queue_ready),
        .queue_head_valid_i (u_rel.queue_head_valid),
        .queue_read_ptr_i   (queue_read_ptr),
        .queue_write_ptr_i  (queue_write_ptr),
        .queue_time_i       (queue_time),
        .queue_class_i      (queue_class),
        .head_fine_i        (u_rel.head_fine_q),
        .second_fine_i      (u_rel.second_fine_q),
        .ram_read_slot_i    (u_rel.ram_read_slot_q),
        .ram_write_slot_i   (u_rel.ram_write_slot_q),
        .refill_wait_i      (u_rel.refill_wait_q),
        .refill_valid_i     (u_rel.refill_valid_q),
        .refill_channel_i   (u_rel.refill_channel_q),
        .ram_word_i         (ram_word),
        .ram_rdata_i        (u_rel.ram_rdata)
    );

`ifdef FORMAL
    // The counter starts at a constant, so that every counter value of a
    // bounded run is a constant of its step. The stamp is formed from the
    // counter, L and a free lead, which the environment bounds.
    assign cycle_start   = STAMP_W'(`CYCLE_START);
`ifdef FIXED_LATENCY
    assign latency       = LATENCY_W'(`FIXED_LATENCY);
`else
    assign latency       = cfg_latency_i;
`endif
    assign watch_channel = CHAN_W'(cfg_watch_channel_i);
    assign watch_pick    = env_watch_pick_i;

    always_comb begin
      decision             = env_decision_i;
      decision.pulse.stamp = cycle + env_lead_i - STAMP_W'(latency);
    end
`else
    // ========================================================================
    // Settings
    // ========================================================================
    // life_max bounds the edges from a decision to its release. Aligned
    // runs offer most decisions to the channel with the fewest queued, each
    // at the first multiple of the spacing that its queue allows, so that
    // queues fill evenly and every channel releases and refills on one edge.
    int unsigned life_max;
    int unsigned load_percent;
    bit          aligned;

    task automatic pick_settings(input int unsigned run);
      int unsigned lives[6] = '{PROOF_LIFE_MAX, 40, 60, 90, 300, 4094};
      life_max      = lives[run % 6];
      latency       = LATENCY_W'($urandom_range(4095, life_max));
      cycle_start   = STAMP_W'($urandom());
      load_percent  = run % 3 == 0 || run % 6 == 5 ? 100 : $urandom_range(100, 10);
      aligned       = run % 2 == 1;
      watch_channel = CHAN_W'($urandom());
    endtask

    // ========================================================================
    // Decisions
    // ========================================================================
    // Each channel keeps the absolute release edges of its queued decisions,
    // which count up to and including their release edge, and the edge of
    // its last release. A decision is offered only where the environment of
    // the proof allows it.
    longint      pending     [NUM_CHAN][$];
    longint      last_release[NUM_CHAN];
    longint      now;
    int unsigned offered;

    function automatic bit allowed(logic [CHAN_W-1:0] ch, longint release_edge);
      if (pending[ch].size() >= QUEUE_DEPTH) return 1'b0;
      if (pending[ch].size() != 0) return release_edge - pending[ch][$] >= longint'(SPACING);
      return release_edge - last_release[ch] >= longint'(SPACING);
    endfunction

    // Every field is random, so that only the fields that the release stage
    // must keep reach its outputs
    /* verilator lint_off UNUSEDSIGNAL */
    function automatic decision_t random_decision();
      logic [$bits(decision_t)+31:0] bits;
      for (int word = 0; word < $bits(decision_t); word += 32) bits[word+:32] = $urandom();
      return decision_t'(bits[$bits(decision_t)-1:0]);
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    // The bookkeeping is read back within the process of the same edge
    /* verilator lint_off BLKSEQ */
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        decision   <= '0;
        watch_pick <= 1'b0;
        now = 0;
        for (int ch = 0; ch < NUM_CHAN; ch++) begin
          pending[ch].delete();
          last_release[ch] = -64;
        end
      end else begin
        decision_t          next;
        longint             next_edge;
        logic [STAMP_W-1:0] next_cycle;
        logic [ CHAN_W-1:0] ch;
        longint             lead;
        bit                 found;

        // The decision driven now is sampled at the next edge
        now++;
        next_edge  = now + 1;
        next_cycle = cycle + 1'b1;
        for (int queue = 0; queue < NUM_CHAN; queue++) begin
          while (pending[queue].size() != 0 && pending[queue][0] < next_edge) begin
            last_release[queue] = pending[queue].pop_front();
          end
        end

        next       = random_decision();
        next.valid = 1'b0;
        ch         = CHAN_W'($urandom_range(NUM_CHAN - 1));
        if (aligned && $urandom_range(4) != 0) begin
          for (int step = 0; step < NUM_CHAN; step++) begin
            logic [CHAN_W-1:0] other;
            other = CHAN_W'(now + longint'(step));
            if (pending[other].size() < pending[ch].size()) ch = other;
          end
        end
        lead       = 0;
        found      = 1'b0;
        if ($urandom_range(99) < load_percent) begin
          for (int attempt = 0; attempt < 4 && !found; attempt++) begin
            if (aligned) begin
              longint earliest;
              earliest = next_edge + longint'(RELEASE_SETUP);
              if (pending[ch].size() != 0 && pending[ch][$] + longint'(SPACING) > earliest) begin
                earliest = pending[ch][$] + longint'(SPACING);
              end
              lead = ((earliest + longint'(SPACING) - 1) / longint'(SPACING) + longint'($urandom_range(attempt))) *
                     longint'(SPACING) - next_edge;
            end else begin
              lead = longint'($urandom_range(life_max, RELEASE_SETUP));
            end
            if (lead >= longint'(RELEASE_SETUP) && lead <= longint'(life_max) && lead <= longint'(latency) &&
                allowed(ch, next_edge + lead)) begin
              pending[ch].push_back(next_edge + lead);
              found = 1'b1;
            end
          end
        end
        if (found) begin
          next.valid         = 1'b1;
          next.pulse.channel = CHANNEL_W'(ch);
          next.pulse.stamp   = next_cycle + STAMP_W'(lead) - STAMP_W'(latency);
          offered++;
        end
        decision   <= next;
        watch_pick <= $urandom_range(3) == 0;
      end
    end
    /* verilator lint_on BLKSEQ */
`endif
  end

`ifndef FORMAL
  // ==========================================================================
  // Clock
  // ==========================================================================
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Cover report
  // ==========================================================================
  // Every cover of the proof must be hit at both sizes
  int unsigned missed;

  task automatic report_cover(input string name, input int unsigned hits);
    $display("cover %s hit %0d times", name, hits);
    if (hits == 0) missed++;
  endtask

  task automatic report_covers();
    missed = 0;
    for (int ch = 0; ch < 4; ch++) begin
      report_cover($sformatf("reduced release[%0d]", ch), g_size[0].u_checker.hits_release[ch]);
      report_cover($sformatf("reduced deep_release[%0d]", ch), g_size[0].u_checker.hits_deep_release[ch]);
    end
    report_cover("reduced watch_done", g_size[0].u_checker.hits_watch_done);
    report_cover("reduced watch_behind", g_size[0].u_checker.hits_watch_behind);
    report_cover("reduced queue_full", g_size[0].u_checker.hits_queue_full);
    report_cover("reduced all_refill", g_size[0].u_checker.hits_all_refill);
    report_cover("reduced push_at_release", g_size[0].u_checker.hits_push_at_release);
    report_cover("reduced wrap_release", g_size[0].u_checker.hits_wrap_release);
    report_cover("reduced watch_third", g_size[0].u_checker.hits_watch_third);
    report_cover("reduced watch_fourth", g_size[0].u_checker.hits_watch_fourth);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      report_cover($sformatf("full release[%0d]", ch), g_size[1].u_checker.hits_release[ch]);
      report_cover($sformatf("full deep_release[%0d]", ch), g_size[1].u_checker.hits_deep_release[ch]);
    end
    report_cover("full watch_done", g_size[1].u_checker.hits_watch_done);
    report_cover("full watch_behind", g_size[1].u_checker.hits_watch_behind);
    report_cover("full queue_full", g_size[1].u_checker.hits_queue_full);
    report_cover("full all_refill", g_size[1].u_checker.hits_all_refill);
    report_cover("full push_at_release", g_size[1].u_checker.hits_push_at_release);
    report_cover("full wrap_release", g_size[1].u_checker.hits_wrap_release);
    report_cover("full watch_third", g_size[1].u_checker.hits_watch_third);
    report_cover("full watch_fourth", g_size[1].u_checker.hits_watch_fourth);
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  // Each run starts with a reset, in mid-traffic from the second run on, so
  // that a reset also empties queues that hold entries
  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    g_size[0].offered = 0;
    g_size[1].offered = 0;

    for (int run = 0; run < RUNS; run++) begin
      rst_n = 1'b1;
      #0.2 rst_n = 1'b0;
      g_size[0].pick_settings(run);
      g_size[1].pick_settings(run);
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      $display("run %0d: L %0d and %0d, longest life %0d, load %0d%%, %0s", run, g_size[0].latency,
               g_size[1].latency, g_size[0].life_max, g_size[0].load_percent,
               g_size[0].aligned ? "aligned" : "free");
      repeat (CYCLES / RUNS) @(posedge clk);
    end

    $display("decisions offered %0d and %0d", g_size[0].offered, g_size[1].offered);
    report_covers();
    if (missed == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d covers not hit", missed);
    end
    $finish;
  end
`endif

endmodule
