// ============================================================================
// cm_time.sv : cycle counter, timestamp with sync load, CFD lanes
// ============================================================================

module cm_time
  import cm_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         sync_i,
    input  global_cfg_t                  regs_time_global_i,
    output logic         [  STAMP_W-1:0] time_all_cycle_o,
    output logic         [     TS_W-1:0] time_all_ts_o,
    output ts_hist_t                     time_front_ts_o,
    input  cfd_request_t [NUM_PAIRS-1:0] feat_time_cfd_i,
    output cfd_result_t  [NUM_PAIRS-1:0] time_feat_cfd_o
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int unsigned TS_LOW_W = 16;
  localparam int unsigned TS_HIGH_W = TS_W - TS_LOW_W;

  localparam logic [TS_LOW_W-1:0] LOW_LAST = '1;
  localparam logic [TS_LOW_W-1:0] LOW_NEXT_TO_LAST = LOW_LAST - TS_LOW_W'(1);

  // ==========================================================================
  // Cycle counter
  // ==========================================================================
  logic [STAMP_W-1:0] cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + STAMP_W'(1);
    end
  end

  assign time_all_cycle_o = cycle_q;

  // ==========================================================================
  // Sync input
  // ==========================================================================
  // The rising edge is seen two edges after the first synchronizer flop takes
  // it, and the load lands one edge later, which gives TS(e + SYNC_DELAY).
  // The sync value follows the same path so that the value loaded is the one
  // held at edge e.
  logic            sync_level;
  logic            sync_level_q;
  logic            sync_rise;
  logic            load_q;
  logic [TS_W-1:0] value_first_q;
  logic [TS_W-1:0] value_second_q;
  logic [TS_W-1:0] load_value_q;

  cm_sync #(
      .WIDTH(1)
  ) u_sync (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .async_i(sync_i),
      .sync_o (sync_level)
  );

  assign sync_rise = sync_level && !sync_level_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_level_q <= 1'b0;
      load_q       <= 1'b0;
    end else begin
      sync_level_q <= sync_level;
      load_q       <= sync_rise;
    end
  end

  always_ff @(posedge clk_i) begin
    value_first_q  <= regs_time_global_i.sync_value;
    value_second_q <= value_first_q;
    if (sync_rise) begin
      load_value_q <= value_second_q;
    end
  end

  // ==========================================================================
  // Timestamp
  // ==========================================================================
  // The carry into the high part is registered one edge ahead, from the low
  // part reaching its next-to-last value, so no edge has a 48-bit chain.
  logic [ TS_LOW_W-1:0] ts_low_q;
  logic [TS_HIGH_W-1:0] ts_high_q;
  logic                 ts_wrap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ts_low_q  <= '0;
      ts_high_q <= '0;
      ts_wrap_q <= 1'b0;
    end else if (load_q) begin
      ts_low_q  <= load_value_q[TS_LOW_W-1:0];
      ts_high_q <= load_value_q[TS_W-1:TS_LOW_W];
      ts_wrap_q <= (load_value_q[TS_LOW_W-1:0] == LOW_LAST);
    end else begin
      ts_low_q  <= ts_low_q + TS_LOW_W'(1);
      ts_high_q <= ts_high_q + TS_HIGH_W'(ts_wrap_q);
      ts_wrap_q <= (ts_low_q == LOW_NEXT_TO_LAST);
    end
  end

  assign time_all_ts_o = {ts_high_q, ts_low_q};

  // ==========================================================================
  // Timestamp history
  // ==========================================================================
  logic [TS_HIST_DEPTH-1:1][TS_W-1:0] history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else begin
      history_q[1] <= time_all_ts_o;
      for (int unsigned depth = 2; depth < TS_HIST_DEPTH; depth++) begin
        history_q[depth] <= history_q[depth-1];
      end
    end
  end

  assign time_front_ts_o = {history_q, time_all_ts_o};

  // ==========================================================================
  // CFD lanes
  // ==========================================================================
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_lane
    cm_cfd_lane u_lane (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .feat_lane_request_i(feat_time_cfd_i[pair]),
        .lane_feat_result_o (time_feat_cfd_o[pair])
    );
  end

  // ==========================================================================
  // Unused configuration
  // ==========================================================================
  logic unused_global;
  assign unused_global = ^{
    regs_time_global_i.run,
    regs_time_global_i.tree_max,
    regs_time_global_i.tree_count,
    regs_time_global_i.base_score,
    regs_time_global_i.class_last,
    regs_time_global_i.class_map,
    regs_time_global_i.latency
  };

endmodule
