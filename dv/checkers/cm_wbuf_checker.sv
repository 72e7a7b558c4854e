// ============================================================================
// cm_wbuf_checker.sv : slot frame, readback and capture assertions
// ============================================================================

module cm_wbuf_checker
  import cm_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input pair_sample_t       adc_wbuf_sample_i,
    input readback_t          wbuf_feat_readback_o,
    input wbuf_read_t         fab_wbuf_read_i,
    input wbuf_data_t         wbuf_fab_data_o,
    input logic         [1:0] write_i,
    input logic         [1:0] read_i,
    input logic         [1:0] capture_i
);

  localparam int unsigned FRAME = 8;
  localparam int unsigned CAPTURE_LATENCY = WBUF_CAPTURE_LATENCY;

  // ==========================================================================
  // Live stream delayed by the readback delay
  // ==========================================================================
  pair_sample_t [READ_DELAY_CYCLES-1:0] live_q;
  logic         [                  7:0] since_reset_q;
  pair_sample_t                         delayed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q        <= '0;
      since_reset_q <= '0;
    end else begin
      live_q        <= {live_q[READ_DELAY_CYCLES-2:0], adc_wbuf_sample_i};
      since_reset_q <= (since_reset_q == '1) ? since_reset_q : since_reset_q + 8'd1;
    end
  end

  assign delayed = live_q[READ_DELAY_CYCLES-1];

  // The clocked reset check needs the reset as a synchronous net as well.
  // Checks that span edges start only after reset, because the simulator
  // finishes attempts that began in it.
  /* verilator lint_off SYNCASYNCNET */

  // ==========================================================================
  // Feature stream
  // ==========================================================================
  assert_readback_channel :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wbuf_feat_readback_o.odd == adc_wbuf_sample_i.odd &&
    wbuf_feat_readback_o.index == adc_wbuf_sample_i.index - SAMPLE_INDEX_W'(READ_DELAY));

  assert_readback_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wbuf_feat_readback_o.valid |-> adc_wbuf_sample_i.valid);

  assert_readback_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wbuf_feat_readback_o.valid |-> since_reset_q >= 8'(READ_DELAY_CYCLES) && delayed.valid &&
      delayed.odd == wbuf_feat_readback_o.odd && delayed.index == wbuf_feat_readback_o.index &&
      delayed.code == wbuf_feat_readback_o.code &&
      delayed.saturated == wbuf_feat_readback_o.saturated &&
      delayed.repeated == wbuf_feat_readback_o.repeated);

  assert_readback_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(wbuf_feat_readback_o));

  // ==========================================================================
  // Slot frame
  // ==========================================================================
  for (genvar ch = 0; ch < 2; ch++) begin : g_channel
    assert_write_last_lane :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_i[ch] |-> adc_wbuf_sample_i.valid && adc_wbuf_sample_i.odd == ch[0] &&
        adc_wbuf_sample_i.index[1:0] == 2'd3);

    assert_read_after_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni) since_reset_q != '0 && write_i[ch] |=> read_i[ch]);

    assert_frame_period :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      since_reset_q != '0 && write_i[ch] |-> ##FRAME write_i[ch] || !adc_wbuf_sample_i.valid);

    assert_one_access :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {write_i[ch], read_i[ch], capture_i[ch]}
    ));
  end

  // ==========================================================================
  // Capture port
  // ==========================================================================
  // The first edge of a reset is skipped, because a simulator that starts from
  // random flop values applies a reset already low at time 0 only there.
  /* verilator lint_off SYNCASYNCNET */
  assert_no_ready_in_reset :
  assert property (@(posedge clk_i) disable iff (1'b0)
    !rst_ni ##1 !rst_ni |-> !wbuf_fab_data_o.ready && !wbuf_fab_data_o.valid);
  /* verilator lint_on SYNCASYNCNET */

  assert_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    since_reset_q != '0 && fab_wbuf_read_i.valid && !wbuf_fab_data_o.ready |=> fab_wbuf_read_i.valid &&
      $stable(
      fab_wbuf_read_i.odd
  ) && $stable(
      fab_wbuf_read_i.addr
  ));

  assert_ready_on_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wbuf_fab_data_o.ready |-> fab_wbuf_read_i.valid);

  // Every complete word is compared with the samples seen on the live
  // stream. The word still being gathered holds its old samples in the macro.
  logic [                1:0][2**SAMPLE_INDEX_W-1:0][15:0] shadow_q;
  logic [                1:0][   SAMPLE_INDEX_W-1:0]       last_index_q;
  logic [     AXI_DATA_W-1:0]                              expected_word;
  logic                                                    expected_known;
  logic [CAPTURE_LATENCY-1:0][       AXI_DATA_W-1:0]       expected_q;
  logic [CAPTURE_LATENCY-1:0]                              known_q;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      expected_word[16*lane+:16] = shadow_q[fab_wbuf_read_i.odd][{fab_wbuf_read_i.addr, 2'(lane)}];
    end
    expected_known = fab_wbuf_read_i.addr != last_index_q[fab_wbuf_read_i.odd][SAMPLE_INDEX_W-1:2] ||
        last_index_q[fab_wbuf_read_i.odd][1:0] == 2'd3;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= '0;
    end else begin
      for (int stage = CAPTURE_LATENCY - 1; stage > 0; stage--) known_q[stage] <= known_q[stage-1];
      known_q[0] <= wbuf_fab_data_o.ready && expected_known;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int stage = CAPTURE_LATENCY - 1; stage > 0; stage--) expected_q[stage] <= expected_q[stage-1];
    expected_q[0] <= expected_word;
    if (adc_wbuf_sample_i.valid) begin
      shadow_q[adc_wbuf_sample_i.odd][adc_wbuf_sample_i.index] <= {
        adc_wbuf_sample_i.repeated, adc_wbuf_sample_i.saturated, adc_wbuf_sample_i.code
      };
      last_index_q[adc_wbuf_sample_i.odd] <= adc_wbuf_sample_i.index;
    end
  end

  // The capture reader asks only for complete words
  assert_capture_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wbuf_fab_data_o.ready |-> expected_known);

  assert_capture_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wbuf_fab_data_o.valid && known_q[CAPTURE_LATENCY-1] |->
      wbuf_fab_data_o.data == expected_q[CAPTURE_LATENCY-1]);

  logic [CAPTURE_LATENCY-1:0] taken_q;
  logic [CAPTURE_LATENCY-1:0] taken_odd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else begin
      for (int stage = CAPTURE_LATENCY - 1; stage > 0; stage--) taken_q[stage] <= taken_q[stage-1];
      taken_q[0] <= wbuf_fab_data_o.ready;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int stage = CAPTURE_LATENCY - 1; stage > 0; stage--) taken_odd_q[stage] <= taken_odd_q[stage-1];
    taken_odd_q[0] <= fab_wbuf_read_i.odd;
  end

  assert_capture_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wbuf_fab_data_o.valid == taken_q[CAPTURE_LATENCY-1]);

  assert_capture_channel :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wbuf_fab_data_o.valid |-> wbuf_fab_data_o.odd == taken_odd_q[CAPTURE_LATENCY-1]);

  /* verilator lint_on SYNCASYNCNET */

  logic unused_delayed;
  assign unused_delayed = delayed.age_two;

endmodule

bind cm_wbuf cm_wbuf_checker u_cm_wbuf_checker (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .adc_wbuf_sample_i   (adc_wbuf_sample_i),
    .wbuf_feat_readback_o(wbuf_feat_readback_o),
    .fab_wbuf_read_i     (fab_wbuf_read_i),
    .wbuf_fab_data_o     (wbuf_fab_data_o),
    .write_i             ({g_channel[1].write, g_channel[0].write}),
    .read_i              ({g_channel[1].read_q, g_channel[0].read_q}),
    .capture_i           (capture_take)
);
