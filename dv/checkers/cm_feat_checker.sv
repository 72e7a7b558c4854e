// ============================================================================
// cm_feat_checker.sv : context, gate and record timing assertions
// ============================================================================

module cm_feat_checker
  import cm_pkg::*;
#(
    parameter int unsigned CONTEXT_DEPTH = 4,
    parameter int unsigned PILEUP_DEPTH  = 8,
    parameter int unsigned STAGES        = 21
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input trigger_t                          front_feat_trigger_i,
    input gate_end_t                         front_feat_gate_end_i,
    input readback_t                         wbuf_feat_readback_i,
    input channel_cfg_t    [       1:0]      regs_feat_channel_i,
    input cfd_request_t                      feat_time_cfd_o,
    input cfd_result_t                       time_feat_cfd_i,
    input feature_record_t                   feat_arb_record_o,
    input logic            [       1:0][7:0] context_count_i,
    input logic            [       1:0][7:0] pileup_count_i,
    input logic            [       1:0]      active_i,
    input logic            [       1:0]      push_i,
    input logic            [       1:0]      live_i,
    input logic            [       1:0]      gate_match_i,
    input logic            [       1:0]      start_i,
    input logic            [       1:0]      in_gate_i,
    input logic                              stage2_valid_i,
    input logic                              stage2_odd_i,
    input logic            [       1:0]      mult_start_i,
    input logic            [       1:0]      mult_busy_i,
    input logic                              finish_i,
    input logic                              finish_odd_i,
    input logic            [STAGES-1:0][1:0] token_i
);

  // The readback stream is registered once before the gate logic sees it
  localparam int unsigned FINISH_TO_RECORD = FEAT_LATENCY - 2;
  localparam int unsigned FINISH_GAP = 20;

  logic [STAGES-1:0] token_valid_i;
  logic [STAGES-1:0] token_odd_i;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_token
    assign token_valid_i[stage] = token_i[stage][1];
    assign token_odd_i[stage]   = token_i[stage][0];
  end

  logic [                 4:0]      since_reset_q;
  logic [                 1:0][4:0] since_finish_q;
  logic [FINISH_TO_RECORD-1:0]      finish_q;
  logic [FINISH_TO_RECORD-1:0]      finish_odd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_reset_q <= '0;
      finish_q      <= '0;
      finish_odd_q  <= '0;
    end else begin
      if (since_reset_q != '1) begin
        since_reset_q <= since_reset_q + 5'd1;
      end
      finish_q     <= {finish_q[FINISH_TO_RECORD-2:0], finish_i};
      finish_odd_q <= {finish_odd_q[FINISH_TO_RECORD-2:0], finish_odd_i};
    end
  end

  /* verilator lint_off SYNCASYNCNET */

  // ==========================================================================
  // Contexts
  // ==========================================================================
  for (genvar ch = 0; ch < 2; ch++) begin : g_channel
    // A push into a full queue is taken only with a pop in the same cycle
    assert_context_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      front_feat_trigger_i.valid && front_feat_trigger_i.odd == ch[0] |->
        context_count_i[ch] < 8'(CONTEXT_DEPTH) || start_i[ch]);

    assert_pileup_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      front_feat_gate_end_i.valid && front_feat_gate_end_i.odd == ch[0] |->
        pileup_count_i[ch] < 8'(PILEUP_DEPTH) ||
        (token_valid_i[0] && token_odd_i[0] == ch[0] && pileup_count_i[ch] != '0));

    assert_pileup_known_at_finish :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      token_valid_i[0] && token_odd_i[0] == ch[0] |-> pileup_count_i[ch] != '0);

    // A pending gate that starts while the previous one is still open
    assert_gates_apart :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      live_i[ch] && active_i[ch] |-> !gate_match_i[ch]);

    // The CFD level and 9 P are taken from the head as its gate starts, which
    // needs the trigger to be held at least a cycle before
    assert_head_settled :
    assert property (@(posedge clk_i) disable iff (!rst_ni) start_i[ch] |-> $past(
        context_count_i[ch] != '0
    ));

    // The result holding of a channel is reloaded only after its record left
    assert_hold_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      token_valid_i[0] && token_odd_i[0] == ch[0] |->
        (token_valid_i[STAGES-2:1] & ~(token_odd_i[STAGES-2:1] ^ {(STAGES - 2) {ch[0]}})) == '0);
  end

  // ==========================================================================
  // Gate pipeline and energy multiplier
  // ==========================================================================
  for (genvar ch = 0; ch < 2; ch++) begin : g_pipeline
    // Cycles since the channel's last finish, saturating
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        since_finish_q[ch] <= '1;
      end else if (finish_i && finish_odd_i == ch[0]) begin
        since_finish_q[ch] <= '0;
      end else if (since_finish_q[ch] != '1) begin
        since_finish_q[ch] <= since_finish_q[ch] + 5'd1;
      end
    end

    // Stage 1 reads the running sums that stage 2 of the same channel writes,
    // so a channel must never be in both stages in one cycle
    assert_stages_apart :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage2_valid_i && stage2_odd_i == ch[0] |-> !in_gate_i[ch]);

    assert_finishes_apart :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      finish_i && finish_odd_i == ch[0] |-> since_finish_q[ch] >= 5'(FINISH_GAP - 1));

    assert_mult_idle_at_start :
    assert property (@(posedge clk_i) disable iff (!rst_ni) mult_start_i[ch] |-> !mult_busy_i[ch]);
  end

  // ==========================================================================
  // Stamps, sequence numbers and crossing offsets
  // ==========================================================================
  // The record rebuilds the stamp and the sequence number, so a shadow queue
  // of each channel keeps the trigger's own values in trigger order. The
  // trigger's timestamp TS(n_t) is kept beside them for the offset checks.
  localparam int unsigned SHADOW_DEPTH = 16;

  logic [1:0] record_here;
  int         record_offset;
  logic       record_early;

  assign record_offset = int'($signed(feat_arb_record_o.pulse.cfd_offset));
  assign record_early  = feat_arb_record_o.pulse.features[FEAT_FLAGS][FLAG_CFD_EARLY];

  for (genvar ch = 0; ch < 2; ch++) begin : g_shadow
    logic [SHADOW_DEPTH-1:0][STAMP_W-1:0] stamp_q;
    logic [SHADOW_DEPTH-1:0][  SEQ_W-1:0] seq_q;
    logic [SHADOW_DEPTH-1:0][   TS_W-1:0] ts_q;
    logic [             4:0]              count_q;
    int                                   pre;
    int                                   peak_window;

    assign pre = int'(regs_feat_channel_i[ch].pre_trigger);
    assign peak_window = int'(regs_feat_channel_i[ch].peak_window);

    assign record_here[ch] = feat_arb_record_o.valid && feat_arb_record_o.pulse.channel[0] == ch[0];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else begin
        if (record_here[ch]) begin
          for (int unsigned entry = 0; entry < SHADOW_DEPTH - 1; entry++) begin
            stamp_q[entry] <= stamp_q[entry+1];
            seq_q[entry]   <= seq_q[entry+1];
            ts_q[entry]    <= ts_q[entry+1];
          end
        end
        if (push_i[ch]) begin
          stamp_q[count_q-5'(record_here[ch])] <= front_feat_trigger_i.stamp;
          seq_q[count_q-5'(record_here[ch])]   <= front_feat_trigger_i.seq;
          ts_q[count_q-5'(record_here[ch])]    <= front_feat_trigger_i.timestamp;
        end
        count_q <= count_q + 5'(push_i[ch]) - 5'(record_here[ch]);
      end
    end

    assert_shadow_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q < 5'(SHADOW_DEPTH));

    assert_record_has_trigger :
    assert property (@(posedge clk_i) disable iff (!rst_ni) record_here[ch] |-> count_q != '0);

    assert_record_stamp :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_here[ch] |-> feat_arb_record_o.pulse.stamp == stamp_q[0])
    else $error("record stamp %0d, trigger stamp %0d", feat_arb_record_o.pulse.stamp, stamp_q[0]);

    assert_record_seq :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_here[ch] |-> feat_arb_record_o.pulse.seq == seq_q[0]);

    // The time base is TS(n_t) + 2 o, modulo 2^48
    assert_record_offset_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_here[ch] |->
        feat_arb_record_o.pulse.time_stamp[TIME_W-1:FRAC_W] == ts_q[0] + TS_W'(2 * record_offset))
    else
      $error(
          "record time base %0d, trigger timestamp %0d, offset %0d",
          feat_arb_record_o.pulse.time_stamp[TIME_W-1:FRAC_W],
          ts_q[0],
          record_offset
      );

    // A crossing lies in the rise window, so o runs from -PRE to
    // PEAK_WINDOW - 2, and an early crossing has o = -PRE
    assert_record_offset_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_here[ch] |-> record_offset >= -pre &&
        (record_early ? record_offset == -pre : record_offset <= peak_window - 2))
    else
      $error(
          "record offset %0d, PRE %0d, PEAK_WINDOW %0d, early %0b",
          record_offset,
          pre,
          peak_window,
          record_early
      );

    // The record numbers follow each other within the pulses of a channel
    assert_seq_consecutive :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_i[ch] && count_q > 5'(record_here[ch]) |->
        front_feat_trigger_i.seq == seq_q[0] + SEQ_W'(count_q));
  end

  // ==========================================================================
  // Record timing
  // ==========================================================================
  assert_record_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    feat_arb_record_o.valid == finish_q[FINISH_TO_RECORD-1]);

  assert_record_channel :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    feat_arb_record_o.valid |-> feat_arb_record_o.pulse.channel[0] == finish_odd_q[FINISH_TO_RECORD-1]);

  assert_record_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) feat_arb_record_o.valid |-> !$isunknown(
      feat_arb_record_o.pulse
  ));

  assert_record_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(feat_arb_record_o.valid));

  // ==========================================================================
  // CFD lane
  // ==========================================================================
  assert_fraction_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    since_reset_q > 5'(CFD_LATENCY) && time_feat_cfd_i.valid |->
      $past(
      feat_time_cfd_o.valid, CFD_LATENCY
  ) && time_feat_cfd_i.odd == $past(
      feat_time_cfd_o.odd, CFD_LATENCY
  ));

  assert_request_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) feat_time_cfd_o.valid |-> !$isunknown(
      feat_time_cfd_o
  ));

  /* verilator lint_on SYNCASYNCNET */

  logic unused_inputs;
  assign unused_inputs = ^{wbuf_feat_readback_i, front_feat_trigger_i, front_feat_gate_end_i.pileup,
                           time_feat_cfd_i.fraction,
                           token_valid_i[STAGES-1], token_odd_i[STAGES-1]};

