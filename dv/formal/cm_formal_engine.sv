// ============================================================================
// cm_formal_engine.sv : holding, engine and release path for proofs
// ============================================================================

module cm_formal_engine
  import cm_pkg::*;
#(
    parameter int unsigned NUM_CHAN = 4,
    parameter int unsigned CHAN_W   = $clog2(NUM_CHAN)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [TREE_COUNT_W-1:0]                cfg_tree_max_i,
    input logic [   NUM_BANKS-1:0][TREE_COUNT_W-1:0] cfg_tree_count_i,
    input logic [   LATENCY_W-1:0]                cfg_latency_i,
    input logic [    NUM_CHAN-1:0][LATENCY_W-1:0] cfg_feature_delay_i,
    input logic [     STAMP_W-1:0]                cfg_cycle_start_i,
    input logic [      CHAN_W-1:0]                cfg_watch_channel_i,

    input logic   [NUM_CHAN/2-1:0] env_record_valid_i,
    input logic   [NUM_CHAN/2-1:0] env_record_odd_i,
    input logic   [NUM_CHAN/2-1:0] env_record_age_two_i,
    input logic   [NUM_CHAN/2-1:0] env_record_tag_i,
    input logic                    env_swap_i,
    input logic                    env_drain_end_i,
    input class_e                  env_tree_class_i,

    output logic [NUM_CHAN-1:0] rel_out_neutron_o,
    output logic [NUM_CHAN-1:0] rel_out_gamma_o,
    output logic [NUM_CHAN-1:0] rel_out_pileup_o,
    output logic [NUM_CHAN-1:0] rel_out_saturated_o,
    output logic                watch_idle_o
);

  // F(ch) is at least 104 in the block. The proofs go down to SWAP_DELAY - 1,
  // the least value at which every pulse is held SWAP_DELAY edges or more
  // after its trigger, which the bank choice at holding relies on.
  localparam int unsigned DELAY_MIN = SWAP_DELAY - 1;

  // ==========================================================================
  // Settings
  // ==========================================================================
  // Bounded runs fix T_max, L and the cycle start as constants, and F(ch) at
  // its least value, so that synthesis folds them into the logic. They also
  // fix T_b, bank 0 at T_max and bank 1 at FIXED_TREES_1.
  logic [TREE_COUNT_W-1:0]                 tree_max;
  logic [   NUM_BANKS-1:0][TREE_COUNT_W-1:0] tree_count;
  logic [   LATENCY_W-1:0]                 latency;
  logic [    NUM_CHAN-1:0][LATENCY_W-1:0]  feature_delay;
  logic [     STAMP_W-1:0]                 cycle_start;

`ifdef FIXED_TREES
  assign tree_max = TREE_COUNT_W'(`FIXED_TREES);
`else
  assign tree_max = cfg_tree_max_i;
`endif

`ifdef FIXED_TREES_1
  assign tree_count = {TREE_COUNT_W'(`FIXED_TREES_1), TREE_COUNT_W'(`FIXED_TREES)};
`else
  assign tree_count = cfg_tree_count_i;
`endif

