// ============================================================================
// cm_regs_bank.sv : model bank registers, swap compare and drain
// ============================================================================

module cm_regs_bank
  import cm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Global register access, offset in words
    input  logic [           5:0] offset_i,
    input  logic                  commit_i,
    input  logic [APB_DATA_W-1:0] wdata_i,
    output logic                  hit_o,
    output logic [APB_DATA_W-1:0] rdata_o,
    output logic                  read_only_o,
    output logic                  idle_only_o,
    output logic                  range_error_o,
    output logic                  refuse_o,
    output logic                  calc_start_o,

    // Block state
    input logic                 idle_i,
    input logic [LATENCY_W-1:0] latency_i,
    input logic [     TS_W-1:0] ts_i,
    input logic [  STAMP_W-1:0] cycle_i,

    // Banks
    output logic                                               select_o,
    output logic         [TREE_COUNT_W-1:0]                    tree_max_o,
    output logic         [   NUM_BANKS-1:0][ TREE_COUNT_W-1:0] tree_count_o,
    output base_scores_t [   NUM_BANKS-1:0]                    base_score_o,
    output logic         [   NUM_BANKS-1:0][MODEL_CLASS_W-1:0] class_last_o,
    output class_map_t   [   NUM_BANKS-1:0]                    class_map_o,
    output bank_state_t                                        bank_o,
    output logic                                               page_write_ok_o,
    output logic                                               window_read_ok_o,
    output logic                                               drained_o
);

  // ==========================================================================
  // Register offsets, in words
  // ==========================================================================
  typedef enum logic [5:0] {
    B_MODEL        = 6'd6,
    B_BASE_SCORE   = 6'd7,
    B_TREE_MAX     = 6'd25,
    B_BANK_SEL     = 6'd26,
    B_SWAP_CTRL    = 6'd27,
    B_SWAP_LO      = 6'd28,
    B_SWAP_HI      = 6'd29,
    B_BANK_STATUS  = 6'd30,
    B_CLASSES      = 6'd31,
    B_BASE_SCORE_1 = 6'd32,
    B_BASE_SCORE_2 = 6'd33,
    B_BASE_SCORE_3 = 6'd34
  } bank_reg_e;

  typedef enum logic [1:0] {
    STATE_STANDBY  = 2'd0,
    STATE_ACTIVE   = 2'd1,
    STATE_DRAINING = 2'd2
  } bank_code_e;

  localparam int unsigned HALF_W = TS_W / 2;

  // CLASSES fields
  localparam int unsigned CLASS_COUNT_W = MODEL_CLASS_W + 1;
  localparam int unsigned CLASS_MAP_LSB = 8;

  bank_reg_e offset;
  assign offset = bank_reg_e'(offset_i);

  always_comb begin
    unique case (offset)
      B_MODEL, B_BASE_SCORE, B_TREE_MAX, B_BANK_SEL, B_SWAP_CTRL, B_SWAP_LO, B_SWAP_HI,
      B_BANK_STATUS, B_CLASSES, B_BASE_SCORE_1, B_BASE_SCORE_2, B_BASE_SCORE_3:
      hit_o = 1'b1;
      default: hit_o = 1'b0;
    endcase
  end

  // ==========================================================================
  // Bank state
  // ==========================================================================
  logic                 active_q;
  logic                 draining_q;
  logic [  STAMP_W-1:0] swap_stamp_q;
  logic [LATENCY_W-1:0] drain_left_q;
  logic                 arm_q;
  logic                 fire;
  logic                 drain_end;
  logic                 arm_read;
  logic [NUM_BANKS-1:0] standby;

  assign standby[0] = active_q && !draining_q;
  assign standby[1] = !active_q && !draining_q;

  assign bank_o = '{active: active_q, draining: draining_q, swap_stamp: swap_stamp_q};

  // ==========================================================================
  // Registers
  // ==========================================================================
  logic                                               select_q;
  logic         [TREE_COUNT_W-1:0]                    tree_max_q;
  logic         [   NUM_BANKS-1:0][ TREE_COUNT_W-1:0] tree_count_q;
  base_scores_t [   NUM_BANKS-1:0]                    base_score_q;
  logic         [   NUM_BANKS-1:0][CLASS_COUNT_W-1:0] class_count_q;
  class_map_t   [   NUM_BANKS-1:0]                    class_map_q;
  logic         [        TS_W-1:0]                    swap_time_q;
  logic                                               arm_request;
  logic                                               arm_set;
  logic                                               disarm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q      <= 1'b0;
      tree_max_q    <= TREE_COUNT_W'(1);
      tree_count_q  <= {NUM_BANKS{TREE_COUNT_W'(1)}};
      base_score_q  <= '0;
      class_count_q <= {NUM_BANKS{CLASS_COUNT_W'(1)}};
      class_map_q   <= {NUM_BANKS{CLASS_MAP_RESET}};
      swap_time_q   <= '0;
    end else if (commit_i) begin
      unique case (offset)
        B_MODEL:        tree_count_q[select_q] <= wdata_i[TREE_COUNT_W-1:0];
        B_BASE_SCORE:   base_score_q[select_q][0] <= wdata_i[BASE_SCORE_W-1:0];
        B_BASE_SCORE_1: base_score_q[select_q][1] <= wdata_i[BASE_SCORE_W-1:0];
        B_BASE_SCORE_2: base_score_q[select_q][2] <= wdata_i[BASE_SCORE_W-1:0];
        B_BASE_SCORE_3: base_score_q[select_q][3] <= wdata_i[BASE_SCORE_W-1:0];
        B_CLASSES: begin
          class_count_q[select_q] <= wdata_i[CLASS_COUNT_W-1:0];
          class_map_q[select_q]   <= class_map_t'(wdata_i[CLASS_MAP_LSB+:$bits(class_map_t)]);
        end
        B_TREE_MAX:     tree_max_q <= wdata_i[TREE_COUNT_W-1:0];
        B_BANK_SEL:     select_q <= wdata_i[0];
        B_SWAP_LO:      swap_time_q[31:0] <= wdata_i;
        B_SWAP_HI:      swap_time_q[TS_W-1:32] <= wdata_i[TS_W-33:0];
        default:        ;
      endcase
    end
  end

  // An ARM = 1 write accepted while ARM reads 1 may complete just after the
  // swap, when the other bank is draining, so it arms only from a clear ARM
  assign arm_request = commit_i && (offset == B_SWAP_CTRL) && wdata_i[0];
  assign arm_set     = arm_request && !arm_read && standby[!active_q];

  // A disarm completing at edge x clears ARM at x + 1, so x + 1 is still
  // compared
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disarm_q <= 1'b0;
    end else begin
      disarm_q <= commit_i && (offset == B_SWAP_CTRL) && !wdata_i[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_q <= 1'b0;
    end else if (arm_set) begin
      arm_q <= 1'b1;
    end else if (fire || disarm_q) begin
      arm_q <= 1'b0;
    end
  end

  assign select_o     = select_q;
  assign tree_max_o   = tree_max_q;
  assign tree_count_o = tree_count_q;
  assign base_score_o = base_score_q;
  assign class_map_o  = class_map_q;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_class_last
    assign class_last_o[b] = MODEL_CLASS_W'(class_count_q[b] - CLASS_COUNT_W'(1));
  end

  // ==========================================================================
  // Swap compare
  // ==========================================================================
  // The sign of (TS(e) - S) mod 2^48 is split at bit 24. Stage 1 forms the
  // low borrow and the high sign for both borrow values, stage 2 picks one.
  // Each half is split again at bit 12, its upper part formed for both
  // borrows of its lower part, because the timestamp reaches this stage late
  // and a 24-bit chain behind it left too little of the cycle.
  localparam int unsigned PART_W = HALF_W / 2;

  typedef logic [PART_W-1:0] part_t;

  part_t ts_low_lower;
  part_t ts_low_upper;
  part_t ts_high_lower;
  part_t ts_high_upper;
  part_t swap_low_lower;
  part_t swap_low_upper;
  part_t swap_high_lower;
  part_t swap_high_upper;

  logic [PART_W:0] low_lower_difference;
  logic [PART_W:0] low_upper_difference;
  logic [PART_W:0] low_upper_difference_borrow;
  logic [PART_W:0] high_lower_difference;
  logic [PART_W:0] high_lower_difference_borrow;
  part_t           high_upper_difference;
  part_t           high_upper_difference_borrow;

  logic low_borrow;
  logic high_lower_borrow;
  logic high_lower_borrow_in;
  logic high_sign;
  logic high_sign_borrow;

  logic compare_armed_q;
  logic borrow_q;
  logic sign_q;
  logic sign_borrow_q;
  logic sign;
  logic match_q;

  assign {ts_high_upper, ts_high_lower, ts_low_upper, ts_low_lower} = ts_i;
  assign {swap_high_upper, swap_high_lower, swap_low_upper, swap_low_lower} = swap_time_q;

  // Borrow of the low half
  assign low_lower_difference        = {1'b0, ts_low_lower} - {1'b0, swap_low_lower};
  assign low_upper_difference        = {1'b0, ts_low_upper} - {1'b0, swap_low_upper};
  assign low_upper_difference_borrow = {1'b0, ts_low_upper} - {1'b0, swap_low_upper} - 1'b1;
  assign low_borrow = low_lower_difference[PART_W] ? low_upper_difference_borrow[PART_W] :
                                                     low_upper_difference[PART_W];

  // Sign of the high half, without and with the low half's borrow
  assign high_lower_difference        = {1'b0, ts_high_lower} - {1'b0, swap_high_lower};
  assign high_lower_difference_borrow = {1'b0, ts_high_lower} - {1'b0, swap_high_lower} - 1'b1;
  assign high_upper_difference        = ts_high_upper - swap_high_upper;
  assign high_upper_difference_borrow = ts_high_upper - swap_high_upper - 1'b1;
  assign high_lower_borrow            = high_lower_difference[PART_W];
  assign high_lower_borrow_in         = high_lower_difference_borrow[PART_W];
  assign high_sign = high_lower_borrow ? high_upper_difference_borrow[PART_W-1] :
                                         high_upper_difference[PART_W-1];
  assign high_sign_borrow = high_lower_borrow_in ? high_upper_difference_borrow[PART_W-1] :
                                                   high_upper_difference[PART_W-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_armed_q <= 1'b0;
      borrow_q        <= 1'b0;
      sign_q          <= 1'b0;
      sign_borrow_q   <= 1'b0;
    end else begin
      compare_armed_q <= arm_q && !fire;
      borrow_q        <= low_borrow;
      sign_q          <= high_sign;
      sign_borrow_q   <= high_sign_borrow;
    end
  end

  assign sign = borrow_q ? sign_borrow_q : sign_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= 1'b0;
    end else begin
      match_q <= compare_armed_q && !sign && !fire;
    end
  end

  assign fire = match_q;

  // ARM reads 1 until the swap shows, also after a disarm that came too late
  assign arm_read = arm_q || match_q || (compare_armed_q && !sign);

  // ==========================================================================
  // Swap and drain
  // ==========================================================================
  assign drain_end = draining_q && (idle_i || (drain_left_q == LATENCY_W'(1)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      draining_q   <= 1'b0;
      swap_stamp_q <= '0;
      drain_left_q <= '0;
    end else if (fire) begin
      active_q     <= !active_q;
      draining_q   <= 1'b1;
      swap_stamp_q <= cycle_i - STAMP_W'(2);
      drain_left_q <= latency_i;
    end else if (drain_end) begin
      draining_q <= 1'b0;
    end else if (draining_q) begin
      drain_left_q <= drain_left_q - 1'b1;
    end
  end

  assign drained_o = drain_end;

  // ==========================================================================
  // Model page access
  // ==========================================================================
  // A window read meeting the swap edge is refused, so no access reaches a
  // bank after it turns active
  assign page_write_ok_o = idle_i || (standby[select_q] && !arm_read);
  assign window_read_ok_o = idle_i || (standby[select_q] && !fire);

  // ==========================================================================
  // Read back
  // ==========================================================================
  bank_code_e [NUM_BANKS-1:0] code;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_code
    always_comb begin
      if (active_q == 1'(b)) begin
        code[b] = STATE_ACTIVE;
      end else if (draining_q) begin
        code[b] = STATE_DRAINING;
      end else begin
        code[b] = STATE_STANDBY;
      end
    end
  end

  always_comb begin
    rdata_o = '0;
    unique case (offset)
      B_MODEL:        rdata_o[TREE_COUNT_W-1:0] = tree_count_q[select_q];
      B_BASE_SCORE:   rdata_o[BASE_SCORE_W-1:0] = base_score_q[select_q][0];
      B_BASE_SCORE_1: rdata_o[BASE_SCORE_W-1:0] = base_score_q[select_q][1];
      B_BASE_SCORE_2: rdata_o[BASE_SCORE_W-1:0] = base_score_q[select_q][2];
      B_BASE_SCORE_3: rdata_o[BASE_SCORE_W-1:0] = base_score_q[select_q][3];
      B_CLASSES: begin
        rdata_o[CLASS_COUNT_W-1:0]                 = class_count_q[select_q];
        rdata_o[CLASS_MAP_LSB+:$bits(class_map_t)] = class_map_q[select_q];
      end
      B_TREE_MAX:     rdata_o[TREE_COUNT_W-1:0] = tree_max_q;
      B_BANK_SEL:     rdata_o[0] = select_q;
      B_SWAP_CTRL:    rdata_o[0] = arm_read;
      B_SWAP_LO:      rdata_o = swap_time_q[31:0];
      B_SWAP_HI:      rdata_o[TS_W-33:0] = swap_time_q[TS_W-1:32];
      B_BANK_STATUS: begin
        rdata_o[0]   = active_q;
        rdata_o[5:4] = code[0];
        rdata_o[7:6] = code[1];
      end
      default:        ;
    endcase
  end

  // ==========================================================================
  // Write checks
  // ==========================================================================
  logic [TREE_COUNT_W-1:0] count;
  logic                    count_in_range;

  assign count          = wdata_i[TREE_COUNT_W-1:0];
  assign count_in_range = (count != '0) && (count <= TREE_COUNT_W'(MAX_TREES));

  // Class count 1 to 4, and no model class mapped to saturated
  logic       [CLASS_COUNT_W-1:0] class_count;
  class_map_t                     class_map;
  logic                           class_map_ok;
  logic                           classes_ok;

  assign class_count = wdata_i[CLASS_COUNT_W-1:0];
  assign class_map   = class_map_t'(wdata_i[CLASS_MAP_LSB+:$bits(class_map_t)]);

  always_comb begin
    class_map_ok = 1'b1;
    for (int k = 0; k < MODEL_CLASSES; k++) begin
      if (class_map[k] == CLASS_SATURATED) begin
        class_map_ok = 1'b0;
      end
    end
  end

  assign classes_ok = (class_count != '0) && (class_count <= CLASS_COUNT_W'(MODEL_CLASSES)) &&
                      class_map_ok;

  always_comb begin
    read_only_o   = 1'b0;
    idle_only_o   = 1'b0;
    range_error_o = 1'b0;
    refuse_o      = 1'b0;
    unique case (offset)
      B_MODEL: begin
        range_error_o = !count_in_range;
        refuse_o      = !page_write_ok_o || (count_in_range && (count > tree_max_q));
      end
      B_BASE_SCORE, B_BASE_SCORE_1, B_BASE_SCORE_2, B_BASE_SCORE_3: begin
        refuse_o = !page_write_ok_o;
      end
      B_CLASSES:            refuse_o = !page_write_ok_o || !classes_ok;
      B_TREE_MAX: begin
        idle_only_o   = 1'b1;
        range_error_o = !count_in_range;
        refuse_o      = count_in_range && ((count < tree_count_q[0]) || (count < tree_count_q[1]));
      end
      B_SWAP_CTRL:          refuse_o = wdata_i[0] && !standby[!active_q];
      B_SWAP_LO, B_SWAP_HI: refuse_o = arm_read;
      B_BANK_STATUS:        read_only_o = 1'b1;
      default:              ;
    endcase
  end

  assign calc_start_o = commit_i && (offset == B_TREE_MAX);

endmodule
