// ============================================================================
// cm_regs.sv : APB4 register block, counters and interrupts
// ============================================================================

module cm_regs
  import cm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic                    pready_o,
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pslverr_o,

    // Configuration
    output global_cfg_t                                          regs_all_global_o,
    output channel_cfg_vec_t                                     regs_all_channel_o,
    output logic             [NUM_CHANNELS-1:0][DEAD_TIME_W-1:0] regs_front_dead_time_o,
    output ring_cfg_t                                            regs_dma_event_ring_o,
    output ring_cfg_t                                            regs_dma_wave_ring_o,
    output logic             [             1:0]                  regs_dma_restart_o,
    output hist_cfg_t                                            regs_hist_cfg_o,
    output logic                                                 regs_hist_clear_o,
    output logic                                                 regs_fab_hist_bank_o,
    output bank_state_t                                          regs_arb_bank_o,

    // Windows
    output hist_read_t                     regs_hist_read_o,
    input  hist_rdata_t                    hist_regs_rdata_i,
    input  logic                           hist_regs_clearing_i,
    input  logic                           hist_regs_drop_i,
    output model_access_t                  regs_tree_model_o,
    input  logic                           tree_regs_model_ready_i,
    input  logic          [APB_DATA_W-1:0] tree_regs_model_rdata_i,
    output msr_read_t                      regs_msr_read_o,
    input  msr_rdata_t                     msr_regs_rdata_i,

    // Multiplicity analyzer
    output msr_cfg_t     regs_msr_cfg_o,
    output msr_command_t regs_msr_command_o,
    input  msr_status_t  msr_regs_status_i,

    // Status and event pulses
    input logic          [     TS_W-1:0] time_regs_ts_i,
    input logic          [  STAMP_W-1:0] time_regs_cycle_i,
    input channel_mask_t                 adc_regs_overrun_i,
    input channel_mask_t                 adc_regs_underrun_i,
    input channel_mask_t                 front_regs_trigger_i,
    input channel_mask_t                 front_regs_loss_i,
    input logic          [NUM_PAIRS-1:0] front_regs_busy_i,
    input logic          [NUM_PAIRS-1:0] feat_regs_busy_i,
    input logic                          arb_regs_busy_i,
    input engine_stat_t                  arb_regs_stat_i,
    input logic                          tree_regs_busy_i,
    input logic                          rel_regs_busy_i,
    input logic                          rel_regs_late_i,
    input logic                          fab_regs_busy_i,
    input logic                          fab_regs_drop_event_i,
    input logic                          fab_regs_drop_wave_i,
    input logic                          fab_regs_drop_hist_i,
    input ring_status_t                  dma_regs_event_status_i,
    input ring_status_t                  dma_regs_wave_status_i,
    input ring_event_t                   dma_regs_event_event_i,
    input ring_event_t                   dma_regs_wave_event_i,
    input logic                          dma_regs_busy_i,

    output logic irq_o
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4350_5344;
  localparam logic [APB_DATA_W-1:0] VERSION_VALUE = 32'h0004_0000;
  localparam int unsigned IRQ_W = 15;
  localparam int unsigned LMIN_W = LATENCY_W + 1;
  localparam int unsigned NUM_RINGS = 2;

  typedef enum logic [5:0] {
    G_ID             = 6'd0,
    G_VERSION        = 6'd1,
    G_CTRL           = 6'd2,
    G_STATUS         = 6'd3,
    G_LATENCY        = 6'd4,
    G_LATENCY_MIN    = 6'd5,
    G_MODEL          = 6'd6,
    G_BASE_SCORE     = 6'd7,
    G_SYNC_LO        = 6'd8,
    G_SYNC_HI        = 6'd9,
    G_TS_LO          = 6'd10,
    G_TS_HI          = 6'd11,
    G_IRQ_STATUS     = 6'd12,
    G_IRQ_ENABLE     = 6'd13,
    G_ENGINE_BUSY    = 6'd14,
    G_ENGINE_CYCLES  = 6'd15,
    G_WAIT_MAX       = 6'd16,
    G_LATE_COUNT     = 6'd17,
    G_FAB_DROP_EVENT = 6'd18,
    G_FAB_DROP_WAVE  = 6'd19,
    G_FAB_DROP_HIST  = 6'd20,
    G_HIST_CTRL      = 6'd21,
    G_HIST_SCORE     = 6'd22,
    G_HIST_ENERGY    = 6'd23,
    G_HIST_DROPS     = 6'd24,
    G_TREE_MAX       = 6'd25,
    G_BANK_SEL       = 6'd26,
    G_SWAP_CTRL      = 6'd27,
    G_SWAP_LO        = 6'd28,
    G_SWAP_HI        = 6'd29,
    G_BANK_STATUS    = 6'd30,
    G_CLASSES        = 6'd31,
    G_BASE_SCORE_1   = 6'd32,
    G_BASE_SCORE_2   = 6'd33,
    G_BASE_SCORE_3   = 6'd34
  } global_reg_e;

  typedef enum int unsigned {
    IRQ_CFG_ERROR       = 0,
    IRQ_OVERRUN         = 1,
    IRQ_UNDERRUN        = 2,
    IRQ_LATE            = 3,
    IRQ_EVENT_WATERMARK = 4,
    IRQ_EVENT_ERROR     = 5,
    IRQ_EVENT_DROP      = 6,
    IRQ_WAVE_WATERMARK  = 7,
    IRQ_WAVE_ERROR      = 8,
    IRQ_WAVE_DROP       = 9,
    IRQ_FAB_DROP        = 10,
    IRQ_HIST_DROP       = 11,
    IRQ_LOSS            = 12,
    IRQ_BANK_DRAINED    = 13,
    IRQ_MSR_DONE        = 14
  } irq_bit_e;

  // ==========================================================================
  // Transfer sequencer
  // ==========================================================================
  logic [APB_ADDR_W-1:0] request_addr;
  logic                  request_write;
  logic [APB_DATA_W-1:0] request_wdata;
  logic [APB_DATA_W-1:0] request_mask;
  logic                  request_full;
  logic                  decode;
  logic                  commit;
  logic                  cfg_error;
  logic [APB_DATA_W-1:0] read_word;
  logic [APB_DATA_W-1:0] current;
  logic                  check_hold;
  logic                  check_error;
  logic                  check_cfg_error;
  logic                  check_model;
  logic                  check_hist;
  logic                  check_msr;
  logic                  bank_select;

  cm_regs_apb u_apb (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .psel_i                 (psel_i),
      .penable_i              (penable_i),
      .pwrite_i               (pwrite_i),
      .paddr_i                (paddr_i),
      .pwdata_i               (pwdata_i),
      .pstrb_i                (pstrb_i),
      .pready_o               (pready_o),
      .prdata_o               (prdata_o),
      .pslverr_o              (pslverr_o),
      .request_addr_o         (request_addr),
      .request_write_o        (request_write),
      .request_wdata_o        (request_wdata),
      .request_mask_o         (request_mask),
      .request_full_o         (request_full),
      .decode_o               (decode),
      .commit_o               (commit),
      .cfg_error_o            (cfg_error),
      .read_word_i            (read_word),
      .current_o              (current),
      .check_hold_i           (check_hold),
      .check_error_i          (check_error),
      .check_cfg_error_i      (check_cfg_error),
      .check_model_i          (check_model),
      .check_hist_i           (check_hist),
      .check_msr_i            (check_msr),
      .model_bank_i           (bank_select),
      .regs_tree_model_o      (regs_tree_model_o),
      .tree_regs_model_ready_i(tree_regs_model_ready_i),
      .tree_regs_model_rdata_i(tree_regs_model_rdata_i),
      .regs_hist_read_o       (regs_hist_read_o),
      .hist_regs_rdata_i      (hist_regs_rdata_i),
      .regs_msr_read_o        (regs_msr_read_o),
      .msr_regs_rdata_i       (msr_regs_rdata_i)
  );

  // APB protection is accepted and ignored
  logic unused_pprot;
  assign unused_pprot = ^pprot_i;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  logic                        aligned;
  logic                        in_global;
  logic                        in_ring;
  logic                        in_channel;
  logic                        in_hist;
  logic                        in_model;
  logic                        in_msr;
  logic                        in_window;
  logic                        global_mapped;
  logic                        ring_mapped;
  logic                        model_mapped;
  logic                        msr_hit;
  logic                        msr_mapped;
  logic                        window_mapped;
  logic                        window_high;
  logic                        mapped;
  global_reg_e                 global_reg;
  logic                        ring_select;
  logic        [          2:0] ring_offset;
  logic        [CHANNEL_W-1:0] channel_select;
  logic        [          3:0] channel_offset;
  logic        [          6:0] model_word;

  assign aligned = (request_addr[1:0] == 2'b00);
  assign in_global = (request_addr[15:8] == 8'h00);
  assign in_ring = (request_addr[15:7] == 9'h002);
  assign in_channel = (request_addr[15:10] == 6'h01);
  assign in_hist = (request_addr[15:14] == 2'b01);
  assign in_model = request_addr[15];
  assign in_msr = (request_addr[15:8] == 8'h02);
  assign in_window = (request_addr[15:11] == 5'b00001);

  assign global_reg = global_reg_e'(request_addr[7:2]);
  assign ring_select = request_addr[6];
  assign ring_offset = request_addr[4:2];
  assign channel_select = request_addr[9:6];
  assign channel_offset = request_addr[5:2];
  assign model_word = request_addr[8:2];
  assign window_high = request_addr[2];

  assign global_mapped = in_global && (request_addr[7:2] <= 6'(G_BASE_SCORE_3));
  assign ring_mapped = in_ring && !request_addr[5];
  assign model_mapped   = in_model && ((model_word < 7'd63) ||
                                       ((model_word >= 7'd64) && (model_word < 7'd96)));
  assign msr_mapped = in_msr && msr_hit;
  assign window_mapped = in_window && (request_addr[3+:MSR_RESULT_W] < MSR_RESULT_W'(MSR_RESULTS));
  assign mapped         = aligned && (global_mapped || ring_mapped || in_channel || in_hist ||
                                      model_mapped || msr_mapped || window_mapped);

  // ==========================================================================
  // Merged write word
  // ==========================================================================
  logic [APB_DATA_W-1:0] merged;
  logic [     IRQ_W-1:0] set_bits;

  assign merged   = (request_wdata & request_mask) | (current & ~request_mask);
  assign set_bits = request_wdata[IRQ_W-1:0] & request_mask[IRQ_W-1:0];

  // ==========================================================================
  // Global registers
  // ==========================================================================
  logic                      global_commit;
  logic                      run_q;
  logic      [LATENCY_W-1:0] latency_q;
  logic      [     TS_W-1:0] sync_value_q;
  logic      [    TS_W-33:0] ts_high_q;
  logic      [    IRQ_W-1:0] irq_status_q;
  logic      [    IRQ_W-1:0] irq_enable_q;
  hist_cfg_t                 hist_cfg_q;
  logic                      hist_bank_q;
  logic                      hist_clear_q;
  logic                      idle_q;
  logic                      calc_busy;
  logic      [   LMIN_W-1:0] latency_min;

  assign global_commit = commit && in_global;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q        <= 1'b0;
      latency_q    <= LATENCY_RESET;
      sync_value_q <= '0;
      irq_enable_q <= '0;
      hist_cfg_q   <= '0;
      hist_bank_q  <= 1'b0;
    end else if (global_commit) begin
      unique case (global_reg)
        G_CTRL:       run_q <= merged[0];
        G_LATENCY:    latency_q <= merged[LATENCY_W-1:0];
        G_HIST_CTRL:  hist_bank_q <= merged[4];
        G_SYNC_LO:    sync_value_q[31:0] <= merged;
        G_SYNC_HI:    sync_value_q[TS_W-1:32] <= merged[TS_W-33:0];
        G_IRQ_ENABLE: irq_enable_q <= merged[IRQ_W-1:0];
        G_HIST_SCORE: begin
          hist_cfg_q.score_offset <= merged[SCORE_W-1:0];
          hist_cfg_q.score_shift  <= merged[28:24];
        end
        G_HIST_ENERGY: begin
          hist_cfg_q.energy_offset <= merged[FEATURE_W-1:0];
          hist_cfg_q.energy_shift  <= merged[28:24];
        end
        default:      ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_clear_q <= 1'b0;
    end else begin
      hist_clear_q <= global_commit && (global_reg == G_HIST_CTRL) && set_bits[0];
    end
  end

  // A TS_LO read returns the live low half at the edge that keeps the high half
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ts_high_q <= '0;
    end else if (decode && in_global && (global_reg == G_TS_LO) && !request_write) begin
      ts_high_q <= time_regs_ts_i[TS_W-1:32];
    end
  end

  assign regs_hist_cfg_o      = hist_cfg_q;
  assign regs_fab_hist_bank_o = hist_bank_q;
  assign regs_hist_clear_o    = hist_clear_q;

  // ==========================================================================
  // Model banks
  // ==========================================================================
  logic                                               bank_hit;
  logic         [  APB_DATA_W-1:0]                    bank_rdata;
  logic                                               bank_read_only;
  logic                                               bank_idle_only;
  logic                                               bank_range_error;
  logic                                               bank_refuse;
  logic                                               bank_calc_start;
  logic         [TREE_COUNT_W-1:0]                    tree_max;
  logic         [   NUM_BANKS-1:0][ TREE_COUNT_W-1:0] tree_count;
  base_scores_t [   NUM_BANKS-1:0]                    base_score;
  logic         [   NUM_BANKS-1:0][MODEL_CLASS_W-1:0] class_last;
  class_map_t   [   NUM_BANKS-1:0]                    class_map;
  logic                                               page_write_ok;
  logic                                               window_read_ok;
  logic                                               bank_drained;

  cm_regs_bank u_bank (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .offset_i        (request_addr[7:2]),
      .commit_i        (global_commit),
      .wdata_i         (merged),
      .hit_o           (bank_hit),
      .rdata_o         (bank_rdata),
      .read_only_o     (bank_read_only),
      .idle_only_o     (bank_idle_only),
      .range_error_o   (bank_range_error),
      .refuse_o        (bank_refuse),
      .calc_start_o    (bank_calc_start),
      .idle_i          (idle_q),
      .latency_i       (latency_q),
      .ts_i            (time_regs_ts_i),
      .cycle_i         (time_regs_cycle_i),
      .select_o        (bank_select),
      .tree_max_o      (tree_max),
      .tree_count_o    (tree_count),
      .base_score_o    (base_score),
      .class_last_o    (class_last),
      .class_map_o     (class_map),
      .bank_o          (regs_arb_bank_o),
      .page_write_ok_o (page_write_ok),
      .window_read_ok_o(window_read_ok),
      .drained_o       (bank_drained)
  );

  assign regs_all_global_o = '{
          run: run_q,
          tree_max: tree_max,
          tree_count: tree_count,
          base_score: base_score,
          class_last: class_last,
          class_map: class_map,
          latency: latency_q,
          sync_value: sync_value_q
      };

  // ==========================================================================
  // Global counters
  // ==========================================================================
  logic                  counter_hit;
  logic [APB_DATA_W-1:0] counter_rdata;

  cm_regs_global_counters u_counters (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .offset_i             (request_addr[7:2]),
      .commit_i             (global_commit),
      .hit_o                (counter_hit),
      .rdata_o              (counter_rdata),
      .arb_regs_stat_i      (arb_regs_stat_i),
      .rel_regs_late_i      (rel_regs_late_i),
      .fab_regs_drop_event_i(fab_regs_drop_event_i),
      .fab_regs_drop_wave_i (fab_regs_drop_wave_i),
      .fab_regs_drop_hist_i (fab_regs_drop_hist_i),
      .hist_regs_drop_i     (hist_regs_drop_i)
  );

  // ==========================================================================
  // Multiplicity analyzer
  // ==========================================================================
  logic                              msr_commit;
  logic [            APB_DATA_W-1:0] msr_rdata;
  logic                              msr_read_only;
  logic                              msr_refuse;
  logic [MSR_VALUE_W-APB_DATA_W-1:0] msr_snapshot;
  logic                              msr_done;

  assign msr_commit = commit && in_msr;

  cm_regs_msr u_msr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .offset_i   (request_addr[7:2]),
      .commit_i   (msr_commit),
      .wdata_i    (merged),
      .hit_o      (msr_hit),
      .rdata_o    (msr_rdata),
      .read_only_o(msr_read_only),
      .refuse_o   (msr_refuse),
      .status_i   (msr_regs_status_i),
      .rdata_i    (msr_regs_rdata_i),
      .snapshot_o (msr_snapshot),
      .cfg_o      (regs_msr_cfg_o),
      .command_o  (regs_msr_command_o),
      .done_o     (msr_done)
  );

  // ==========================================================================
  // Channels
  // ==========================================================================
  logic [NUM_CHANNELS-1:0]                  channel_commit;
  logic [NUM_CHANNELS-1:0][ APB_DATA_W-1:0] channel_rdata;
  logic [NUM_CHANNELS-1:0]                  channel_read_only;
  logic [NUM_CHANNELS-1:0]                  channel_idle_only;
  logic [NUM_CHANNELS-1:0]                  channel_page;
  logic [NUM_CHANNELS-1:0]                  channel_range_error;
  logic [NUM_CHANNELS-1:0]                  channel_calc_start;
  logic [NUM_CHANNELS-1:0]                  gate_ok;
  logic [NUM_CHANNELS-1:0][DEAD_TIME_W-1:0] dead_time_eff;
  logic [NUM_CHANNELS-1:0]                  channel_enable;
  logic [NUM_CHANNELS-1:0][     GATE_W-1:0] channel_long;
  logic [NUM_CHANNELS-1:0][            4:0] channel_pre;
  logic [NUM_CHANNELS-1:0][DEAD_TIME_W-1:0] channel_dead_time;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    assign channel_commit[c] = commit && in_channel && (channel_select == CHANNEL_W'(c));

    cm_regs_channel u_channel (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .offset_i       (channel_offset),
        .commit_i       (channel_commit[c]),
        .wdata_i        (merged),
        .bank_i         (bank_select),
        .dead_time_eff_i(dead_time_eff[c]),
        .trigger_i      (front_regs_trigger_i[c]),
        .loss_i         (front_regs_loss_i[c]),
        .overrun_i      (adc_regs_overrun_i[c]),
        .underrun_i     (adc_regs_underrun_i[c]),
        .cfg_o          (regs_all_channel_o[c]),
        .gate_ok_o      (gate_ok[c]),
        .rdata_o        (channel_rdata[c]),
        .read_only_o    (channel_read_only[c]),
        .idle_only_o    (channel_idle_only[c]),
        .page_o         (channel_page[c]),
        .range_error_o  (channel_range_error[c]),
        .calc_start_o   (channel_calc_start[c])
    );

    assign channel_enable[c]    = regs_all_channel_o[c].enable;
    assign channel_long[c]      = regs_all_channel_o[c].long_len;
    assign channel_pre[c]       = regs_all_channel_o[c].pre_trigger;
    assign channel_dead_time[c] = regs_all_channel_o[c].dead_time;
  end

  // ==========================================================================
  // Latency and dead-time computation
  // ==========================================================================
  logic calc_start;

  assign calc_start = (|channel_calc_start) || bank_calc_start ||
                      (global_commit && (global_reg == G_LATENCY));

  cm_regs_calc #(
      .NUM_CHAN(NUM_CHANNELS)
  ) u_calc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (calc_start),
      .tree_max_i     (tree_max),
      .latency_i      (latency_q),
      .enable_i       (channel_enable),
      .long_i         (channel_long),
      .pre_i          (channel_pre),
      .dead_time_i    (channel_dead_time),
      .busy_o         (calc_busy),
      .latency_min_o  (latency_min),
      .dead_time_eff_o(dead_time_eff)
  );

  assign regs_front_dead_time_o = dead_time_eff;

  // ==========================================================================
  // Rings
  // ==========================================================================
  logic         [NUM_RINGS-1:0]                 ring_commit;
  logic         [NUM_RINGS-1:0][APB_DATA_W-1:0] ring_rdata;
  logic         [NUM_RINGS-1:0]                 ring_read_only;
  logic         [NUM_RINGS-1:0]                 ring_refuse;
  ring_cfg_t    [NUM_RINGS-1:0]                 ring_cfg;
  ring_status_t [NUM_RINGS-1:0]                 ring_status;
  ring_event_t  [NUM_RINGS-1:0]                 ring_event;

  assign ring_status = {dma_regs_wave_status_i, dma_regs_event_status_i};
  assign ring_event  = {dma_regs_wave_event_i, dma_regs_event_event_i};

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    assign ring_commit[r] = commit && in_ring && (ring_select == 1'(r));

    cm_regs_ring u_ring (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .offset_i        (ring_offset),
        .commit_i        (ring_commit[r]),
        .wdata_i         (merged),
        .enable_request_i(set_bits[0]),
        .write_ptr_i     (ring_status[r].write_ptr),
        .stopped_i       (ring_status[r].stopped),
        .draining_i      (ring_status[r].draining),
        .drop_i          (ring_event[r].drop),
        .error_i         (ring_event[r].error),
        .error_resp_i    (ring_event[r].error_resp),
        .cfg_o           (ring_cfg[r]),
        .restart_o       (regs_dma_restart_o[r]),
        .rdata_o         (ring_rdata[r]),
        .read_only_o     (ring_read_only[r]),
        .refuse_o        (ring_refuse[r])
    );
  end

  assign regs_dma_event_ring_o = ring_cfg[0];
  assign regs_dma_wave_ring_o  = ring_cfg[1];

  // ==========================================================================
  // Idle
  // ==========================================================================
  // A clear request still on its way to the histogram counts as a sweep
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= !run_q && !hist_clear_q && !hist_regs_clearing_i && !(|front_regs_busy_i) &&
                !(|feat_regs_busy_i) && !arb_regs_busy_i && !tree_regs_busy_i &&
                !rel_regs_busy_i && !fab_regs_busy_i && !dma_regs_busy_i;
    end
  end

  // ==========================================================================
  // Interrupts
  // ==========================================================================
  logic [IRQ_W-1:0] irq_cause;
  logic [IRQ_W-1:0] irq_clear;
  logic             irq_q;

  always_comb begin
    irq_cause = '0;
    irq_cause[IRQ_CFG_ERROR] = cfg_error;
    irq_cause[IRQ_OVERRUN] = |adc_regs_overrun_i;
    irq_cause[IRQ_UNDERRUN] = |adc_regs_underrun_i;
    irq_cause[IRQ_LATE] = rel_regs_late_i;
    irq_cause[IRQ_EVENT_WATERMARK] = dma_regs_event_event_i.watermark;
    irq_cause[IRQ_EVENT_ERROR] = dma_regs_event_event_i.error;
    irq_cause[IRQ_EVENT_DROP] = dma_regs_event_event_i.drop;
    irq_cause[IRQ_WAVE_WATERMARK] = dma_regs_wave_event_i.watermark;
    irq_cause[IRQ_WAVE_ERROR] = dma_regs_wave_event_i.error;
    irq_cause[IRQ_WAVE_DROP] = dma_regs_wave_event_i.drop;
    irq_cause[IRQ_FAB_DROP] = fab_regs_drop_event_i || fab_regs_drop_wave_i || fab_regs_drop_hist_i;
    irq_cause[IRQ_HIST_DROP] = hist_regs_drop_i;
    irq_cause[IRQ_LOSS] = |front_regs_loss_i;
    irq_cause[IRQ_BANK_DRAINED] = bank_drained;
    irq_cause[IRQ_MSR_DONE] = msr_done;
  end

  assign irq_clear = (global_commit && (global_reg == G_IRQ_STATUS)) ? set_bits[IRQ_W-1:0] : '0;

  // A cause at the clearing edge wins over the clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_cause;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // ==========================================================================
  // Read data
  // ==========================================================================
  logic [APB_DATA_W-1:0] global_word;
  logic [APB_DATA_W-1:0] status_word;

  always_comb begin
    status_word    = '0;
    status_word[0] = idle_q;
    status_word[1] = run_q;
    status_word[2] = calc_busy;
    status_word[4] = dma_regs_event_status_i.stopped;
    status_word[5] = dma_regs_wave_status_i.stopped;
    status_word[6] = hist_regs_clearing_i;
  end

  always_comb begin
    global_word = '0;
    unique case (global_reg)
      G_ID:          global_word = ID_VALUE;
      G_VERSION:     global_word = VERSION_VALUE;
      G_CTRL:        global_word[0] = run_q;
      G_STATUS:      global_word = status_word;
      G_LATENCY:     global_word[LATENCY_W-1:0] = latency_q;
      G_LATENCY_MIN: global_word[LMIN_W-1:0] = latency_min;
      G_SYNC_LO:     global_word = sync_value_q[31:0];
      G_SYNC_HI:     global_word[TS_W-33:0] = sync_value_q[TS_W-1:32];
      G_TS_LO:       global_word = time_regs_ts_i[31:0];
      G_TS_HI:       global_word[TS_W-33:0] = ts_high_q;
      G_IRQ_STATUS:  global_word[IRQ_W-1:0] = irq_status_q;
      G_IRQ_ENABLE:  global_word[IRQ_W-1:0] = irq_enable_q;
      G_HIST_CTRL: begin
        global_word[0] = hist_clear_q || hist_regs_clearing_i;
        global_word[4] = hist_bank_q;
      end
      G_HIST_SCORE: begin
        global_word[SCORE_W-1:0] = hist_cfg_q.score_offset;
        global_word[28:24]       = hist_cfg_q.score_shift;
      end
      G_HIST_ENERGY: begin
        global_word[FEATURE_W-1:0] = hist_cfg_q.energy_offset;
        global_word[28:24]         = hist_cfg_q.energy_shift;
      end
      default:       global_word = counter_hit ? counter_rdata : bank_rdata;
    endcase
  end

  always_comb begin
    read_word = '0;
    if (in_global) begin
      read_word = global_word;
    end else if (in_ring) begin
      read_word = ring_rdata[ring_select];
    end else if (in_channel) begin
      read_word = channel_rdata[channel_select];
    end else if (in_msr) begin
      read_word = msr_rdata;
    end else if (in_window && window_high) begin
      read_word = APB_DATA_W'(msr_snapshot);
    end
  end

  // ==========================================================================
  // Write checks
  // ==========================================================================
  logic global_read_only;
  logic global_idle_only;
  logic global_range_error;
  logic run_request;
  logic gates_ok;
  logic read_only;
  logic idle_only;
  logic range_error;

  assign run_request = set_bits[0];
  assign gates_ok    = &(~channel_enable | gate_ok);

  always_comb begin
    global_read_only   = 1'b0;
    global_idle_only   = 1'b0;
    global_range_error = 1'b0;
    unique case (global_reg)
      G_ID, G_VERSION, G_STATUS, G_LATENCY_MIN, G_TS_LO, G_TS_HI: global_read_only = 1'b1;
      G_CTRL: begin
        global_range_error = run_request &&
                             (!idle_q || (LMIN_W'(latency_q) < latency_min) || !gates_ok);
      end
      G_LATENCY: begin
        global_idle_only   = 1'b1;
        global_range_error = LMIN_W'(merged[LATENCY_W-1:0]) < latency_min;
      end
      default: ;
    endcase
  end

  always_comb begin
    read_only   = 1'b0;
    idle_only   = 1'b0;
    range_error = 1'b0;
    if (in_global) begin
      read_only   = global_read_only || bank_read_only;
      idle_only   = global_idle_only || bank_idle_only;
      range_error = global_range_error || bank_range_error;
    end else if (in_ring) begin
      read_only   = ring_read_only[ring_select];
      range_error = ring_refuse[ring_select];
    end else if (in_channel) begin
      read_only   = channel_read_only[channel_select];
      idle_only   = channel_idle_only[channel_select];
      range_error = channel_range_error[channel_select];
    end else if (in_msr) begin
      read_only = msr_read_only;
    end else if (in_hist || in_window) begin
      read_only = 1'b1;
    end else if (in_model) begin
      range_error = !request_full;
    end
  end

  // Model page rules: writes reach only a standby bank with no swap armed,
  // window reads only a standby bank, both while the block runs
  logic page_write;
  logic refuse;
  logic window_read_refused;

  assign page_write = (in_channel && channel_page[channel_select]) || in_model;
  assign refuse = (in_global && bank_hit && bank_refuse) || (page_write && !page_write_ok) ||
                  (in_msr && msr_refuse);
  assign window_read_refused = in_model && !request_write && !window_read_ok;

  assign check_cfg_error = mapped && request_write && !read_only &&
                           ((idle_only && !idle_q) || refuse);
  assign check_error = !mapped || (request_write && (read_only || range_error)) ||
                       check_cfg_error || window_read_refused;
  assign check_hold = request_write && in_global && calc_busy &&
                      ((global_reg == G_CTRL) || (global_reg == G_LATENCY));
  assign check_model = in_model;
  assign check_hist = in_hist && !request_write;
  assign check_msr = in_window && !request_write && !window_high;

endmodule
