// ============================================================================
// cm_adc_checker.sv : slot pairing and loss pulse assertions for cm_adc
// ============================================================================

module cm_adc_checker
  import cm_pkg::*;
(
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input logic             [NUM_CHANNELS-1:0]               adc_valid_i,
    input logic             [NUM_CHANNELS-1:0][SAMPLE_W-1:0] adc_data_i,
    input channel_cfg_vec_t                                  regs_adc_channel_i,
    input logic             [     STAMP_W-1:0]               time_adc_cycle_i,
    input pair_sample_t     [   NUM_PAIRS-1:0]               adc_pair_sample_o,
    input channel_mask_t                                     adc_regs_overrun_o,
    input channel_mask_t                                     adc_regs_underrun_o,
    input logic                                              run_i
);

  // Only the slot phase of the cycle number and some sample fields are checked
  logic unused_fields;
  assign unused_fields = ^{time_adc_cycle_i, adc_pair_sample_o};

  // History depth used by the $past checks below
  logic [1:0] since_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_reset_q <= '0;
    end else if (since_reset_q != '1) begin
      since_reset_q <= since_reset_q + 2'd1;
    end
  end

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Sampled at the falling clock edge, so a reset that was already low at
  // time zero has been applied by the rising edge before it
  /* verilator lint_off SYNCASYNCNET */
  assert_quiet_in_reset :
  assert property (@(negedge clk_i) !rst_ni |->
      adc_regs_overrun_o == '0 && adc_regs_underrun_o == '0 &&
      adc_pair_sample_o[0].valid == 1'b0);
  /* verilator lint_on SYNCASYNCNET */

  // ==========================================================================
  // Pair stream
  // ==========================================================================
  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_pair
    // A sample loaded at slot edge s is seen while the cycle number is s + 1
    assert_slot_parity :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      adc_pair_sample_o[p].valid |-> adc_pair_sample_o[p].odd != time_adc_cycle_i[0]);

    assert_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        {
          adc_pair_sample_o[p].valid,
          adc_pair_sample_o[p].odd,
          adc_pair_sample_o[p].repeated,
          adc_pair_sample_o[p].index
        }
    ));

    assert_index_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      since_reset_q == '1 && adc_pair_sample_o[p].valid && $past(
        adc_pair_sample_o[p].valid, 2
    ) |-> adc_pair_sample_o[p].index == $past(
        adc_pair_sample_o[p].index, 2
    ) + SAMPLE_INDEX_W'(1));

    assert_repeat_holds :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      since_reset_q == '1 && adc_pair_sample_o[p].valid && adc_pair_sample_o[p].repeated && $past(
        adc_pair_sample_o[p].valid, 2
    ) |-> adc_pair_sample_o[p].code == $past(
        adc_pair_sample_o[p].code, 2
    ) && adc_pair_sample_o[p].age_two == $past(
        adc_pair_sample_o[p].age_two, 2
    ));
  end

  // ==========================================================================
  // Per-channel capture and counting
  // ==========================================================================
  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_channel
    localparam int unsigned Pair = ch / 2;
    localparam logic Odd = ch[0];

    logic                taken;
    logic                valid;
    logic                odd;
    logic                repeated;
    logic                age_two;
    logic [SAMPLE_W-1:0] code;

    assign valid    = adc_pair_sample_o[Pair].valid;
    assign odd      = adc_pair_sample_o[Pair].odd;
    assign repeated = adc_pair_sample_o[Pair].repeated;
    assign age_two  = adc_pair_sample_o[Pair].age_two;
    assign code     = adc_pair_sample_o[Pair].code;
    assign taken    = valid && odd == Odd && !repeated;

    assert_valid_is_enable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      since_reset_q != '0 && odd == Odd |->
      valid == $past(
        regs_adc_channel_i[ch].enable
    ));

    // A fresh sample of age one arrived one edge before its slot edge
    assert_age_one_arrival :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      since_reset_q == '1 && taken && !age_two |->
      $past(
        adc_valid_i[ch], 2
    ) && code == $past(
        adc_data_i[ch], 2
    ));

    assert_age_two_arrival :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      since_reset_q == '1 && taken && age_two |->
      $past(
        adc_valid_i[ch], 3
    ) && code == $past(
        adc_data_i[ch], 3
    ));

    assert_overrun_cause :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      since_reset_q != '0 && adc_regs_overrun_o[ch] |->
      $past(
        adc_valid_i[ch]
    ) && $past(
        time_adc_cycle_i[0]
    ) != Odd && $past(
        run_i
    ) && $past(
        regs_adc_channel_i[ch].enable
    ));

    assert_underrun_is_repeat :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      adc_regs_underrun_o[ch] |-> odd == Odd && repeated && valid);

    assert_underrun_in_run :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      since_reset_q != '0 && adc_regs_underrun_o[ch] |-> $past(
        run_i
    ));

    assert_one_loss_kind :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(adc_regs_overrun_o[ch] && adc_regs_underrun_o[ch]));
  end

endmodule

bind cm_adc cm_adc_checker u_cm_adc_checker (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .adc_valid_i        (adc_valid_i),
    .adc_data_i         (adc_data_i),
    .regs_adc_channel_i (regs_adc_channel_i),
    .time_adc_cycle_i   (time_adc_cycle_i),
    .adc_pair_sample_o  (adc_pair_sample_o),
    .adc_regs_overrun_o (adc_regs_overrun_o),
    .adc_regs_underrun_o(adc_regs_underrun_o),
    .run_i              (run_q)
);
