// ============================================================================
// cm_regs_channel.sv : configuration and counters of one channel
// ============================================================================

module cm_regs_channel
  import cm_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic         [            3:0] offset_i,
    input  logic                           commit_i,
    input  logic         [ APB_DATA_W-1:0] wdata_i,
    input  logic                           bank_i,
    input  logic         [DEAD_TIME_W-1:0] dead_time_eff_i,
    input  logic                           trigger_i,
    input  logic                           loss_i,
    input  logic                           overrun_i,
    input  logic                           underrun_i,
    output channel_cfg_t                   cfg_o,
    output logic                           gate_ok_o,
    output logic         [ APB_DATA_W-1:0] rdata_o,
    output logic                           read_only_o,
    output logic                           idle_only_o,
    output logic                           page_o,
    output logic                           range_error_o,
    output logic                           calc_start_o
);

  // ==========================================================================
  // Register offsets, in words
  // ==========================================================================
  typedef enum logic [3:0] {
    CH_CTRL            = 4'd0,
    CH_SAT             = 4'd1,
    CH_TRIGGER         = 4'd2,
    CH_PILEUP          = 4'd3,
    CH_DEAD_TIME       = 4'd4,
    CH_DEAD_TIME_EFF   = 4'd5,
    CH_GATE0           = 4'd6,
    CH_GATE1           = 4'd7,
    CH_ENERGY          = 4'd8,
    CH_ENERGY_OFFSET   = 4'd9,
    CH_SCORE_THRESHOLD = 4'd10,
    CH_SINKS           = 4'd11,
    CH_TRIGGERS        = 4'd12,
    CH_LOSSES          = 4'd13,
    CH_OVERRUNS        = 4'd14,
    CH_UNDERRUNS       = 4'd15
  } channel_reg_e;

  channel_reg_e offset;
  assign offset = channel_reg_e'(offset_i);

  // ==========================================================================
  // Reset values
  // ==========================================================================
  localparam channel_cfg_t CFG_RESET = '{
      enable: 1'b0,
      polarity: 1'b0,
      baseline_shift: 4'd4,
      deriv_lag: 4'd2,
      sat_low: SAMPLE_W'(0),
      sat_high: SAMPLE_W'(16383),
      trig_threshold: SAMPLE_W'(100),
      rearm_threshold: SAMPLE_W'(50),
      pileup_threshold: SAMPLE_W'(100),
      dead_time: DEAD_TIME_W'(0),
      rearm_timeout: REARM_TIMEOUT_W'(1024),
      pre_trigger: 5'd8,
      short_len: GATE_W'(16),
      long_len: GATE_W'(64),
      tail1_start: GATE_W'(16),
      tail2_start: GATE_W'(24),
      peak_window: 5'd8,
      sum_shift: 3'd0,
      cfd_fraction: 8'd128,
      energy_gain: GAIN_RESET,
      energy_shift: 5'd8,
      energy_offset: 16'sd0,
      score_threshold: '0,
      sink_table: SINK_TABLE_W'(12'h249),
      capture_len: CAPTURE_LEN_W'(63)
  };

  // ==========================================================================
  // Configuration
  // ==========================================================================
  channel_cfg_t cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= CFG_RESET;
    end else if (commit_i) begin
      unique case (offset)
        CH_CTRL: begin
          cfg_q.enable         <= wdata_i[0];
          cfg_q.polarity       <= wdata_i[1];
          cfg_q.baseline_shift <= wdata_i[7:4];
          cfg_q.deriv_lag      <= wdata_i[11:8];
        end
        CH_SAT: begin
          cfg_q.sat_low  <= wdata_i[13:0];
          cfg_q.sat_high <= wdata_i[29:16];
        end
        CH_TRIGGER: begin
          cfg_q.trig_threshold  <= wdata_i[13:0];
          cfg_q.rearm_threshold <= wdata_i[29:16];
        end
        CH_PILEUP:          cfg_q.pileup_threshold <= wdata_i[13:0];
        CH_DEAD_TIME: begin
          cfg_q.dead_time     <= wdata_i[11:0];
          cfg_q.rearm_timeout <= wdata_i[27:16];
        end
        CH_GATE0: begin
          cfg_q.pre_trigger <= wdata_i[4:0];
          cfg_q.short_len   <= wdata_i[15:8];
          cfg_q.long_len    <= wdata_i[23:16];
          cfg_q.peak_window <= wdata_i[28:24];
        end
        CH_GATE1: begin
          cfg_q.tail1_start  <= wdata_i[7:0];
          cfg_q.tail2_start  <= wdata_i[15:8];
          cfg_q.sum_shift    <= wdata_i[18:16];
          cfg_q.cfd_fraction <= wdata_i[31:24];
        end
        CH_ENERGY: begin
          cfg_q.energy_gain  <= wdata_i[15:0];
          cfg_q.energy_shift <= wdata_i[20:16];
        end
        CH_ENERGY_OFFSET:   cfg_q.energy_offset <= wdata_i[15:0];
        CH_SCORE_THRESHOLD: cfg_q.score_threshold[bank_i] <= wdata_i[SCORE_W-1:0];
        CH_SINKS: begin
          cfg_q.sink_table  <= wdata_i[11:0];
          cfg_q.capture_len <= wdata_i[23:16];
        end
        default: ;
      endcase
    end
  end

  assign cfg_o = cfg_q;

  // Gate rules for a run start, registered to keep them off the APB path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_ok_o <= 1'b1;
    end else begin
      gate_ok_o <= (GATE_W'(cfg_q.pre_trigger) + GATE_W'(cfg_q.peak_window) <= cfg_q.long_len) &&
                   (cfg_q.short_len <= cfg_q.long_len) && (cfg_q.tail1_start < cfg_q.long_len) &&
                   (cfg_q.tail2_start < cfg_q.long_len);
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  logic [COUNTER_W-1:0] triggers;
  logic [COUNTER_W-1:0] losses;
  logic [COUNTER_W-1:0] overruns;
  logic [COUNTER_W-1:0] underruns;

  cm_regs_counter #(
      .WIDTH(COUNTER_W)
  ) u_triggers (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(commit_i && (offset == CH_TRIGGERS)),
      .count_i(trigger_i),
      .value_o(triggers)
  );

  cm_regs_counter #(
      .WIDTH(COUNTER_W)
  ) u_losses (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(commit_i && (offset == CH_LOSSES)),
      .count_i(loss_i),
      .value_o(losses)
  );

  cm_regs_counter #(
      .WIDTH(COUNTER_W)
  ) u_overruns (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(commit_i && (offset == CH_OVERRUNS)),
      .count_i(overrun_i),
      .value_o(overruns)
  );

  cm_regs_counter #(
      .WIDTH(COUNTER_W)
  ) u_underruns (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(commit_i && (offset == CH_UNDERRUNS)),
      .count_i(underrun_i),
      .value_o(underruns)
  );

  // ==========================================================================
  // Read back
  // ==========================================================================
  always_comb begin
    rdata_o = '0;
    unique case (offset)
      CH_CTRL: begin
        rdata_o[0]    = cfg_q.enable;
        rdata_o[1]    = cfg_q.polarity;
        rdata_o[7:4]  = cfg_q.baseline_shift;
        rdata_o[11:8] = cfg_q.deriv_lag;
      end
      CH_SAT: begin
        rdata_o[13:0]  = cfg_q.sat_low;
        rdata_o[29:16] = cfg_q.sat_high;
      end
      CH_TRIGGER: begin
        rdata_o[13:0]  = cfg_q.trig_threshold;
        rdata_o[29:16] = cfg_q.rearm_threshold;
      end
      CH_PILEUP:          rdata_o[13:0] = cfg_q.pileup_threshold;
      CH_DEAD_TIME: begin
        rdata_o[11:0]  = cfg_q.dead_time;
        rdata_o[27:16] = cfg_q.rearm_timeout;
      end
      CH_DEAD_TIME_EFF:   rdata_o[11:0] = dead_time_eff_i;
      CH_GATE0: begin
        rdata_o[4:0]   = cfg_q.pre_trigger;
        rdata_o[15:8]  = cfg_q.short_len;
        rdata_o[23:16] = cfg_q.long_len;
        rdata_o[28:24] = cfg_q.peak_window;
      end
      CH_GATE1: begin
        rdata_o[7:0]   = cfg_q.tail1_start;
        rdata_o[15:8]  = cfg_q.tail2_start;
        rdata_o[18:16] = cfg_q.sum_shift;
        rdata_o[31:24] = cfg_q.cfd_fraction;
      end
      CH_ENERGY: begin
        rdata_o[15:0]  = cfg_q.energy_gain;
        rdata_o[20:16] = cfg_q.energy_shift;
      end
      CH_ENERGY_OFFSET:   rdata_o[15:0] = cfg_q.energy_offset;
      CH_SCORE_THRESHOLD: rdata_o[SCORE_W-1:0] = cfg_q.score_threshold[bank_i];
      CH_SINKS: begin
        rdata_o[11:0]  = cfg_q.sink_table;
        rdata_o[23:16] = cfg_q.capture_len;
      end
      CH_TRIGGERS:        rdata_o = triggers;
      CH_LOSSES:          rdata_o = losses;
      CH_OVERRUNS:        rdata_o = overruns;
      CH_UNDERRUNS:       rdata_o = underruns;
      default:            ;
    endcase
  end

  // ==========================================================================
  // Write checks
  // ==========================================================================
  // Checked on the merged word, so a partial write is judged with the bytes
  // it keeps
  assign read_only_o = (offset == CH_DEAD_TIME_EFF);
  assign page_o      = (offset == CH_SCORE_THRESHOLD);
  assign idle_only_o = (offset < CH_SCORE_THRESHOLD) && !read_only_o;

  always_comb begin
    range_error_o = 1'b0;
    unique case (offset)
      CH_CTRL: range_error_o = (wdata_i[11:8] == 4'd0) || (wdata_i[11:8] > 4'd8);
      CH_TRIGGER: range_error_o = (wdata_i[29:16] == '0) || (wdata_i[29:16] > wdata_i[13:0]);
      CH_GATE0:
      range_error_o = (wdata_i[4:0] > 5'd16) || (wdata_i[15:8] == '0) ||
                      (wdata_i[23:16] == '0) || (wdata_i[28:24] == '0) || (wdata_i[28:24] > 5'd16);
      CH_GATE1: range_error_o = (wdata_i[31:24] == '0);
      default: ;
    endcase
  end

  assign calc_start_o = commit_i && ((offset == CH_CTRL) || (offset == CH_DEAD_TIME) ||
                                     (offset == CH_GATE0));

endmodule
