// ============================================================================
// cm_rel.sv : per-channel release queues and decision strobes
// ============================================================================

module cm_rel
  import cm_pkg::*;
#(
    parameter int unsigned NUM_CHAN    = NUM_CHANNELS,
    parameter int unsigned QUEUE_DEPTH = REL_QUEUE_DEPTH
) (
    input logic clk_i,
    input logic rst_ni,

    input decision_t                 tree_rel_decision_i,
    input global_cfg_t               regs_rel_global_i,
    input logic        [STAMP_W-1:0] time_rel_cycle_i,

    output logic [NUM_CHAN-1:0]             rel_out_neutron_o,
    output logic [NUM_CHAN-1:0]             rel_out_gamma_o,
    output logic [NUM_CHAN-1:0]             rel_out_pileup_o,
    output logic [NUM_CHAN-1:0]             rel_out_saturated_o,
    output logic [NUM_CHAN-1:0][FINE_W-1:0] rel_tof_fine_o,
    output logic                            rel_regs_late_o,
    output logic                            rel_regs_busy_o
);

  localparam int unsigned CHAN_W = (NUM_CHAN > 1) ? $clog2(NUM_CHAN) : 1;
  localparam int unsigned ENTRY_W = STAMP_W + $bits(class_e);
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned SLOT_W = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;
  localparam int unsigned STORE_DEPTH = NUM_CHAN * QUEUE_DEPTH;
  localparam int unsigned STORE_ADDR_W = CHAN_W + SLOT_W;

  // A refill requested by a pop at edge e is granted at one of the edges e to
  // e + NUM_CHAN - 1 and written at the next, so it lands by e + REFILL_BOUND.
  // Two releases of a channel are at least 2 DT - 1 edges apart. 2 DT is even
  // and at least W + 1 >= NUM_CHAN + 1, so that is NUM_CHAN + 1 edges or more,
  // and the second field is in place before the channel can pop again. The
  // bound is read by the checker.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned REFILL_BOUND = NUM_CHAN;
  /* verilator lint_on UNUSEDPARAM */

  // Release times at or beyond this distance ahead are taken as already past
  localparam logic [STAMP_W-1:0] LATE_HORIZON = STAMP_W'(1 << (STAMP_W - 1));

  typedef struct packed {
    logic [STAMP_W-1:0] release_time;
    class_e             class_id;
  } entry_t;

  typedef logic [FINE_W-1:0] fine_t;
  typedef logic [SLOT_W-1:0] slot_t;

  // ==========================================================================
  // Parameter checks
  // ==========================================================================
  // A store address is the channel above the entry slot
  if (NUM_CHAN < 2 || (NUM_CHAN & (NUM_CHAN - 1)) != 0) begin : gen_channel_error
    $error("cm_rel: NUM_CHAN %0d must be a power of two of at least 2", NUM_CHAN);
  end

  if (QUEUE_DEPTH < 2 || (QUEUE_DEPTH & (QUEUE_DEPTH - 1)) != 0) begin : gen_depth_error
    $error("cm_rel: QUEUE_DEPTH %0d must be a power of two of at least 2", QUEUE_DEPTH);
  end

  // ==========================================================================
  // Release time and late check
  // ==========================================================================
  // The decision register was loaded one edge before the cycle counter value
  // seen here, so the lead is measured from that edge.
  logic   [STAMP_W-1:0] release_time;
  logic   [STAMP_W-1:0] decision_edge;
  logic   [STAMP_W-1:0] lead;
  logic                 late;
  logic   [ CHAN_W-1:0] channel;
  entry_t               entry;

  assign release_time  = tree_rel_decision_i.pulse.stamp + STAMP_W'(regs_rel_global_i.latency);
  assign decision_edge = time_rel_cycle_i - STAMP_W'(1);
  assign lead          = release_time - decision_edge;
  assign late          = lead < STAMP_W'(RELEASE_SETUP) || lead >= LATE_HORIZON;
  assign channel       = CHAN_W'(tree_rel_decision_i.pulse.channel);

  assign entry         = '{release_time: release_time, class_id: tree_rel_decision_i.class_id};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_regs_late_o <= 1'b0;
    end else begin
      rel_regs_late_o <= tree_rel_decision_i.valid && late;
    end
  end

  // ==========================================================================
  // Queues and strobes
  // ==========================================================================
  logic   [ STAMP_W-1:0]              strobe_edge;
  logic   [NUM_CHAN-1:0]              queue_push;
  logic   [NUM_CHAN-1:0]              queue_ready;
  logic   [NUM_CHAN-1:0]              queue_pop;
  logic   [NUM_CHAN-1:0]              queue_head_valid;
  entry_t [NUM_CHAN-1:0]              queue_head;
  logic   [NUM_CHAN-1:0][COUNT_W-1:0] queue_count;
  logic   [NUM_CHAN-1:0]              queue_busy;
  logic   [NUM_CHAN-1:0]              strobe_busy;

  // Heads are compared with the next edge, so the strobe flop is loaded one
  // edge before the release edge
  assign strobe_edge = time_rel_cycle_i + STAMP_W'(1);

  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_channel
    logic [ENTRY_W-1:0] head_bits;

    assign queue_push[ch] = tree_rel_decision_i.valid && !late && channel == CHAN_W'(ch);

    // A full queue cannot be met under the specification's dead time, and the
    // checker asserts against it
    cm_fifo #(
        .WIDTH(ENTRY_W),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (queue_push[ch]),
        .in_ready_o (queue_ready[ch]),
        .in_data_i  (entry),
        .out_valid_o(queue_head_valid[ch]),
        .out_ready_i(queue_pop[ch]),
        .out_data_o (head_bits),
        .count_o    (queue_count[ch])
    );

    assign queue_head[ch] = entry_t'(head_bits);
    assign queue_pop[ch]  = queue_head_valid[ch] && queue_head[ch].release_time == strobe_edge;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rel_out_gamma_o[ch]     <= 1'b0;
        rel_out_neutron_o[ch]   <= 1'b0;
        rel_out_pileup_o[ch]    <= 1'b0;
        rel_out_saturated_o[ch] <= 1'b0;
      end else begin
        rel_out_gamma_o[ch]     <= queue_pop[ch] && queue_head[ch].class_id == CLASS_GAMMA;
        rel_out_neutron_o[ch]   <= queue_pop[ch] && queue_head[ch].class_id == CLASS_NEUTRON;
        rel_out_pileup_o[ch]    <= queue_pop[ch] && queue_head[ch].class_id == CLASS_PILEUP;
        rel_out_saturated_o[ch] <= queue_pop[ch] && queue_head[ch].class_id == CLASS_SATURATED;
      end
    end

    assign queue_busy[ch] = queue_count[ch] != '0;
    assign strobe_busy[ch] = rel_out_gamma_o[ch] || rel_out_neutron_o[ch] ||
                             rel_out_pileup_o[ch] || rel_out_saturated_o[ch];
  end

  assign rel_regs_busy_o = |queue_busy || |strobe_busy;

  // ==========================================================================
  // Fine fields of the two oldest entries
  // ==========================================================================
  // The count left after this edge's pop picks the place of a pushed field.
  // A decision that arrives as the pop empties the second field therefore
  // goes straight into it and never waits on a refill.
  logic  [NUM_CHAN-1:0] store_push;
  logic  [NUM_CHAN-1:0] push_head;
  logic  [NUM_CHAN-1:0] push_second;
  logic  [NUM_CHAN-1:0] push_ram;
  logic  [NUM_CHAN-1:0] refill_request;
  logic  [NUM_CHAN-1:0] refill_write;
  fine_t [NUM_CHAN-1:0] head_fine_q;
  fine_t [NUM_CHAN-1:0] second_fine_q;
  fine_t                push_fine;
  fine_t                ram_rdata;

  // f = 16 o + q is the offset above the fraction
  assign push_fine = {
    tree_rel_decision_i.pulse.cfd_offset, tree_rel_decision_i.pulse.time_stamp[FRAC_W-1:0]
  };

  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_fine
    logic [COUNT_W-1:0] kept;
    logic               head_from_second;

    assign store_push[ch]     = queue_push[ch] && queue_ready[ch];
    assign kept               = queue_count[ch] - COUNT_W'(queue_pop[ch]);
    assign push_head[ch]      = store_push[ch] && kept == COUNT_W'(0);
    assign push_second[ch]    = store_push[ch] && kept == COUNT_W'(1);
    assign push_ram[ch]       = store_push[ch] && kept > COUNT_W'(1);
    assign refill_request[ch] = queue_pop[ch] && queue_count[ch] > COUNT_W'(2);
    assign head_from_second   = queue_pop[ch] && queue_count[ch] > COUNT_W'(1);

    always_ff @(posedge clk_i) begin
      if (head_from_second) begin
        head_fine_q[ch] <= second_fine_q[ch];
      end else if (push_head[ch]) begin
        head_fine_q[ch] <= push_fine;
      end
    end

    always_ff @(posedge clk_i) begin
      if (refill_write[ch]) begin
        second_fine_q[ch] <= ram_rdata;
      end else if (push_second[ch]) begin
        second_fine_q[ch] <= push_fine;
      end
    end

    // Released field, loaded with the strobe flops
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rel_tof_fine_o[ch] <= '0;
      end else if (queue_pop[ch]) begin
        rel_tof_fine_o[ch] <= head_fine_q[ch];
      end
    end
  end

  // ==========================================================================
  // Store pointers
  // ==========================================================================
  // A channel never has more than QUEUE_DEPTH - 1 fields in the RAM that are
  // not yet read, so its write slot never reaches the slot a refill reads and
  // the two ports never meet on one address.
  logic  [NUM_CHAN-1:0] refill_wait_q;
  logic  [NUM_CHAN-1:0] refill_grant;
  slot_t [NUM_CHAN-1:0] ram_write_slot_q;
  slot_t [NUM_CHAN-1:0] ram_read_slot_q;

  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_pointer
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ram_write_slot_q[ch] <= '0;
      end else if (push_ram[ch]) begin
        ram_write_slot_q[ch] <= ram_write_slot_q[ch] + SLOT_W'(1);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ram_read_slot_q[ch] <= '0;
      end else if (refill_grant[ch]) begin
        ram_read_slot_q[ch] <= ram_read_slot_q[ch] + SLOT_W'(1);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        refill_wait_q[ch] <= 1'b0;
      end else begin
        refill_wait_q[ch] <= (refill_wait_q[ch] || refill_request[ch]) && !refill_grant[ch];
      end
    end
  end

  // ==========================================================================
  // Refill arbiter
  // ==========================================================================
  // A request is served at the edge of its pop if it wins, so that sixteen
  // requests of one edge are all read within sixteen edges. The pops come
  // late in the cycle, so the grant is kept one-hot and selects the read slot
  // by an AND-OR rather than through an encoded index.
  logic  [    NUM_CHAN-1:0] refill_pending;
  logic  [    NUM_CHAN-1:0] after_last;
  logic  [    NUM_CHAN-1:0] pending_after;
  logic  [    NUM_CHAN-1:0] first_after;
  logic  [    NUM_CHAN-1:0] first_any;
  logic                     found_any;
  logic  [      CHAN_W-1:0] refill_pick;
  slot_t                    refill_slot;
  logic                     refill_valid_q;
  logic  [      CHAN_W-1:0] refill_channel_q;
  logic  [STORE_ADDR_W-1:0] refill_raddr;

  assign refill_pending = refill_wait_q | refill_request;
  assign after_last     = {NUM_CHAN{1'b1}} << refill_channel_q << 1;
  assign pending_after  = refill_pending & after_last;
  assign found_any      = |refill_pending;

  // Lowest set bit of each, from a reduction OR of the bits below it
  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_first
    if (ch == 0) begin : g_bottom
      assign first_after[ch] = pending_after[ch];
      assign first_any[ch]   = refill_pending[ch];
    end else begin : g_above
      assign first_after[ch] = pending_after[ch] && !(|pending_after[ch-1:0]);
      assign first_any[ch]   = refill_pending[ch] && !(|refill_pending[ch-1:0]);
    end
  end

  assign refill_grant = (pending_after != '0) ? first_after : first_any;

  always_comb begin
    refill_pick = '0;
    refill_slot = '0;
    for (int ch = 0; ch < NUM_CHAN; ch++) begin
      refill_pick = refill_pick | (refill_grant[ch] ? CHAN_W'(ch) : '0);
      refill_slot = refill_slot | (refill_grant[ch] ? ram_read_slot_q[ch] : '0);
    end
  end

  assign refill_raddr = {refill_pick, refill_slot};

  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_write
    assign refill_write[ch] = refill_valid_q && refill_channel_q == CHAN_W'(ch);
  end

  // The channel of the last grant is also the round-robin pointer. Channel 0
  // comes first after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_valid_q   <= 1'b0;
      refill_channel_q <= CHAN_W'(NUM_CHAN - 1);
    end else begin
      refill_valid_q <= found_any;
      if (found_any) begin
        refill_channel_q <= refill_pick;
      end
    end
  end

  // ==========================================================================
  // Fine field RAM
  // ==========================================================================
  logic                    ram_write;
  logic [STORE_ADDR_W-1:0] ram_waddr;

  assign ram_write = |push_ram;
  assign ram_waddr = {channel, ram_write_slot_q[channel]};

  // Forced into a macro, because the wrapper's rule would build these bits as
  // flops behind a full-depth read mux at several times the cells of the rest
  // of the store
  cm_ram_1r1w #(
      .DEPTH      (STORE_DEPTH),
      .WIDTH      (FINE_W),
      .ADDR_W     (STORE_ADDR_W),
      .FORCE_MACRO(1'b1)
  ) u_fine_ram (
      .clk_i  (clk_i),
      .read_i (found_any),
      .raddr_i(refill_raddr),
      .rdata_o(ram_rdata),
      .write_i(ram_write),
      .waddr_i(ram_waddr),
      .wdata_i(push_fine)
  );

  // ==========================================================================
  // Fields not used here
  // ==========================================================================
  logic unused_inputs;
  assign unused_inputs = ^{
    tree_rel_decision_i.model_class,
    tree_rel_decision_i.bank,
    tree_rel_decision_i.score,
    tree_rel_decision_i.pulse.features,
    tree_rel_decision_i.pulse.time_stamp[TIME_W-1:FRAC_W],
    tree_rel_decision_i.pulse.baseline,
    tree_rel_decision_i.pulse.seq,
    regs_rel_global_i.run,
    regs_rel_global_i.tree_max,
    regs_rel_global_i.tree_count,
    regs_rel_global_i.base_score,
    regs_rel_global_i.class_last,
    regs_rel_global_i.class_map,
    regs_rel_global_i.sync_value
  };

endmodule
