// ============================================================================
// cm_regs.sv : APB4 register block, address decode and access rules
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
    output tof_read_t                      regs_tof_read_o,
    input  tof_rdata_t                     tof_regs_rdata_i,

    // Multiplicity analyzer
    output msr_cfg_t     regs_msr_cfg_o,
    output msr_command_t regs_msr_command_o,
    input  msr_status_t  msr_regs_status_i,

    // Time of flight
    output tof_cfg_t     regs_tof_cfg_o,
    output tof_command_t regs_tof_command_o,
    input  tof_status_t  tof_regs_status_i,

    // Gain tracking
    output gain_cfg_t                                          regs_gain_cfg_o,
    output gain_command_t                                      regs_gain_command_o,
    input  logic          [NUM_CHANNELS-1:0][GAIN_VALUE_W-1:0] gain_regs_gain_i,
    input  logic          [NUM_CHANNELS-1:0][GAIN_ACCUM_W-1:0] gain_regs_accum_i,
    input  channel_mask_t                                      gain_regs_limit_i,
    input  logic                                               gain_regs_busy_i,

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
  localparam int unsigned LMIN_W = LATENCY_W + 1;
  localparam int unsigned NUM_RINGS = 2;
  localparam logic [5:0] GLOBAL_LAST = 6'd34;
  localparam logic [3:0] CH_ENERGY_WORD = 4'd8;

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
  logic                  check_tof;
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
      .check_tof_i            (check_tof),
      .model_bank_i           (bank_select),
      .regs_tree_model_o      (regs_tree_model_o),
      .tree_regs_model_ready_i(tree_regs_model_ready_i),
      .tree_regs_model_rdata_i(tree_regs_model_rdata_i),
      .regs_hist_read_o       (regs_hist_read_o),
      .hist_regs_rdata_i      (hist_regs_rdata_i),
      .regs_msr_read_o        (regs_msr_read_o),
      .msr_regs_rdata_i       (msr_regs_rdata_i),
      .regs_tof_read_o        (regs_tof_read_o),
      .tof_regs_rdata_i       (tof_regs_rdata_i)
  );

  // APB protection is accepted and ignored
  logic unused_pprot;
  assign unused_pprot = ^pprot_i;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  logic                 aligned;
  logic                 in_global;
  logic                 in_ring;
  logic                 in_channel;
  logic                 in_hist;
  logic                 in_model;
  logic                 in_msr;
  logic                 in_window;
  logic                 in_tof;
  logic                 in_tof_window;
  logic                 in_gain;
  logic                 global_mapped;
  logic                 ring_mapped;
  logic                 model_mapped;
  logic                 msr_hit;
  logic                 msr_mapped;
  logic                 window_mapped;
  logic                 tof_hit;
  logic                 tof_mapped;
  logic                 gain_hit;
  logic                 gain_mapped;
  logic                 window_high;
  logic                 mapped;
  logic                 ring_select;
  logic [          2:0] ring_offset;
  logic [CHANNEL_W-1:0] channel_select;
  logic [          3:0] channel_offset;
  logic [          6:0] model_word;

  assign aligned = (request_addr[1:0] == 2'b00);
  assign in_global = (request_addr[15:8] == 8'h00);
  assign in_ring = (request_addr[15:7] == 9'h002);
  assign in_channel = (request_addr[15:10] == 6'h01);
  assign in_hist = (request_addr[15:14] == 2'b01);
  assign in_model = request_addr[15];
  assign in_msr = (request_addr[15:8] == 8'h02);
  assign in_window = (request_addr[15:11] == 5'b00001);
  assign in_tof = (request_addr[15:8] == 8'h03);
  assign in_tof_window = (request_addr[15:12] == 4'h1);
  assign in_gain = (request_addr[15:7] == 9'h003);

  assign ring_select = request_addr[6];
  assign ring_offset = request_addr[4:2];
  assign channel_select = request_addr[9:6];
  assign channel_offset = request_addr[5:2];
  assign model_word = request_addr[8:2];
  assign window_high = request_addr[2];

  assign global_mapped = in_global && (request_addr[7:2] <= GLOBAL_LAST);
  assign ring_mapped = in_ring && !request_addr[5];
  assign model_mapped   = in_model && ((model_word < 7'd63) ||
                                       ((model_word >= 7'd64) && (model_word < 7'd96)));
  assign msr_mapped = in_msr && msr_hit;
  assign window_mapped = in_window && (request_addr[3+:MSR_RESULT_W] < MSR_RESULT_W'(MSR_RESULTS));
  assign tof_mapped = in_tof && tof_hit;
  assign gain_mapped = in_gain && gain_hit;
  assign mapped         = aligned && (global_mapped || ring_mapped || in_channel || in_hist ||
                                      model_mapped || msr_mapped || window_mapped || tof_mapped ||
                                      in_tof_window || gain_mapped);

  // ==========================================================================
  // Merged write word
  // ==========================================================================
  logic [APB_DATA_W-1:0] merged;
  logic [APB_DATA_W-1:0] set_bits;

  assign merged   = (request_wdata & request_mask) | (current & ~request_mask);
  assign set_bits = request_wdata & request_mask;

  // ==========================================================================
  // Global registers, status and interrupts
  // ==========================================================================
  logic                  global_commit;
  logic                  global_decode;
  logic                  global_hit;
  logic [APB_DATA_W-1:0] global_rdata;
  logic                  global_read_only;
  logic                  global_idle_only;
  logic                  global_range_error;
  logic                  global_hold;
  logic                  latency_write;
  logic                  run_start;
  logic                  datapath_busy;
  logic                  run;
  logic [ LATENCY_W-1:0] latency;
  logic [      TS_W-1:0] sync_value;
  logic                  idle;
  logic                  calc_busy;
  logic [    LMIN_W-1:0] latency_min;
  logic                  gates_ok;
  logic                  bank_drained;
  logic                  msr_done;
  logic                  gain_limit;

  assign global_commit = commit && in_global;
  assign global_decode = decode && in_global;
  assign datapath_busy = (|front_regs_busy_i) || (|feat_regs_busy_i) || arb_regs_busy_i ||
                         tree_regs_busy_i || rel_regs_busy_i || fab_regs_busy_i || dma_regs_busy_i ||
                         gain_regs_busy_i;
  assign gain_limit = |gain_regs_limit_i;

  cm_regs_global u_global (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .offset_i        (request_addr[7:2]),
      .decode_i        (global_decode),
      .write_i         (request_write),
      .commit_i        (global_commit),
      .wdata_i         (merged),
      .set_i           (set_bits),
      .hit_o           (global_hit),
      .rdata_o         (global_rdata),
      .read_only_o     (global_read_only),
      .idle_only_o     (global_idle_only),
      .range_error_o   (global_range_error),
      .hold_o          (global_hold),
      .latency_write_o (latency_write),
      .run_start_o     (run_start),
      .datapath_busy_i (datapath_busy),
      .calc_busy_i     (calc_busy),
      .latency_min_i   (latency_min),
      .gates_ok_i      (gates_ok),
      .ts_i            (time_regs_ts_i),
      .hist_clearing_i (hist_regs_clearing_i),
      .event_stopped_i (dma_regs_event_status_i.stopped),
      .wave_stopped_i  (dma_regs_wave_status_i.stopped),
      .run_o           (run),
      .latency_o       (latency),
      .sync_value_o    (sync_value),
      .idle_o          (idle),
      .hist_cfg_o      (regs_hist_cfg_o),
      .hist_bank_o     (regs_fab_hist_bank_o),
      .hist_clear_o    (regs_hist_clear_o),
      .cfg_error_i     (cfg_error),
      .overrun_i       (adc_regs_overrun_i),
      .underrun_i      (adc_regs_underrun_i),
      .loss_i          (front_regs_loss_i),
      .late_i          (rel_regs_late_i),
      .event_ring_i    (dma_regs_event_event_i),
      .wave_ring_i     (dma_regs_wave_event_i),
      .fab_drop_event_i(fab_regs_drop_event_i),
      .fab_drop_wave_i (fab_regs_drop_wave_i),
      .fab_drop_hist_i (fab_regs_drop_hist_i),
      .hist_drop_i     (hist_regs_drop_i),
      .bank_drained_i  (bank_drained),
      .msr_done_i      (msr_done),
      .gain_limit_i    (gain_limit),
      .irq_o           (irq_o)
  );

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
      .idle_i          (idle),
      .latency_i       (latency),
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
          run: run,
          tree_max: tree_max,
          tree_count: tree_count,
          base_score: base_score,
          class_last: class_last,
          class_map: class_map,
          latency: latency,
          sync_value: sync_value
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
  // Time of flight
  // ==========================================================================
  logic                  tof_commit;
  logic [APB_DATA_W-1:0] tof_rdata;
  logic                  tof_read_only;
  logic                  tof_refuse;

  assign tof_commit = commit && in_tof;

  cm_regs_tof u_tof (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .offset_i   (request_addr[7:2]),
      .commit_i   (tof_commit),
      .wdata_i    (merged),
      .hit_o      (tof_hit),
      .rdata_o    (tof_rdata),
      .read_only_o(tof_read_only),
      .refuse_o   (tof_refuse),
      .run_start_i(run_start),
      .status_i   (tof_regs_status_i),
      .cfg_o      (regs_tof_cfg_o),
      .command_o  (regs_tof_command_o)
  );

  // ==========================================================================
  // Gain tracking
  // ==========================================================================
  logic                           gain_commit;
  logic          [APB_DATA_W-1:0] gain_rdata;
  logic                           gain_read_only;
  logic                           gain_idle_only;
  logic                           gain_refuse;
  channel_mask_t                  energy_commit;

  assign gain_commit = commit && in_gain;

  cm_regs_gain u_gain (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .offset_i       (request_addr[6:2]),
      .commit_i       (gain_commit),
      .wdata_i        (merged),
      .set_i          (set_bits[NUM_CHANNELS-1:0]),
      .hit_o          (gain_hit),
      .rdata_o        (gain_rdata),
      .read_only_o    (gain_read_only),
      .idle_only_o    (gain_idle_only),
      .refuse_o       (gain_refuse),
      .energy_commit_i(energy_commit),
      .gain_i         (gain_regs_gain_i),
      .accum_i        (gain_regs_accum_i),
      .limit_i        (gain_regs_limit_i),
      .cfg_o          (regs_gain_cfg_o),
      .command_o      (regs_gain_command_o)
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
    assign energy_commit[c]  = channel_commit[c] && (channel_offset == CH_ENERGY_WORD);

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

  assign gates_ok = &(~channel_enable | gate_ok);

  // ==========================================================================
  // Latency and dead-time computation
  // ==========================================================================
  logic calc_start;

  assign calc_start = (|channel_calc_start) || bank_calc_start || latency_write;

  cm_regs_calc #(
      .NUM_CHAN(NUM_CHANNELS)
  ) u_calc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (calc_start),
      .tree_max_i     (tree_max),
      .latency_i      (latency),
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
  // Read data
  // ==========================================================================
  logic [APB_DATA_W-1:0] global_word;

  assign global_word = global_hit ? global_rdata : (counter_hit ? counter_rdata : bank_rdata);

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
    end else if (in_tof) begin
      read_word = tof_rdata;
    end else if (in_gain) begin
      read_word = gain_rdata;
    end
  end

  // ==========================================================================
  // Write checks
  // ==========================================================================
  logic read_only;
  logic idle_only;
  logic range_error;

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
    end else if (in_tof) begin
      read_only = tof_read_only;
    end else if (in_gain) begin
      read_only = gain_read_only;
      idle_only = gain_idle_only;
    end else if (in_hist || in_window || in_tof_window) begin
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
                  (in_msr && msr_refuse) || (in_tof && tof_refuse) || (in_gain && gain_refuse);
  assign window_read_refused = in_model && !request_write && !window_read_ok;

  assign check_cfg_error = mapped && request_write && !read_only &&
                           ((idle_only && !idle) || refuse);
  assign check_error = !mapped || (request_write && (read_only || range_error)) ||
                       check_cfg_error || window_read_refused;
  assign check_hold = in_global && global_hold;
  assign check_model = in_model;
  assign check_hist = in_hist && !request_write;
  assign check_msr = in_window && !request_write && !window_high;
  assign check_tof = in_tof_window && !request_write;

endmodule
