// ============================================================================
// cm_tof_port_checker.sv : state, command and read assertions for cm_tof
// ============================================================================

// The checker reads only ENABLE of the configuration
/* verilator lint_off UNUSEDSIGNAL */
module cm_tof_port_checker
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
    input tof_cfg_t                    regs_tof_cfg_i,
    input tof_command_t                regs_tof_command_i,
    input tof_read_t                   regs_tof_read_i,
    input tof_rdata_t                  tof_regs_rdata_o,
    input tof_status_t                 tof_regs_status_o
);

  localparam int unsigned READ_BOUND     = 64;
  localparam int unsigned STROBE_SPACING = 17;
  localparam int unsigned SWEEP_W        = $clog2(TOF_SWEEP + 1);
  localparam int unsigned DRAIN_W        = $clog2(TOF_DRAIN + 1);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // Status
  // ==========================================================================
  // The status shows the state of the edge before. The previous sample of
  // each field gives the edge at which a state was entered or left.
  tof_status_t status;
  tof_status_t status_q;
  logic        enable_q;
  logic        enable_rose_q;
  logic        enable_fell_q;
  logic        pairing_fell;

  assign status       = tof_regs_status_o;
  assign pairing_fell = status_q.pairing && !status.pairing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q      <= '0;
      enable_q      <= 1'b0;
      enable_rose_q <= 1'b0;
      enable_fell_q <= 1'b0;
    end else begin
      status_q      <= status;
      enable_q      <= regs_tof_cfg_i.enable;
      enable_rose_q <= regs_tof_cfg_i.enable && !enable_q;
      enable_fell_q <= !regs_tof_cfg_i.enable && enable_q;
    end
  end

  assert_state_exclusive :
  assert property ($onehot0({status.clearing, status.pairing, status.draining}));

  assert_busy_state :
  assert property (status.busy == (status.clearing || status.pairing || status.draining));

  // ==========================================================================
  // Clear
  // ==========================================================================
  // A clear seen at edge e shows CLEARING from e + 1 for exactly TOF_SWEEP
  // edges. The sweep that follows reset is not timed here, because its start
  // is set by the reset synchronizer of the block.
  logic [SWEEP_W-1:0] sweep_left_q;
  logic               sweep_end_q;
  logic               idle_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_left_q <= '0;
      sweep_end_q  <= 1'b0;
      idle_seen_q  <= 1'b0;
    end else begin
      sweep_end_q <= !regs_tof_command_i.clear && sweep_left_q == SWEEP_W'(1);
      if (regs_tof_command_i.clear) begin
        sweep_left_q <= SWEEP_W'(TOF_SWEEP);
      end else if (sweep_left_q != '0) begin
        sweep_left_q <= sweep_left_q - 1'b1;
      end
      if (!status.clearing) idle_seen_q <= 1'b1;
    end
  end

  assert_clear_only_when_idle :
  assert property (regs_tof_command_i.clear |-> !status.busy);

  assert_clearing_length :
  assert property (sweep_left_q != '0 |-> status.clearing);

  assert_clearing_end :
  assert property (sweep_end_q |-> !status.clearing && !status.saturated);

  assert_clearing_from_clear :
  assert property (idle_seen_q && status.clearing && !status_q.clearing |-> $past(regs_tof_command_i.clear));

  assert_saturated_until_clear :
  assert property (status_q.saturated && !status.saturated |-> status.clearing);

  // ==========================================================================
  // Pairing and drain
  // ==========================================================================
  // ENABLE written at edge x is seen at x + 1, and the status of x + 2 shows
  // the state of x + 1
  assert_enable_when_free :
  assert property (regs_tof_cfg_i.enable && !enable_q |-> !status.clearing && !status.draining);

  assert_pairing_follows_enable :
  assert property (enable_rose_q |-> status.pairing);

  assert_pairing_from_enable :
  assert property (status.pairing && !status_q.pairing |-> enable_rose_q);

  assert_drain_follows_disable :
  assert property (enable_fell_q && status_q.pairing |-> status.draining);

  assert_drain_from_disable :
  assert property (pairing_fell |-> enable_fell_q);

  // DRAINING starts where PAIRING ends and lasts exactly TOF_DRAIN edges
  logic [DRAIN_W-1:0] drain_left_q;
  logic               drain_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_left_q <= '0;
      drain_end_q  <= 1'b0;
    end else begin
      drain_end_q <= pairing_fell ? TOF_DRAIN == 1 : drain_left_q == DRAIN_W'(1);
      if (pairing_fell) begin
        drain_left_q <= DRAIN_W'(TOF_DRAIN - 1);
      end else if (drain_left_q != '0) begin
        drain_left_q <= drain_left_q - 1'b1;
      end
    end
  end

  assert_draining_starts :
  assert property (pairing_fell |-> status.draining);

  assert_draining_after_pairing :
  assert property (status.draining && !status_q.draining |-> pairing_fell);

  assert_draining_length :
  assert property (drain_left_q != '0 |-> status.draining);

  assert_draining_end :
  assert property (drain_end_q |-> !status.draining);

  // ==========================================================================
  // Bin reads
  // ==========================================================================
  logic                          read_open_q;
  logic [$clog2(READ_BOUND):0]   read_wait_q;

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

  // The read bound rests on the dead time, which keeps the strobes of one
  // channel 17 edges apart. A unit bench may drive them closer, and a read
  // that waits through such strobes is not held to the bound.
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

bind cm_tof cm_tof_port_checker #(
    .NUM_CHAN(NUM_CHAN)
) u_cm_tof_port_checker (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .rel_tof_neutron_i  (rel_tof_neutron_i),
    .rel_tof_gamma_i    (rel_tof_gamma_i),
    .rel_tof_pileup_i   (rel_tof_pileup_i),
    .rel_tof_saturated_i(rel_tof_saturated_i),
    .regs_tof_cfg_i     (regs_tof_cfg_i),
    .regs_tof_command_i (regs_tof_command_i),
    .regs_tof_read_i    (regs_tof_read_i),
    .tof_regs_rdata_o   (tof_regs_rdata_o),
    .tof_regs_status_o  (tof_regs_status_o)
);