endmodule

bind cm_feat cm_feat_checker #(
    .CONTEXT_DEPTH(CONTEXT_DEPTH),
    .PILEUP_DEPTH (PILEUP_DEPTH),
    .STAGES       (TOKEN_STAGES)
) u_cm_feat_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .front_feat_trigger_i(front_feat_trigger_i),
    .front_feat_gate_end_i(front_feat_gate_end_i),
    .wbuf_feat_readback_i(wbuf_feat_readback_i),
    .regs_feat_channel_i(regs_feat_channel_i),
    .feat_time_cfd_o(feat_time_cfd_o),
    .time_feat_cfd_i(time_feat_cfd_i),
    .feat_arb_record_o(feat_arb_record_o),
    .context_count_i({8'(context_count[1]), 8'(context_count[0])}),
    .pileup_count_i({8'(pileup_count[1]), 8'(pileup_count[0])}),
    .active_i(active_q),
    .push_i({g_channel[1].trigger_push, g_channel[0].trigger_push}),
    .live_i({g_channel[1].live, g_channel[0].live}),
    .gate_match_i({
      context_count[1] != '0 && readback_q.index[START_W-1:0] == head[1].gate_start,
      context_count[0] != '0 && readback_q.index[START_W-1:0] == head[0].gate_start
    }),
    .start_i(start),
    .in_gate_i(in_gate),
    .stage2_valid_i(stage2_valid),
    .stage2_odd_i(stage2_odd),
    .mult_start_i({g_channel[1].mult_start, g_channel[0].mult_start}),
    .mult_busy_i(mult_busy_q),
    .finish_i(finish),
    .finish_odd_i(finish_odd),
    .token_i(token_q)
);
