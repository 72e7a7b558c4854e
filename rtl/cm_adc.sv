// ============================================================================
// cm_adc.sv : sample capture, slot pairing and saturation marking
// ============================================================================

module cm_adc
  import cm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_CHANNELS-1:0]               adc_valid_i,
    input logic [NUM_CHANNELS-1:0][SAMPLE_W-1:0] adc_data_i,

    input global_cfg_t                    regs_adc_global_i,
    input channel_cfg_vec_t               regs_adc_channel_i,
    input logic             [STAMP_W-1:0] time_adc_cycle_i,

    output pair_sample_t  [NUM_PAIRS-1:0] adc_pair_sample_o,
    output channel_mask_t                 adc_regs_overrun_o,
    output channel_mask_t                 adc_regs_underrun_o
);

  // ==========================================================================
  // Slot phase and run window
  // ==========================================================================
  logic slot_odd;
  logic run_q;

  // The current edge is a slot edge of the odd channels when k is odd
  assign slot_odd = time_adc_cycle_i[0];

  // A slot edge s belongs to the run when RUN was set in the cycle ending
  // with edge s - 1, so the register value is used, not the live one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= regs_adc_global_i.run;
    end
  end

  // Only the slot phase, the run bit and three channel fields are used here
  logic unused_inputs;
  assign unused_inputs = ^{time_adc_cycle_i[STAMP_W-1:1], regs_adc_global_i, regs_adc_channel_i};

  // ==========================================================================
  // Per-channel capture
  // ==========================================================================
  channel_mask_t                                        slot_edge;
  channel_mask_t                                        enabled;
  channel_mask_t                                        overrun;
  channel_mask_t                                        underrun;
  channel_mask_t                                        capture_load;
  channel_mask_t                                        pending_d;
  channel_mask_t                                        pending_q;
  channel_mask_t                                        capture_age_two_q;
  logic          [NUM_CHANNELS-1:0][      SAMPLE_W-1:0] capture_code_q;
  channel_mask_t                                        seeded_d;
  channel_mask_t                                        seeded_q;
  logic          [NUM_CHANNELS-1:0][SAMPLE_INDEX_W-1:0] index_q;

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_channel
    assign slot_edge[ch]    = (slot_odd == ch[0]);
    assign enabled[ch]      = regs_adc_channel_i[ch].enable;

    // Overrun: a second valid before the slot has taken the first
    assign overrun[ch]      = adc_valid_i[ch] && !slot_edge[ch] && pending_q[ch];
    assign underrun[ch]     = slot_edge[ch] && !pending_q[ch];
    assign capture_load[ch] = adc_valid_i[ch] && !overrun[ch];

    always_comb begin
      pending_d[ch] = pending_q[ch];
      if (slot_edge[ch]) begin
        pending_d[ch] = adc_valid_i[ch];
      end else if (adc_valid_i[ch]) begin
        pending_d[ch] = 1'b1;
      end
    end

    // The first taken sample of the run opens underrun counting
    always_comb begin
      seeded_d[ch] = seeded_q[ch];
      if (slot_edge[ch]) begin
        seeded_d[ch] = run_q && (seeded_q[ch] || (enabled[ch] && pending_q[ch]));
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q[ch] <= 1'b0;
        seeded_q[ch]  <= 1'b0;
      end else begin
        pending_q[ch] <= pending_d[ch];
        seeded_q[ch]  <= seeded_d[ch];
      end
    end

    // A valid at a slot edge waits a full slot, so its age is two
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        capture_code_q[ch]    <= '0;
        capture_age_two_q[ch] <= 1'b0;
      end else if (capture_load[ch]) begin
        capture_code_q[ch]    <= adc_data_i[ch];
        capture_age_two_q[ch] <= slot_edge[ch];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        index_q[ch] <= '0;
      end else if (slot_edge[ch] && enabled[ch]) begin
        index_q[ch] <= index_q[ch] + SAMPLE_INDEX_W'(1);
      end
    end
  end

  // ==========================================================================
  // Loss pulses
  // ==========================================================================
  channel_mask_t overrun_pulse_d;
  channel_mask_t underrun_pulse_d;
  channel_mask_t overrun_pulse_q;
  channel_mask_t underrun_pulse_q;

  assign overrun_pulse_d  = overrun & enabled & {NUM_CHANNELS{run_q}};
  assign underrun_pulse_d = underrun & enabled & seeded_q & {NUM_CHANNELS{run_q}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun_pulse_q  <= '0;
      underrun_pulse_q <= '0;
    end else begin
      overrun_pulse_q  <= overrun_pulse_d;
      underrun_pulse_q <= underrun_pulse_d;
    end
  end

  assign adc_regs_overrun_o  = overrun_pulse_q;
  assign adc_regs_underrun_o = underrun_pulse_q;

  // ==========================================================================
  // Pair stream
  // ==========================================================================
  pair_sample_t [NUM_PAIRS-1:0] pair_d;
  pair_sample_t [NUM_PAIRS-1:0] pair_q;

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_pair
    logic [CHANNEL_W-1:0] slot_channel;
    logic [ SAMPLE_W-1:0] slot_code;
    logic [ SAMPLE_W-1:0] slot_sat_low;
    logic [ SAMPLE_W-1:0] slot_sat_high;

    assign slot_channel  = CHANNEL_W'(2 * p) | CHANNEL_W'(slot_odd);
    assign slot_code     = capture_code_q[slot_channel];
    assign slot_sat_low  = regs_adc_channel_i[slot_channel].sat_low;
    assign slot_sat_high = regs_adc_channel_i[slot_channel].sat_high;

    // An underrun repeats the held sample, whose age carries over
    always_comb begin
      pair_d[p].valid     = enabled[slot_channel];
      pair_d[p].odd       = slot_odd;
      pair_d[p].code      = slot_code;
      pair_d[p].saturated = (slot_code >= slot_sat_high) || (slot_code <= slot_sat_low);
      pair_d[p].repeated  = !pending_q[slot_channel];
      pair_d[p].age_two   = capture_age_two_q[slot_channel];
      pair_d[p].index     = index_q[slot_channel];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pair_q[p] <= '0;
      end else begin
        pair_q[p] <= pair_d[p];
      end
    end
  end

  assign adc_pair_sample_o = pair_q;

endmodule
