// ============================================================================
// cm_regs_tof.sv : time-of-flight registers and commands
// ============================================================================

module cm_regs_tof
  import cm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Time-of-flight register access, offset in words from 0x0300
    input  logic [           5:0] offset_i,
    input  logic                  commit_i,
    input  logic [APB_DATA_W-1:0] wdata_i,
    output logic                  hit_o,
    output logic [APB_DATA_W-1:0] rdata_o,
    output logic                  read_only_o,
    output logic                  refuse_o,

    // Accepted write of CTRL.RUN = 1 while RUN is clear, at its completion edge
    input logic run_start_i,

    // Time-of-flight unit
    input  tof_status_t  status_i,
    output tof_cfg_t     cfg_o,
    output tof_command_t command_o
);

  // ==========================================================================
  // Register offsets, in words
  // ==========================================================================
  typedef enum logic [5:0] {
    T_CTRL   = 6'd0,
    T_STATUS = 6'd1
  } tof_reg_e;

  // TOF_SLOT s at word SLOT_FIRST + 2 s, TOF_WINDOW s in the word after it
  localparam logic [5:0] SLOT_FIRST = 6'd8;
  localparam logic [5:0] SLOT_END = SLOT_FIRST + 6'(2 * TOF_SLOTS);
  localparam int unsigned SLOT_OFFSET_W = TOF_SLOT_W + 1;

  // Field positions
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_CLEAR = 1;
  localparam int unsigned STOP_LSB = 4;
  localparam int unsigned START_CLASSES_LSB = 8;
  localparam int unsigned STOP_CLASSES_LSB = 12;
  localparam int unsigned SLOT_ENABLE = 16;
  localparam int unsigned SHIFT_LSB = 16;
  localparam int unsigned STATUS_SATURATED = 8;

  // Window ends, with room for T0 + 128 x 2^W at every T0
  localparam int unsigned RANGE_W = TOF_T0_W + 2;
  localparam int REACH = TOF_REACH;
  localparam logic signed [RANGE_W-1:0] WINDOW_LOW = RANGE_W'(-REACH);
  localparam logic signed [RANGE_W-1:0] WINDOW_HIGH = RANGE_W'(REACH);

  tof_reg_e                     offset;
  logic                         in_slots;
  logic     [SLOT_OFFSET_W-1:0] slot_offset;
  logic     [   TOF_SLOT_W-1:0] slot;
  logic                         window_select;

  assign offset        = tof_reg_e'(offset_i);
  assign in_slots      = (offset_i >= SLOT_FIRST) && (offset_i < SLOT_END);
  assign slot_offset   = SLOT_OFFSET_W'(offset_i - SLOT_FIRST);
  assign slot          = slot_offset[1+:TOF_SLOT_W];
  assign window_select = slot_offset[0];

  assign hit_o         = (offset == T_CTRL) || (offset == T_STATUS) || in_slots;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  logic                          enable_q;
  logic                          ctrl_commit;
  logic          [TOF_SLOTS-1:0] slot_write;
  logic          [TOF_SLOTS-1:0] window_write;
  tof_slot_cfg_t [TOF_SLOTS-1:0] slot_cfg;

  assign ctrl_commit = commit_i && (offset == T_CTRL);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else if (ctrl_commit) begin
      enable_q <= wdata_i[CTRL_ENABLE];
    end
  end

  // Slot s resets to start channel 2s and stop channel 2s + 1, disabled
  for (genvar s = 0; s < TOF_SLOTS; s++) begin : g_slot
    tof_slot_cfg_t slot_q;

    assign slot_write[s]   = commit_i && in_slots && (slot == TOF_SLOT_W'(s)) && !window_select;
    assign window_write[s] = commit_i && in_slots && (slot == TOF_SLOT_W'(s)) && window_select;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_q <= '{
            enable: 1'b0,
            start_channel: CHANNEL_W'(2 * s),
            stop_channel: CHANNEL_W'(2 * s + 1),
            start_classes: TOF_START_CLASSES_RESET,
            stop_classes: TOF_STOP_CLASSES_RESET,
            window_start: '0,
            width_shift: '0
        };
      end else if (slot_write[s]) begin
        slot_q.enable        <= wdata_i[SLOT_ENABLE];
        slot_q.start_channel <= wdata_i[CHANNEL_W-1:0];
        slot_q.stop_channel  <= wdata_i[STOP_LSB+:CHANNEL_W];
        slot_q.start_classes <= wdata_i[START_CLASSES_LSB+:NUM_CLASSES];
        slot_q.stop_classes  <= wdata_i[STOP_CLASSES_LSB+:NUM_CLASSES];
      end else if (window_write[s]) begin
        slot_q.window_start <= wdata_i[TOF_T0_W-1:0];
        slot_q.width_shift  <= wdata_i[SHIFT_LSB+:TOF_SHIFT_W];
      end
    end

    assign slot_cfg[s] = slot_q;
  end

  assign cfg_o = '{enable: enable_q, slot: slot_cfg};

  // ==========================================================================
  // Commands
  // ==========================================================================
  tof_command_t command_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      command_q <= '0;
    end else begin
      command_q <= '{clear: ctrl_commit && wdata_i[CTRL_CLEAR], run_start: run_start_i};
    end
  end

  assign command_o = command_q;

  // ==========================================================================
  // Read back
  // ==========================================================================
  tof_slot_cfg_t                  slot_read;
  logic          [APB_DATA_W-1:0] slot_word;
  logic          [APB_DATA_W-1:0] window_word;
  logic          [APB_DATA_W-1:0] status_word;

  assign slot_read = slot_cfg[slot];

  always_comb begin
    slot_word = '0;
    slot_word[CHANNEL_W-1:0] = slot_read.start_channel;
    slot_word[STOP_LSB+:CHANNEL_W] = slot_read.stop_channel;
    slot_word[START_CLASSES_LSB+:NUM_CLASSES] = slot_read.start_classes;
    slot_word[STOP_CLASSES_LSB+:NUM_CLASSES] = slot_read.stop_classes;
    slot_word[SLOT_ENABLE] = slot_read.enable;
  end

  always_comb begin
    window_word = '0;
    window_word[TOF_T0_W-1:0] = slot_read.window_start;
    window_word[SHIFT_LSB+:TOF_SHIFT_W] = slot_read.width_shift;
  end

  always_comb begin
    status_word = '0;
    status_word[0] = status_i.busy;
    status_word[1] = status_i.clearing;
    status_word[2] = status_i.pairing;
    status_word[3] = status_i.draining;
    status_word[STATUS_SATURATED] = status_i.saturated;
  end

  always_comb begin
    rdata_o = '0;
    if (in_slots) begin
      rdata_o = window_select ? window_word : slot_word;
    end else if (offset == T_CTRL) begin
      rdata_o[CTRL_ENABLE] = enable_q;
    end else if (offset == T_STATUS) begin
      rdata_o = status_word;
    end
  end

  // ==========================================================================
  // Write checks
  // ==========================================================================
  // The state comes straight from the unit's status port, which shows the
  // state of the edge before. A transfer completing at x is therefore checked
  // against the state of edge x - 2.
  logic                        new_enable;
  logic                        new_clear;
  logic        [CHANNEL_W-1:0] new_start_channel;
  logic        [CHANNEL_W-1:0] new_stop_channel;
  logic signed [  RANGE_W-1:0] new_start;
  logic signed [  RANGE_W-1:0] new_span;
  logic signed [  RANGE_W-1:0] new_end;
  logic                        ctrl_refuse;
  logic                        slot_refuse;
  logic                        window_refuse;

  assign new_enable = wdata_i[CTRL_ENABLE];
  assign new_clear = wdata_i[CTRL_CLEAR];
  assign new_start_channel = wdata_i[CHANNEL_W-1:0];
  assign new_stop_channel = wdata_i[STOP_LSB+:CHANNEL_W];

  assign new_start = RANGE_W'($signed(wdata_i[TOF_T0_W-1:0]));
  assign new_span = $signed(RANGE_W'(TOF_BINS) << wdata_i[SHIFT_LSB+:TOF_SHIFT_W]);
  assign new_end = new_start + new_span;

  assign ctrl_refuse = (new_clear && (status_i.busy || new_enable)) ||
                       (new_enable && (status_i.draining || status_i.clearing));
  assign slot_refuse = status_i.busy || (new_start_channel == new_stop_channel);
  assign window_refuse = status_i.busy || (new_start < WINDOW_LOW) || (new_end > WINDOW_HIGH);

  always_comb begin
    read_only_o = 1'b0;
    refuse_o    = 1'b0;
    if (in_slots) begin
      refuse_o = window_select ? window_refuse : slot_refuse;
    end else if (offset == T_CTRL) begin
      refuse_o = ctrl_refuse;
    end else if (offset == T_STATUS) begin
      read_only_o = 1'b1;
    end
  end

endmodule
