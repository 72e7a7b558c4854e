// ============================================================================
// cm_tof.sv : time of flight between channel pairs
// ============================================================================

module cm_tof
  import cm_pkg::*;
#(
    parameter int unsigned NUM_CHAN = NUM_CHANNELS
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic         [NUM_CHAN-1:0]             rel_tof_neutron_i,
    input  logic         [NUM_CHAN-1:0]             rel_tof_gamma_i,
    input  logic         [NUM_CHAN-1:0]             rel_tof_pileup_i,
    input  logic         [NUM_CHAN-1:0]             rel_tof_saturated_i,
    input  logic         [NUM_CHAN-1:0][FINE_W-1:0] rel_tof_fine_i,
    input  logic         [ STAMP_W-1:0]             time_tof_cycle_i,
    input  tof_cfg_t                                regs_tof_cfg_i,
    input  tof_command_t                            regs_tof_command_i,
    input  tof_read_t                               regs_tof_read_i,
    output tof_rdata_t                              tof_regs_rdata_o,
    output tof_status_t                             tof_regs_status_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // A slot names any of the 2^CHANNEL_W channel numbers, so the strobes are
  // padded to that count
  localparam int unsigned SELECT_CHAN = 1 << CHANNEL_W;
  localparam int unsigned PHASE_W = $clog2(TOF_SWEEP + 1);

  localparam logic [PHASE_W-1:0] SWEEP_LAST = PHASE_W'(TOF_SWEEP - 1);
  localparam logic [PHASE_W-1:0] DRAIN_LAST = PHASE_W'(TOF_DRAIN - 1);

  typedef enum logic [1:0] {
    STATE_IDLE     = 2'd0,
    STATE_CLEARING = 2'd1,
    STATE_PAIRING  = 2'd2,
    STATE_DRAINING = 2'd3
  } state_e;

  if (NUM_CHAN < 2 || NUM_CHAN > SELECT_CHAN) begin : gen_channel_error
    $error("cm_tof: NUM_CHAN %0d is outside 2 to %0d", NUM_CHAN, SELECT_CHAN);
  end

  // ==========================================================================
  // Unit state
  // ==========================================================================
  state_e               state_q;
  state_e               state_d;
  logic   [PHASE_W-1:0] phase_q;
  logic   [PHASE_W-1:0] phase_d;
  logic                 clear_accept;
  logic                 pairing;

  assign clear_accept = (state_q == STATE_IDLE) && regs_tof_command_i.clear;

  // The state of edge k is loaded at edge k, with the strobes of that edge
  always_comb begin
    state_d = state_q;
    phase_d = phase_q;
    unique case (state_q)
      STATE_IDLE: begin
        if (clear_accept) begin
          state_d = STATE_CLEARING;
          phase_d = SWEEP_LAST;
        end else if (regs_tof_cfg_i.enable) begin
          state_d = STATE_PAIRING;
        end
      end
      STATE_PAIRING: begin
        if (!regs_tof_cfg_i.enable) begin
          state_d = STATE_DRAINING;
          phase_d = DRAIN_LAST;
        end
      end
      STATE_CLEARING, STATE_DRAINING: begin
        if (phase_q == '0) begin
          state_d = STATE_IDLE;
        end else begin
          phase_d = phase_q - 1'b1;
        end
      end
      // The four states fill the encoding, so only an unknown state before
      // reset reaches this arm, and it keeps the hold values above
      default: ;
    endcase
  end

  // Reset starts the clear of edges 0 to 135. The reset value stands for the
  // edge before edge 0, so its phase is one above that of a commanded clear.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= STATE_CLEARING;
      phase_q <= SWEEP_LAST + 1'b1;
    end else begin
      state_q <= state_d;
      phase_q <= phase_d;
    end
  end

  assign pairing = state_d == STATE_PAIRING;

  // ==========================================================================
  // Strobes and the cycle register
  // ==========================================================================
  // Each slot registers its own selected strobes and fields at the edge that
  // drives them, and the cycle number and the flush are registered with them
  // once for every slot. Stored events are void from an edge that starts
  // pairing or a run.
  logic   [   NUM_CHAN-1:0]             port_strobe;
  class_e [   NUM_CHAN-1:0]             port_class;
  logic   [SELECT_CHAN-1:0]             select_strobe;
  class_e [SELECT_CHAN-1:0]             select_class;
  logic   [SELECT_CHAN-1:0][FINE_W-1:0] select_fine;
  logic   [    STAMP_W-1:0]             cycle_q;
  logic   [    STAMP_W-1:0]             expire_cycle;
  logic                                 fresh_q;

  always_comb begin
    for (int ch = 0; ch < NUM_CHAN; ch++) begin
      port_strobe[ch] = rel_tof_gamma_i[ch] || rel_tof_neutron_i[ch] ||
                        rel_tof_pileup_i[ch] || rel_tof_saturated_i[ch];
      port_class[ch] = rel_tof_saturated_i[ch] ? CLASS_SATURATED :
                       rel_tof_pileup_i[ch] ? CLASS_PILEUP :
                       rel_tof_neutron_i[ch] ? CLASS_NEUTRON : CLASS_GAMMA;
    end
  end

  assign select_strobe = SELECT_CHAN'(port_strobe & {NUM_CHAN{pairing}});
  assign select_class  = (SELECT_CHAN * 2)'(port_class);
  assign select_fine   = (SELECT_CHAN * FINE_W)'(rel_tof_fine_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b1;
    end else begin
      fresh_q <= regs_tof_command_i.run_start || (state_q != STATE_PAIRING);
    end
  end

  always_ff @(posedge clk_i) begin
    cycle_q <= time_tof_cycle_i;
  end

  assign expire_cycle = cycle_q - STAMP_W'(TOF_DROP_AGE);

  // ==========================================================================
  // Slots
  // ==========================================================================
  logic                                   clear_q;
  logic                                   read_clearing;
  logic                                   read_direct;
  logic                                   read_bins;
  logic                                   read_wait_q;
  logic [TOF_SLOT_W-1:0]                  read_slot_q;
  logic [ TOF_BIN_W-1:0]                  read_bin_q;
  logic [ TOF_SLOTS-1:0]                  slot_read;
  logic [ TOF_SLOTS-1:0]                  slot_taken;
  logic [ TOF_SLOTS-1:0]                  slot_rdata_valid;
  logic [ TOF_SLOTS-1:0][TOF_VALUE_W-1:0] slot_rdata;
  logic [ TOF_SLOTS-1:0]                  slot_saturate;
  logic [ TOF_SLOTS-1:0]                  slot_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear_accept;
    end
  end

  // Bins read 0 while CLEARING, whatever the sweep has reached. Any other
  // read waits here until its slot takes it.
  assign read_clearing = state_q == STATE_CLEARING;
  assign read_direct   = regs_tof_read_i.valid && read_clearing;
  assign read_bins     = regs_tof_read_i.valid && !read_clearing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_wait_q <= 1'b0;
    end else if (read_bins) begin
      read_wait_q <= 1'b1;
    end else if (slot_taken != '0) begin
      read_wait_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_bins) begin
      read_slot_q <= regs_tof_read_i.slot;
      read_bin_q  <= regs_tof_read_i.bin;
    end
  end

  for (genvar slot = 0; slot < TOF_SLOTS; slot++) begin : g_slot
    assign slot_read[slot] = read_wait_q && (read_slot_q == TOF_SLOT_W'(slot));

    cm_tof_slot #(
        .SELECT_CHAN(SELECT_CHAN)
    ) u_slot (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .cfg_i         (regs_tof_cfg_i.slot[slot]),
        .strobe_i      (select_strobe),
        .class_i       (select_class),
        .fine_i        (select_fine),
        .cycle_i       (cycle_q),
        .expire_cycle_i(expire_cycle),
        .fresh_i       (fresh_q),
        .clear_i       (clear_q),
        .read_i        (slot_read[slot]),
        .read_bin_i    (read_bin_q),
        .read_taken_o  (slot_taken[slot]),
        .rdata_valid_o (slot_rdata_valid[slot]),
        .rdata_o       (slot_rdata[slot]),
        .saturate_o    (slot_saturate[slot]),
        .busy_o        (slot_busy[slot])
    );
  end

  // ==========================================================================
  // Read port
  // ==========================================================================
  logic                   rdata_valid_q;
  logic [TOF_VALUE_W-1:0] rdata_q;
  logic [TOF_VALUE_W-1:0] slot_word;

  always_comb begin
    slot_word = '0;
    for (int slot = 0; slot < TOF_SLOTS; slot++) begin
      slot_word = slot_word | (slot_rdata[slot] & {TOF_VALUE_W{slot_rdata_valid[slot]}});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_valid_q <= 1'b0;
    end else begin
      rdata_valid_q <= read_direct || (slot_rdata_valid != '0);
    end
  end

  // A direct read answers 0, because no slot answers in the same cycle
  always_ff @(posedge clk_i) begin
    rdata_q <= slot_word;
  end

  assign tof_regs_rdata_o = '{valid: rdata_valid_q, data: rdata_q};

  // ==========================================================================
  // Status
  // ==========================================================================
  logic saturated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturated_q <= 1'b0;
    end else if (clear_accept) begin
      saturated_q <= 1'b0;
    end else if (slot_saturate != '0) begin
      saturated_q <= 1'b1;
    end
  end

  assign tof_regs_status_o = '{
          busy: state_q != STATE_IDLE,
          clearing: state_q == STATE_CLEARING,
          pairing: state_q == STATE_PAIRING,
          draining: state_q == STATE_DRAINING,
          saturated: saturated_q
      };

  // The state alone times the drain and the sweep, and the checker holds
  // the slots to those bounds
  logic unused_busy;
  assign unused_busy = ^slot_busy;

endmodule
