// ============================================================================
// cm_time_checker.sv : timestamp, sync load and CFD lane assertions
// ============================================================================

module cm_time_checker
  import cm_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         sync_i,
    input logic         [     TS_W-1:0] sync_value_i,
    input logic         [  STAMP_W-1:0] time_all_cycle_o,
    input logic         [     TS_W-1:0] time_all_ts_o,
    input ts_hist_t                     time_front_ts_o,
    input logic         [         15:0] ts_low_q,
    input logic                         ts_wrap_q,
    input cfd_request_t [NUM_PAIRS-1:0] feat_time_cfd_i,
    input cfd_result_t  [NUM_PAIRS-1:0] time_feat_cfd_o
);

  // ==========================================================================
  // Reference fraction
  // ==========================================================================
  // Largest k in 0..15 with 16 (16 a + k (b - a)) < level. Requests with
  // 256 a >= level have no such k and are not checked.
  function automatic logic [FRAC_W:0] reference_fraction(input longint level, input longint below,
                                                         input longint above);
    logic [FRAC_W:0] result;
    result = '0;
    if (256 * below >= level) begin
      return '0;
    end
    for (int k = 0; k < 16; k++) begin
      if (16 * (16 * below + k * (above - below)) < level) begin
        result = {1'b1, 4'(k)};
      end
    end
    return result;
  endfunction

  // ==========================================================================
  // Cycle counter and timestamp
  // ==========================================================================
  // Assertions are disabled in reset on the clock, so the reset is also seen
  // as a synchronous net here
  /* verilator lint_off SYNCASYNCNET */
  logic [3:0] since_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_reset_q <= '0;
    end else if (since_reset_q != '1) begin
      since_reset_q <= since_reset_q + 4'd1;
    end
  end

  assert_cycle_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    since_reset_q != '0 |-> time_all_cycle_o == $past(
      time_all_cycle_o
  ) + STAMP_W'(1));

  // Sync edges and values are followed through a pipeline of SYNC_DELAY
  // stages, so that each check compares values of one edge
  logic                            sync_seen_q;
  logic [SYNC_DELAY-1:0]           rise_q;
  logic [SYNC_DELAY-1:0][TS_W-1:0] value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_seen_q <= 1'b0;
      rise_q      <= '0;
    end else begin
      sync_seen_q <= sync_i;
      rise_q      <= {rise_q[SYNC_DELAY-2:0], sync_i && !sync_seen_q && since_reset_q != '0};
    end
  end

  always_ff @(posedge clk_i) begin
    value_q <= {value_q[SYNC_DELAY-2:0], sync_value_i};
  end

  assert_ts_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    since_reset_q > 4'd5 && !rise_q[SYNC_DELAY-1] |-> time_all_ts_o == $past(
      time_all_ts_o
  ) + TS_W'(1));

  assert_ts_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rise_q[SYNC_DELAY-1] |-> time_all_ts_o == value_q[SYNC_DELAY-1]);

  cover_ts_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rise_q[SYNC_DELAY-1]);

  assert_wrap_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ts_wrap_q == (ts_low_q == '1));

  for (genvar depth = 1; depth < TS_HIST_DEPTH; depth++) begin : g_history
    assert_history :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      since_reset_q > 4'(depth) |-> time_front_ts_o[depth] == $past(
        time_all_ts_o, depth
    ));
  end

  assert_history_now :
  assert property (@(posedge clk_i) disable iff (!rst_ni) time_front_ts_o[0] == time_all_ts_o);

  // ==========================================================================
  // CFD lanes
  // ==========================================================================
  // Requests are followed through a pipeline of their own, so that every
  // check below compares values of one edge
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_lane
    logic [       FRAC_W:0]           expected;
    logic [CFD_LATENCY-1:0]           requested_q;
    logic [CFD_LATENCY-1:0]           odd_q;
    logic [CFD_LATENCY-1:0][FRAC_W:0] expected_q;

    assign expected = reference_fraction(
        longint'(feat_time_cfd_i[pair].level),
        longint'($signed(
            feat_time_cfd_i[pair].below
        )),
        longint'($signed(
            feat_time_cfd_i[pair].above))
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        requested_q <= '0;
      end else begin
        requested_q <= {requested_q[CFD_LATENCY-2:0], feat_time_cfd_i[pair].valid};
      end
    end

    always_ff @(posedge clk_i) begin
      odd_q      <= {odd_q[CFD_LATENCY-2:0], feat_time_cfd_i[pair].odd};
      expected_q <= {expected_q[CFD_LATENCY-2:0], expected};
    end

    assert_result_latency :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      time_feat_cfd_o[pair].valid == requested_q[CFD_LATENCY-1]);

    assert_result_odd :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      time_feat_cfd_o[pair].valid |-> time_feat_cfd_o[pair].odd == odd_q[CFD_LATENCY-1]);

    assert_result_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      time_feat_cfd_o[pair].valid && expected_q[CFD_LATENCY-1][FRAC_W] |->
        time_feat_cfd_o[pair].fraction == expected_q[CFD_LATENCY-1][FRAC_W-1:0]);
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind cm_time cm_time_checker u_cm_time_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .sync_i          (sync_i),
    .sync_value_i    (regs_time_global_i.sync_value),
    .time_all_cycle_o(time_all_cycle_o),
    .time_all_ts_o   (time_all_ts_o),
    .time_front_ts_o (time_front_ts_o),
    .ts_low_q        (ts_low_q),
    .ts_wrap_q       (ts_wrap_q),
    .feat_time_cfd_i (feat_time_cfd_i),
    .time_feat_cfd_o (time_feat_cfd_o)
);
