// ============================================================================
// cm_rel.sv : per-channel release queues and decision strobes
// ============================================================================

module cm_rel
  import cm_pkg::*;
#(
    parameter int unsigned NUM_CHAN = NUM_CHANNELS
) (
    input logic clk_i,
    input logic rst_ni,

    input decision_t                 tree_rel_decision_i,
    input global_cfg_t               regs_rel_global_i,
    input logic        [STAMP_W-1:0] time_rel_cycle_i,

    output logic [NUM_CHAN-1:0] rel_out_neutron_o,
    output logic [NUM_CHAN-1:0] rel_out_gamma_o,
    output logic [NUM_CHAN-1:0] rel_out_pileup_o,
    output logic [NUM_CHAN-1:0] rel_out_saturated_o,
    output logic                rel_regs_late_o,
    output logic                rel_regs_busy_o
);

  localparam int unsigned CHAN_W = (NUM_CHAN > 1) ? $clog2(NUM_CHAN) : 1;
  localparam int unsigned ENTRY_W = STAMP_W + $bits(class_e);
  localparam int unsigned COUNT_W = $clog2(REL_QUEUE_DEPTH + 1);

  // Release times at or beyond this distance ahead are taken as already past
  localparam logic [STAMP_W-1:0] LATE_HORIZON = STAMP_W'(1 << (STAMP_W - 1));

  typedef struct packed {
    logic [STAMP_W-1:0] release_time;
    class_e             class_id;
  } entry_t;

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
  logic   [ STAMP_W-1:0] strobe_edge;
  logic   [NUM_CHAN-1:0] queue_push;
  logic   [NUM_CHAN-1:0] queue_ready;
  logic   [NUM_CHAN-1:0] queue_pop;
  logic   [NUM_CHAN-1:0] queue_head_valid;
  entry_t [NUM_CHAN-1:0] queue_head;
  logic   [NUM_CHAN-1:0] queue_busy;
  logic   [NUM_CHAN-1:0] strobe_busy;

  // Heads are compared with the next edge, so the strobe flop is loaded one
  // edge before the release edge
  assign strobe_edge = time_rel_cycle_i + STAMP_W'(1);

  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_channel
    logic [ENTRY_W-1:0] head_bits;
    logic [COUNT_W-1:0] count;

    assign queue_push[ch] = tree_rel_decision_i.valid && !late && channel == CHAN_W'(ch);

    // A full queue cannot be met under the specification's dead time, and the
    // checker asserts against it
    cm_fifo #(
        .WIDTH(ENTRY_W),
        .DEPTH(REL_QUEUE_DEPTH)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (queue_push[ch]),
        .in_ready_o (queue_ready[ch]),
        .in_data_i  (entry),
        .out_valid_o(queue_head_valid[ch]),
        .out_ready_i(queue_pop[ch]),
        .out_data_o (head_bits),
        .count_o    (count)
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

    assign queue_busy[ch] = count != '0;
    assign strobe_busy[ch] = rel_out_gamma_o[ch] || rel_out_neutron_o[ch] ||
                             rel_out_pileup_o[ch] || rel_out_saturated_o[ch];
  end

  assign rel_regs_busy_o = |queue_busy || |strobe_busy;

  // ==========================================================================
  // Fields not used here
  // ==========================================================================
  logic unused_inputs;
  assign unused_inputs = ^{
    tree_rel_decision_i.model_class,
    tree_rel_decision_i.bank,
    tree_rel_decision_i.score,
    tree_rel_decision_i.pulse.features,
    tree_rel_decision_i.pulse.time_stamp,
    tree_rel_decision_i.pulse.baseline,
    tree_rel_decision_i.pulse.seq,
    regs_rel_global_i.run,
    regs_rel_global_i.tree_max,
    regs_rel_global_i.tree_count,
    regs_rel_global_i.base_score,
    regs_rel_global_i.class_last,
    regs_rel_global_i.class_map,
    regs_rel_global_i.sync_value,
    queue_ready
  };

endmodule