`ifdef FIXED_LATENCY
  assign latency       = LATENCY_W'(`FIXED_LATENCY);
  assign feature_delay = {NUM_CHAN{LATENCY_W'(DELAY_MIN)}};
`else
  assign latency       = cfg_latency_i;
  assign feature_delay = cfg_feature_delay_i;
`endif

`ifdef CYCLE_START
  assign cycle_start = STAMP_W'(`CYCLE_START);
`else
  assign cycle_start = cfg_cycle_start_i;
`endif

  // ==========================================================================
  // Cycle counter
  // ==========================================================================
  // The start value is added after the counter, so that the release counter
  // can start anywhere, including just before its wrap
  logic [STAMP_W-1:0] count_q;
  logic [STAMP_W-1:0] cycle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + STAMP_W'(1);
    end
  end

  assign cycle = count_q + cycle_start;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  global_cfg_t global_cfg;

  assign global_cfg = '{
          run: 1'b1,
          tree_max: tree_max,
          tree_count: tree_count,
          base_score: '0,
          class_last: '0,
          class_map: {NUM_BANKS{CLASS_MAP_RESET}},
          latency: latency,
          sync_value: '0
      };

  // ==========================================================================
  // Bank state
  // ==========================================================================
  // Stand-in for the swap pipeline of cm_regs. A requested swap edge is taken
  // only while the other bank is standby and no swap is pending, and it is
  // seen by cm_arb from e_s + SWAP_DELAY. The drain lasts L edges.
  logic [SWAP_DELAY-2:0] swap_stage_q;
  logic                  active_q;
  logic                  draining_q;
  logic                  drained_q;
  logic [ STAMP_W-1:0]   swap_stamp_q;
  logic [LATENCY_W-1:0]  drain_count_q;
  logic                  swap_ready;
  logic                  swap_edge;
  logic                  swap_fire;
  logic                  path_idle;
  logic                  drain_end;
  logic [LATENCY_W-1:0]  delay_max;
  bank_state_t           bank_state;
  logic                  arb_regs_busy;

  assign swap_ready = swap_stage_q == '0 && !draining_q && drained_q;
  assign swap_edge  = env_swap_i && swap_ready;
  assign swap_fire  = swap_stage_q[SWAP_DELAY-2];

  always_comb begin
    delay_max = '0;
    for (int ch = 0; ch < NUM_CHAN; ch++) begin
      if (feature_delay[ch] > delay_max) delay_max = feature_delay[ch];
    end
  end

  // The drain ends early at an edge y only when the slots and the engine are
  // empty, no record is held at y and y >= e_s + max F(ch) + 1. Every pulse
  // held after y then has its trigger at or after e_s, as STATUS.IDLE
  // guarantees in the block. The release queues are left out, because
  // nothing after the engine reads the bank, and so that cm_rel stays out of
  // the cone of the arbitration proof.
  logic record_any;

  always_comb begin
    record_any = 1'b0;
    for (int pair = 0; pair < NUM_CHAN / 2; pair++) begin
      if (env_record_valid_i[pair]) record_any = 1'b1;
    end
  end

  assign path_idle = !record_any && !arb_regs_busy && u_tree.valid_q == '0;
  assign drain_end = env_drain_end_i && draining_q && path_idle &&
                     32'(drain_count_q) + 32'(delay_max) <= 32'(latency) + 32'(SWAP_DELAY - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_stage_q  <= '0;
      active_q      <= 1'b0;
      draining_q    <= 1'b0;
      drained_q     <= 1'b1;
      swap_stamp_q  <= '0;
      drain_count_q <= '0;
    end else begin
      swap_stage_q <= {swap_stage_q[SWAP_DELAY-3:0], swap_edge};
      drained_q    <= !draining_q;
      if (swap_fire) begin
        active_q      <= !active_q;
        draining_q    <= 1'b1;
        swap_stamp_q  <= cycle - STAMP_W'(SWAP_DELAY - 1);
        drain_count_q <= latency;
      end else if (draining_q) begin
        drain_count_q <= drain_count_q - LATENCY_W'(1);
        if (drain_count_q == LATENCY_W'(1) || drain_end) draining_q <= 1'b0;
      end
    end
  end

  assign bank_state = '{active: active_q, draining: draining_q, swap_stamp: swap_stamp_q};

  // ==========================================================================
  // Feature records
  // ==========================================================================
  // The stamp is the port edge of the trigger sample, F(ch) plus its port age
  // before the edge at which the record is held
  feature_record_t [NUM_CHAN/2-1:0] feat_arb_record;

  for (genvar pair = 0; pair < NUM_CHAN / 2; pair++) begin : g_record
    logic [CHAN_W-1:0]  channel;
    logic [STAMP_W-1:0] age;

    assign channel = {(CHAN_W - 1)'(pair), env_record_odd_i[pair]};
    assign age     = env_record_age_two_i[pair] ? STAMP_W'(2) : STAMP_W'(1);

    always_comb begin
      feat_arb_record[pair]               = '0;
      feat_arb_record[pair].valid         = env_record_valid_i[pair];
      feat_arb_record[pair].pulse.channel = CHANNEL_W'(channel);
      feat_arb_record[pair].pulse.stamp   = cycle - STAMP_W'(feature_delay[channel]) - age;
      feat_arb_record[pair].pulse.seq     = SEQ_W'(env_record_tag_i[pair]);
    end
  end

  // ==========================================================================
  // Holding and issue
  // ==========================================================================
  tree_issue_t  arb_tree_issue;
  engine_stat_t arb_regs_stat;

  cm_arb #(
      .NUM_CHAN(NUM_CHAN)
  ) u_arb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .feat_arb_record_i(feat_arb_record),
      .regs_arb_global_i(global_cfg),
      .regs_arb_bank_i  (bank_state),
      .arb_tree_issue_o (arb_tree_issue),
      .arb_regs_stat_o  (arb_regs_stat),
      .arb_regs_busy_o  (arb_regs_busy)
  );

  // ==========================================================================
  // Engine model
  // ==========================================================================
  decision_t tree_rel_decision;

  cm_formal_tree u_tree (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .arb_tree_issue_i   (arb_tree_issue),
      .env_tree_class_i   (env_tree_class_i),
      .tree_rel_decision_o(tree_rel_decision)
  );

  // ==========================================================================
  // Release
  // ==========================================================================
  logic                             rel_regs_late;
  logic                             rel_regs_busy;
  logic [NUM_CHAN-1:0][FINE_W-1:0] rel_tof_fine;

  cm_rel #(
      .NUM_CHAN(NUM_CHAN)
  ) u_rel (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .tree_rel_decision_i(tree_rel_decision),
      .regs_rel_global_i  (global_cfg),
      .time_rel_cycle_i   (cycle),
      .rel_out_neutron_o  (rel_out_neutron_o),
      .rel_out_gamma_o    (rel_out_gamma_o),
      .rel_out_pileup_o   (rel_out_pileup_o),
      .rel_out_saturated_o(rel_out_saturated_o),
      .rel_tof_fine_o     (rel_tof_fine),
      .rel_regs_late_o    (rel_regs_late),
      .rel_regs_busy_o    (rel_regs_busy)
  );

  // The fine fields have a proof of their own
  logic unused_fine;
  assign unused_fine = ^rel_tof_fine;

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic [NUM_CHAN-1:0] slot_tag;
  logic [NUM_CHAN-1:0] queue_head_valid;
  logic [NUM_CHAN-1:0][STAMP_W-1:0] queue_head_time;

  logic [ENGINE_DEPTH-1:0]                engine_tag;
  logic [ENGINE_DEPTH-1:0]                engine_bank;
  logic [ENGINE_DEPTH-1:0][CHANNEL_W-1:0] engine_channel;
  logic [ENGINE_DEPTH-1:0][  STAMP_W-1:0] engine_stamp;

  for (genvar stage = 0; stage < ENGINE_DEPTH; stage++) begin : g_line
    assign engine_tag[stage]     = u_tree.token_q[stage].tag;
    assign engine_bank[stage]    = u_tree.token_q[stage].bank;
    assign engine_channel[stage] = u_tree.token_q[stage].channel;
    assign engine_stamp[stage]   = u_tree.token_q[stage].stamp;
  end

  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_probe
    assign slot_tag[ch]         = u_arb.slot_pulse_q[ch].seq[0];
    assign queue_head_valid[ch] = u_rel.queue_head_valid[ch];
    assign queue_head_time[ch]  = u_rel.queue_head[ch].release_time;
  end

  cm_formal_checker #(
      .NUM_CHAN(NUM_CHAN)
  ) u_checker (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cycle_i            (cycle),
      .tree_max_i         (tree_max),
      .tree_count_i       (tree_count),
      .latency_i          (latency),
      .feature_delay_i    (feature_delay),
      .cycle_start_i      (cycle_start),
      .watch_channel_i    (cfg_watch_channel_i),
      .swap_edge_i        (swap_edge),
      .drain_end_i        (drain_end),
      .drain_count_i      (drain_count_q),
      .swap_stage_i       (swap_stage_q),
      .bank_state_i       (bank_state),
      .feat_arb_record_i  (feat_arb_record),
      .slot_load_i        (u_arb.slot_load),
      .slot_grant_i       (u_arb.slot_grant),
      .slot_valid_i       (u_arb.slot_valid_q),
      .slot_tag_i         (slot_tag),
      .engine_free_i      (u_arb.engine_free),
      .decision_valid_i   (u_arb.decision_valid_q),
      .decision_channel_i (u_arb.decision_channel_q),
      .last_channel_i     (u_arb.last_channel_q),
      .arb_tree_issue_i   (arb_tree_issue),
      .tree_rel_decision_i(tree_rel_decision),
      .engine_valid_i     (u_tree.valid_q),
      .engine_tag_i       (engine_tag),
      .engine_bank_i      (engine_bank),
      .engine_channel_i   (engine_channel),
      .engine_stamp_i     (engine_stamp),
      .queue_push_i       (u_rel.queue_push),
      .queue_ready_i      (u_rel.queue_ready),
      .queue_head_valid_i (queue_head_valid),
      .queue_head_time_i  (queue_head_time),
      .release_time_i     (u_rel.release_time),
      .late_i             (u_rel.late),
      .rel_regs_late_i    (rel_regs_late),
      .rel_out_neutron_i  (rel_out_neutron_o),
      .rel_out_gamma_i    (rel_out_gamma_o),
      .rel_out_pileup_i   (rel_out_pileup_o),
      .rel_out_saturated_i(rel_out_saturated_o),
      .watch_idle_o       (watch_idle_o)
  );

endmodule
