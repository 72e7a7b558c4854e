// ============================================================================
// cm_tof_checker.sv : state, store, sweep and read assertions for cm_tof
// ============================================================================

// The checker reads only some fields of the configuration and the ports
/* verilator lint_off UNUSEDSIGNAL */
module cm_tof_checker
  import cm_pkg::*;
#(
    parameter int unsigned NUM_CHAN = NUM_CHANNELS
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         [NUM_CHAN-1:0] rel_tof_neutron_i,
    input logic         [NUM_CHAN-1:0] rel_tof_gamma_i,
    input logic         [NUM_CHAN-1:0] rel_tof_pileup_i,
    input logic         [NUM_CHAN-1:0] rel_tof_saturated_i,
    input logic         [ STAMP_W-1:0] time_tof_cycle_i,
    input tof_cfg_t                    regs_tof_cfg_i,
    input tof_command_t                regs_tof_command_i,
    input tof_read_t                   regs_tof_read_i,
    input tof_rdata_t                  tof_regs_rdata_o,
    input tof_status_t                 tof_regs_status_o,

    input logic [        1:0] state_q,
    input logic               clear_accept,
    input logic [STAMP_W-1:0] cycle_q,

    input logic [TOF_SLOTS-1:0]              slot_start,
    input logic [TOF_SLOTS-1:0]              slot_stop,
    input logic [TOF_SLOTS-1:0]              slot_start_stored,
    input logic [TOF_SLOTS-1:0]              slot_stop_stored,
    input logic [TOF_SLOTS-1:0]              slot_start_kept,
    input logic [TOF_SLOTS-1:0]              slot_stop_kept,
    input logic [TOF_SLOTS-1:0][STAMP_W-1:0] slot_start_cycle,
    input logic [TOF_SLOTS-1:0][STAMP_W-1:0] slot_stop_cycle,
    input logic [TOF_SLOTS-1:0]              slot_update,
    input logic [TOF_SLOTS-1:0]              slot_busy,

    input logic [TOF_SLOTS-1:0]                bins_clearing,
    input logic [TOF_SLOTS-1:0]                bins_sweep,
    input logic [TOF_SLOTS-1:0][TOF_BIN_W-1:0] bins_sweep_bin,
    input logic [TOF_SLOTS-1:0]                bins_update_read,
    input logic [TOF_SLOTS-1:0]                bins_host_read,
    input logic [TOF_SLOTS-1:0]                bins_read_stage,
    input logic [TOF_SLOTS-1:0]                bins_add_stage,
    input logic [TOF_SLOTS-1:0]                bins_update_write
);

  localparam int unsigned AGE_W = $clog2(TOF_DROP_AGE + 2);
  localparam int unsigned PORT_LATENCY = 3;
  localparam int unsigned FREE_EDGE_BOUND = 18;
  localparam int unsigned READ_BOUND = FREE_EDGE_BOUND + PORT_LATENCY;
  localparam int unsigned STROBE_SPACING = 17;

  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_CLEARING = 2'd1;
  localparam logic [1:0] STATE_PAIRING = 2'd2;
  localparam logic [1:0] STATE_DRAINING = 2'd3;

  typedef logic [AGE_W-1:0] age_t;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // Environment
  // ==========================================================================
  // cm_regs gives a clear only while idle and keeps the slots constant while
  // busy, and the release counter steps once an edge
  assert_clear_only_when_idle :
  assert property (regs_tof_command_i.clear |-> state_q == STATE_IDLE);

  assert_slots_stable_while_busy :
  assert property (state_q != STATE_IDLE |-> $stable(regs_tof_cfg_i.slot));

  // The first cycle register load after reset has no earlier value to step from
  logic [1:0] settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= '0;
    end else begin
      settled_q <= {settled_q[0], 1'b1};
    end
  end

  assert_cycle_steps :
  assert property (settled_q[1] |-> cycle_q == $past(cycle_q) + 1'b1);

  assert_one_class_per_strobe :
  assert property (
      (rel_tof_neutron_i & rel_tof_gamma_i) == '0 &&
      ((rel_tof_neutron_i | rel_tof_gamma_i) & (rel_tof_pileup_i | rel_tof_saturated_i)) == '0 &&
      (rel_tof_pileup_i & rel_tof_saturated_i) == '0);

  // ==========================================================================
  // Status
  // ==========================================================================
  assert_status_exclusive :
  assert property ($onehot0(
      {tof_regs_status_o.clearing, tof_regs_status_o.pairing, tof_regs_status_o.draining}
  ) && tof_regs_status_o.busy ==
      (tof_regs_status_o.clearing || tof_regs_status_o.pairing || tof_regs_status_o.draining));

  assert_status_state :
  assert property (tof_regs_status_o.clearing == (state_q == STATE_CLEARING) &&
                   tof_regs_status_o.pairing == (state_q == STATE_PAIRING) &&
                   tof_regs_status_o.draining == (state_q == STATE_DRAINING));

  // The drain and the sweep have fixed lengths, and each ends in IDLE
  assert_drain_length :
  assert property (state_q != STATE_DRAINING ##1 state_q == STATE_DRAINING |->
      (state_q == STATE_DRAINING) [* TOF_DRAIN] ##1 state_q == STATE_IDLE);

  assert_sweep_length :
  assert property (clear_accept |=>
      (state_q == STATE_CLEARING) [* TOF_SWEEP] ##1 state_q == STATE_IDLE);

  // ==========================================================================
  // Events
  // ==========================================================================
  // A slot's strobe registers load with the state of the same edge
  assert_events_only_when_pairing :
  assert property ((slot_start | slot_stop) != '0 |-> state_q == STATE_PAIRING);

  for (genvar slot = 0; slot < TOF_SLOTS; slot++) begin : g_slot_events
    assert_events_only_when_enabled :
    assert property (slot_start[slot] || slot_stop[slot] |-> regs_tof_cfg_i.slot[slot].enable);
  end

  // Every update leaves its slot before the drain ends
  assert_idle_quiet :
  assert property (state_q == STATE_IDLE |->
      slot_busy == '0 && slot_update == '0 && (slot_start | slot_stop) == '0);

  // ==========================================================================
  // Stored events
  // ==========================================================================
  // The ages count edges from the event's own edge, independently of the
  // stored cycle numbers
  age_t [TOF_SLOTS-1:0] start_age_q;
  age_t [TOF_SLOTS-1:0] stop_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_age_q <= '1;
      stop_age_q  <= '1;
    end else begin
      for (int slot = 0; slot < TOF_SLOTS; slot++) begin
        if (slot_start[slot]) start_age_q[slot] <= age_t'(1);
        else if (start_age_q[slot] != '1) start_age_q[slot] <= start_age_q[slot] + 1'b1;
        if (slot_stop[slot]) stop_age_q[slot] <= age_t'(1);
        else if (stop_age_q[slot] != '1) stop_age_q[slot] <= stop_age_q[slot] + 1'b1;
      end
    end
  end

  for (genvar slot = 0; slot < TOF_SLOTS; slot++) begin : g_slot_store
    assert_start_younger_than_drop :
    assert property (slot_start_kept[slot] |-> int'(start_age_q[slot]) < TOF_DROP_AGE);

    assert_stop_younger_than_drop :
    assert property (slot_stop_kept[slot] |-> int'(stop_age_q[slot]) < TOF_DROP_AGE);

    assert_start_dropped :
    assert property (slot_start_stored[slot] |-> int'(start_age_q[slot]) <= TOF_DROP_AGE);

    assert_stop_dropped :
    assert property (slot_stop_stored[slot] |-> int'(stop_age_q[slot]) <= TOF_DROP_AGE);

    assert_start_cycle :
    assert property (slot_start_stored[slot] |->
        STAMP_W'(cycle_q - slot_start_cycle[slot]) == STAMP_W'(start_age_q[slot]));

    assert_stop_cycle :
    assert property (slot_stop_stored[slot] |->
        STAMP_W'(cycle_q - slot_stop_cycle[slot]) == STAMP_W'(stop_age_q[slot]));
  end

  // ==========================================================================
  // Bin arrays
  // ==========================================================================
  logic [TOF_SLOTS-1:0][TOF_BINS-1:0] swept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swept_q <= '0;
    end else begin
      for (int slot = 0; slot < TOF_SLOTS; slot++) begin
        if (clear_accept) swept_q[slot] <= '0;
        else if (bins_sweep[slot]) swept_q[slot][bins_sweep_bin[slot]] <= 1'b1;
      end
    end
  end

  assert_sweep_meets_no_update :
  assert property ((bins_sweep & (slot_update | bins_read_stage | bins_add_stage |
                                  bins_update_write)) == '0);

  assert_no_update_while_clearing :
  assert property ((bins_clearing & slot_update) == '0);

  assert_sweep_in_clearing :
  assert property (state_q != STATE_CLEARING |-> bins_clearing == '0);

  assert_sweep_whole :
  assert property (state_q == STATE_CLEARING ##1 state_q == STATE_IDLE |-> &swept_q);

  // One RAM read and one RAM write per array and cycle
  assert_one_read_per_array :
  assert property ((bins_update_read & bins_host_read) == '0);

  assert_one_write_per_array :
  assert property ((bins_sweep & bins_update_write) == '0);

  // ==========================================================================
  // Read port
  // ==========================================================================
  logic                        read_open_q;
  logic [$clog2(READ_BOUND):0] read_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_open_q <= 1'b0;
      read_wait_q <= '0;
    end else if (regs_tof_read_i.valid) begin
      read_open_q <= 1'b1;
      read_wait_q <= '0;
    end else if (tof_regs_rdata_o.valid) begin
      read_open_q <= 1'b0;
    end else if (read_open_q && read_wait_q != '1) begin
      read_wait_q <= read_wait_q + 1'b1;
    end
  end

  // The bound rests on the dead time of the channels, which keeps the
  // strobes of one channel 17 edges apart. A unit bench may drive them
  // closer, and a read that waits through such strobes is not held to it.
  logic [NUM_CHAN-1:0]      port_strobe;
  logic [NUM_CHAN-1:0][4:0] strobe_age_q;
  logic                     strobes_dense;
  logic                     read_dense_q;

  assign port_strobe = rel_tof_neutron_i | rel_tof_gamma_i | rel_tof_pileup_i | rel_tof_saturated_i;

  always_comb begin
    strobes_dense = 1'b0;
    for (int ch = 0; ch < NUM_CHAN; ch++) begin
      if (port_strobe[ch] && int'(strobe_age_q[ch]) < STROBE_SPACING) strobes_dense = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_age_q <= '1;
      read_dense_q <= 1'b0;
    end else begin
      for (int ch = 0; ch < NUM_CHAN; ch++) begin
        if (port_strobe[ch]) strobe_age_q[ch] <= 5'd1;
        else if (strobe_age_q[ch] != '1) strobe_age_q[ch] <= strobe_age_q[ch] + 1'b1;
      end
      if (regs_tof_read_i.valid) read_dense_q <= strobes_dense;
      else if (strobes_dense) read_dense_q <= 1'b1;
    end
  end

  assert_one_read_at_a_time :
  assert property (regs_tof_read_i.valid |-> !read_open_q);

  assert_response_only_when_asked :
  assert property (tof_regs_rdata_o.valid |-> read_open_q);

  assert_response_in_bound :
  assert property (read_open_q && !read_dense_q |-> int'(read_wait_q) < READ_BOUND);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind cm_tof cm_tof_checker #(
    .NUM_CHAN(NUM_CHAN)
) u_cm_tof_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .rel_tof_neutron_i(rel_tof_neutron_i),
    .rel_tof_gamma_i(rel_tof_gamma_i),
    .rel_tof_pileup_i(rel_tof_pileup_i),
    .rel_tof_saturated_i(rel_tof_saturated_i),
    .time_tof_cycle_i(time_tof_cycle_i),
    .regs_tof_cfg_i(regs_tof_cfg_i),
    .regs_tof_command_i(regs_tof_command_i),
    .regs_tof_read_i(regs_tof_read_i),
    .tof_regs_rdata_o(tof_regs_rdata_o),
    .tof_regs_status_o(tof_regs_status_o),
    .state_q(state_q),
    .clear_accept(clear_accept),
    .cycle_q(cycle_q),
    .slot_start({
      g_slot[7].u_slot.start_q,
      g_slot[6].u_slot.start_q,
      g_slot[5].u_slot.start_q,
      g_slot[4].u_slot.start_q,
      g_slot[3].u_slot.start_q,
      g_slot[2].u_slot.start_q,
      g_slot[1].u_slot.start_q,
      g_slot[0].u_slot.start_q
    }),
    .slot_stop({
      g_slot[7].u_slot.stop_q,
      g_slot[6].u_slot.stop_q,
      g_slot[5].u_slot.stop_q,
      g_slot[4].u_slot.stop_q,
      g_slot[3].u_slot.stop_q,
      g_slot[2].u_slot.stop_q,
      g_slot[1].u_slot.stop_q,
      g_slot[0].u_slot.stop_q
    }),
    .slot_start_stored({
      g_slot[7].u_slot.last_start_valid_q,
      g_slot[6].u_slot.last_start_valid_q,
      g_slot[5].u_slot.last_start_valid_q,
      g_slot[4].u_slot.last_start_valid_q,
      g_slot[3].u_slot.last_start_valid_q,
      g_slot[2].u_slot.last_start_valid_q,
      g_slot[1].u_slot.last_start_valid_q,
      g_slot[0].u_slot.last_start_valid_q
    }),
    .slot_stop_stored({
      g_slot[7].u_slot.last_stop_valid_q,
      g_slot[6].u_slot.last_stop_valid_q,
      g_slot[5].u_slot.last_stop_valid_q,
      g_slot[4].u_slot.last_stop_valid_q,
      g_slot[3].u_slot.last_stop_valid_q,
      g_slot[2].u_slot.last_stop_valid_q,
      g_slot[1].u_slot.last_stop_valid_q,
      g_slot[0].u_slot.last_stop_valid_q
    }),
    .slot_start_kept({
      g_slot[7].u_slot.start_kept,
      g_slot[6].u_slot.start_kept,
      g_slot[5].u_slot.start_kept,
      g_slot[4].u_slot.start_kept,
      g_slot[3].u_slot.start_kept,
      g_slot[2].u_slot.start_kept,
      g_slot[1].u_slot.start_kept,
      g_slot[0].u_slot.start_kept
    }),
    .slot_stop_kept({
      g_slot[7].u_slot.stop_kept,
      g_slot[6].u_slot.stop_kept,
      g_slot[5].u_slot.stop_kept,
      g_slot[4].u_slot.stop_kept,
      g_slot[3].u_slot.stop_kept,
      g_slot[2].u_slot.stop_kept,
      g_slot[1].u_slot.stop_kept,
      g_slot[0].u_slot.stop_kept
    }),
    .slot_start_cycle({
      g_slot[7].u_slot.last_start_q.cycle,
      g_slot[6].u_slot.last_start_q.cycle,
      g_slot[5].u_slot.last_start_q.cycle,
      g_slot[4].u_slot.last_start_q.cycle,
      g_slot[3].u_slot.last_start_q.cycle,
      g_slot[2].u_slot.last_start_q.cycle,
      g_slot[1].u_slot.last_start_q.cycle,
      g_slot[0].u_slot.last_start_q.cycle
    }),
    .slot_stop_cycle({
      g_slot[7].u_slot.last_stop_q.cycle,
      g_slot[6].u_slot.last_stop_q.cycle,
      g_slot[5].u_slot.last_stop_q.cycle,
      g_slot[4].u_slot.last_stop_q.cycle,
      g_slot[3].u_slot.last_stop_q.cycle,
      g_slot[2].u_slot.last_stop_q.cycle,
      g_slot[1].u_slot.last_stop_q.cycle,
      g_slot[0].u_slot.last_stop_q.cycle
    }),
    .slot_update({
      g_slot[7].u_slot.update_q,
      g_slot[6].u_slot.update_q,
      g_slot[5].u_slot.update_q,
      g_slot[4].u_slot.update_q,
      g_slot[3].u_slot.update_q,
      g_slot[2].u_slot.update_q,
      g_slot[1].u_slot.update_q,
      g_slot[0].u_slot.update_q
    }),
    .slot_busy(slot_busy),
    .bins_clearing({
      g_slot[7].u_slot.u_bins.clearing_q,
      g_slot[6].u_slot.u_bins.clearing_q,
      g_slot[5].u_slot.u_bins.clearing_q,
      g_slot[4].u_slot.u_bins.clearing_q,
      g_slot[3].u_slot.u_bins.clearing_q,
      g_slot[2].u_slot.u_bins.clearing_q,
      g_slot[1].u_slot.u_bins.clearing_q,
      g_slot[0].u_slot.u_bins.clearing_q
    }),
    .bins_sweep({
      g_slot[7].u_slot.u_bins.sweep_write,
      g_slot[6].u_slot.u_bins.sweep_write,
      g_slot[5].u_slot.u_bins.sweep_write,
      g_slot[4].u_slot.u_bins.sweep_write,
      g_slot[3].u_slot.u_bins.sweep_write,
      g_slot[2].u_slot.u_bins.sweep_write,
      g_slot[1].u_slot.u_bins.sweep_write,
      g_slot[0].u_slot.u_bins.sweep_write
    }),
    .bins_sweep_bin({
      g_slot[7].u_slot.u_bins.sweep_bin_q,
      g_slot[6].u_slot.u_bins.sweep_bin_q,
      g_slot[5].u_slot.u_bins.sweep_bin_q,
      g_slot[4].u_slot.u_bins.sweep_bin_q,
      g_slot[3].u_slot.u_bins.sweep_bin_q,
      g_slot[2].u_slot.u_bins.sweep_bin_q,
      g_slot[1].u_slot.u_bins.sweep_bin_q,
      g_slot[0].u_slot.u_bins.sweep_bin_q
    }),
    .bins_update_read({
      g_slot[7].u_slot.u_bins.update_take,
      g_slot[6].u_slot.u_bins.update_take,
      g_slot[5].u_slot.u_bins.update_take,
      g_slot[4].u_slot.u_bins.update_take,
      g_slot[3].u_slot.u_bins.update_take,
      g_slot[2].u_slot.u_bins.update_take,
      g_slot[1].u_slot.u_bins.update_take,
      g_slot[0].u_slot.u_bins.update_take
    }),
    .bins_host_read({
      g_slot[7].u_slot.u_bins.host_read,
      g_slot[6].u_slot.u_bins.host_read,
      g_slot[5].u_slot.u_bins.host_read,
      g_slot[4].u_slot.u_bins.host_read,
      g_slot[3].u_slot.u_bins.host_read,
      g_slot[2].u_slot.u_bins.host_read,
      g_slot[1].u_slot.u_bins.host_read,
      g_slot[0].u_slot.u_bins.host_read
    }),
    .bins_read_stage({
      g_slot[7].u_slot.u_bins.read_valid_q,
      g_slot[6].u_slot.u_bins.read_valid_q,
      g_slot[5].u_slot.u_bins.read_valid_q,
      g_slot[4].u_slot.u_bins.read_valid_q,
      g_slot[3].u_slot.u_bins.read_valid_q,
      g_slot[2].u_slot.u_bins.read_valid_q,
      g_slot[1].u_slot.u_bins.read_valid_q,
      g_slot[0].u_slot.u_bins.read_valid_q
    }),
    .bins_add_stage({
      g_slot[7].u_slot.u_bins.add_valid_q,
      g_slot[6].u_slot.u_bins.add_valid_q,
      g_slot[5].u_slot.u_bins.add_valid_q,
      g_slot[4].u_slot.u_bins.add_valid_q,
      g_slot[3].u_slot.u_bins.add_valid_q,
      g_slot[2].u_slot.u_bins.add_valid_q,
      g_slot[1].u_slot.u_bins.add_valid_q,
      g_slot[0].u_slot.u_bins.add_valid_q
    }),
    .bins_update_write({
      g_slot[7].u_slot.u_bins.write_valid_q,
      g_slot[6].u_slot.u_bins.write_valid_q,
      g_slot[5].u_slot.u_bins.write_valid_q,
      g_slot[4].u_slot.u_bins.write_valid_q,
      g_slot[3].u_slot.u_bins.write_valid_q,
      g_slot[2].u_slot.u_bins.write_valid_q,
      g_slot[1].u_slot.u_bins.write_valid_q,
      g_slot[0].u_slot.u_bins.write_valid_q
    })
);
