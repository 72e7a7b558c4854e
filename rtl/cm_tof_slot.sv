// ============================================================================
// cm_tof_slot.sv : one time-of-flight slot, pairing to bins
// ============================================================================

module cm_tof_slot
  import cm_pkg::*;
#(
    parameter int unsigned SELECT_CHAN = 1 << CHANNEL_W
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  tof_slot_cfg_t                               cfg_i,
    input  logic          [SELECT_CHAN-1:0]             strobe_i,
    input  class_e        [SELECT_CHAN-1:0]             class_i,
    input  logic          [SELECT_CHAN-1:0][FINE_W-1:0] fine_i,
    input  logic          [    STAMP_W-1:0]             cycle_i,
    input  logic          [    STAMP_W-1:0]             expire_cycle_i,
    input  logic                                        fresh_i,
    input  logic                                        clear_i,
    input  logic                                        read_i,
    input  logic          [  TOF_BIN_W-1:0]             read_bin_i,
    output logic                                        read_taken_o,
    output logic                                        rdata_valid_o,
    output logic          [TOF_VALUE_W-1:0]             rdata_o,
    output logic                                        saturate_o,
    output logic                                        busy_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned FRACTION_W = TOF_TIME_W - STAMP_W;

  typedef logic [TOF_TIME_W-1:0] time_t;
  typedef logic signed [FINE_W-1:0] fine_t;

  typedef struct packed {
    logic [STAMP_W-1:0] cycle;
    fine_t              fine;
  } event_t;

  if (FRACTION_W != 3) begin : gen_time_error
    $error("cm_tof_slot: a %0d-bit time does not hold 8 r for a %0d-bit r", TOF_TIME_W, STAMP_W);
  end

  // ==========================================================================
  // Select stage
  // ==========================================================================
  logic  start_strobe;
  logic  stop_strobe;
  logic  start_q;
  logic  stop_q;
  fine_t start_fine_q;
  fine_t stop_fine_q;

  assign start_strobe = cfg_i.enable && strobe_i[cfg_i.start_channel] &&
                        cfg_i.start_classes[class_i[cfg_i.start_channel]];
  assign stop_strobe  = cfg_i.enable && strobe_i[cfg_i.stop_channel] &&
                        cfg_i.stop_classes[class_i[cfg_i.stop_channel]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
      stop_q  <= 1'b0;
    end else begin
      start_q <= start_strobe;
      stop_q  <= stop_strobe;
    end
  end

  always_ff @(posedge clk_i) begin
    start_fine_q <= fine_i[cfg_i.start_channel];
    stop_fine_q  <= fine_i[cfg_i.stop_channel];
  end

  // ==========================================================================
  // Stored events
  // ==========================================================================
  // The last event of a role is the one of this edge if there is one. The
  // same select feeds the pair and the store, so the store needs no enable.
  logic   last_start_valid_q;
  logic   last_stop_valid_q;
  event_t last_start_q;
  event_t last_stop_q;
  logic   start_expired;
  logic   stop_expired;
  logic   start_kept;
  logic   stop_kept;
  event_t start_event;
  event_t stop_event;

  assign start_expired = last_start_q.cycle == expire_cycle_i;
  assign stop_expired  = last_stop_q.cycle == expire_cycle_i;
  assign start_kept    = last_start_valid_q && !start_expired && !fresh_i;
  assign stop_kept     = last_stop_valid_q && !stop_expired && !fresh_i;
  assign start_event   = start_q ? '{cycle: cycle_i, fine: start_fine_q} : last_start_q;
  assign stop_event    = stop_q ? '{cycle: cycle_i, fine: stop_fine_q} : last_stop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_start_valid_q <= 1'b0;
      last_stop_valid_q  <= 1'b0;
    end else begin
      last_start_valid_q <= start_q || start_kept;
      last_stop_valid_q  <= stop_q || stop_kept;
    end
  end

  always_ff @(posedge clk_i) begin
    last_start_q <= start_event;
    last_stop_q  <= stop_event;
  end

  // ==========================================================================
  // Pair stage
  // ==========================================================================
  // T - T0 is formed modulo 2^16. Both events are younger than the drop age,
  // so the true offset lies within +-33,767 units, and a negative one still
  // reads as 2^14 or more, outside every window.
  logic                  pair;
  logic  [  STAMP_W-1:0] cycle_span;
  time_t                 offset;
  time_t                 outside;
  logic  [TOF_BIN_W-1:0] bin;
  logic                  in_window;
  logic                  update_q;
  logic  [TOF_BIN_W-1:0] bin_q;

  assign pair = (start_q && (stop_q || stop_kept)) || (stop_q && start_kept);
  assign cycle_span = stop_event.cycle - start_event.cycle;
  assign offset     = {cycle_span, FRACTION_W'(0)} + time_t'(stop_event.fine) -
                      time_t'(start_event.fine) - time_t'(cfg_i.window_start);
  assign outside = time_t'('1) << (TOF_BIN_W + int'(cfg_i.width_shift));
  assign bin = TOF_BIN_W'(offset >> cfg_i.width_shift);
  assign in_window = (offset & outside) == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q <= 1'b0;
    end else begin
      update_q <= pair && in_window;
    end
  end

  always_ff @(posedge clk_i) begin
    bin_q <= bin;
  end

  // ==========================================================================
  // Bins
  // ==========================================================================
  logic clearing;

  cm_bin_array #(
      .BINS    (TOF_BINS),
      .VALUE_W (TOF_VALUE_W),
      .ADDEND_W(1)
  ) u_bins (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .clearing_o   (clearing),
      .update_i     (update_q),
      .bin_i        (bin_q),
      .addend_i     (1'b1),
      .read_i       (read_i),
      .read_bin_i   (read_bin_i),
      .read_taken_o (read_taken_o),
      .rdata_valid_o(rdata_valid_o),
      .rdata_o      (rdata_o),
      .saturate_o   (saturate_o),
      .busy_o       (busy_o)
  );

  // The unit state alone times the sweep, and the checker holds the array
  // to it
  logic unused_clearing;
  assign unused_clearing = clearing;

endmodule
