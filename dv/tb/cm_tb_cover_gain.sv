// ============================================================================
// cm_tb_cover_gain.sv : test plan cover points of the gain tracking
// ============================================================================

`timescale 1ps / 1ps

module cm_tb_cover_gain
  import cm_pkg::*;
  import cm_tb_pkg::*;
();

  // Points are sampled at the ports of the gain unit and of the register
  // block, which a netlist does not keep, so the gate-level build has none.
`ifndef GATE_LEVEL
  // Decision energies and classes of cg_gain_window
  localparam int GAIN_POS_LOW         = 0;
  localparam int GAIN_POS_HIGH        = 1;
  localparam int GAIN_POS_BELOW       = 2;
  localparam int GAIN_POS_ABOVE       = 3;
  localparam int GAIN_POS_LOW_START   = 4;
  localparam int GAIN_POS_LOW_END     = 5;
  localparam int GAIN_POS_HIGH_START  = 6;
  localparam int GAIN_POS_HIGH_END    = 7;
  localparam int GAIN_POS_FIRST_BELOW = 8;
  localparam int GAIN_POS_FIRST_ABOVE = 9;
  localparam int GAIN_POS_NOT_GAMMA   = 10;
  localparam int GAIN_POS_NOT_ENABLED = 11;

  // Accumulator and gain events of cg_gain_step
  localparam int GAIN_STEP_UP             = 0;
  localparam int GAIN_STEP_DOWN           = 1;
  localparam int GAIN_STEP_PLUS_K         = 2;
  localparam int GAIN_STEP_MINUS_K        = 3;
  localparam int GAIN_STEP_PLUS_K_AT_MIN  = 4;
  localparam int GAIN_STEP_MINUS_K_AT_MIN = 5;
  localparam int GAIN_STEP_CUT_UP         = 6;
  localparam int GAIN_STEP_CUT_DOWN       = 7;
  localparam int GAIN_STEP_STOP_UP        = 8;
  localparam int GAIN_STEP_STOP_DOWN      = 9;
  localparam int GAIN_STEP_OUTSIDE_TOWARD = 10;
  localparam int GAIN_STEP_OUTSIDE_AWAY   = 11;
  localparam int GAIN_STEP_ADJACENT       = 12;
  localparam int GAIN_STEP_ADJACENT_BOTH  = 13;

  // Refused writes of cg_gain_refusal
  localparam int GAIN_REFUSE_CTRL_RUNNING      = 0;
  localparam int GAIN_REFUSE_EDGE_RUNNING      = 1;
  localparam int GAIN_REFUSE_HALF_RUNNING      = 2;
  localparam int GAIN_REFUSE_WEIGHT_RUNNING    = 3;
  localparam int GAIN_REFUSE_THRESHOLD_RUNNING = 4;
  localparam int GAIN_REFUSE_STEP_RUNNING      = 5;
  localparam int GAIN_REFUSE_EDGE_BELOW        = 6;
  localparam int GAIN_REFUSE_EDGE_ABOVE        = 7;
  localparam int GAIN_REFUSE_HALF_ZERO         = 8;
  localparam int GAIN_REFUSE_HALF_BELOW        = 9;
  localparam int GAIN_REFUSE_HALF_ABOVE        = 10;
  localparam int GAIN_REFUSE_LOW_ZERO          = 11;
  localparam int GAIN_REFUSE_HIGH_ZERO         = 12;
  localparam int GAIN_REFUSE_WEIGHT_ABOVE_K    = 13;
  localparam int GAIN_REFUSE_K_BELOW_WEIGHT    = 14;
  localparam int GAIN_REFUSE_K_ABOVE_MAX       = 15;
  localparam int GAIN_REFUSE_STEP_ZERO         = 16;
  localparam int GAIN_REFUSE_LIVE_WRITE        = 17;
  localparam int GAIN_REFUSE_NONE              = -1;

  // Accepted writes and reads of cg_gain_command
  localparam int GAIN_CMD_RELOAD_GAIN     = 0;
  localparam int GAIN_CMD_RELOAD_ACCUM    = 1;
  localparam int GAIN_CMD_EDGE_CLEAR      = 2;
  localparam int GAIN_CMD_HALF_CLEAR      = 3;
  localparam int GAIN_CMD_WEIGHT_CLEAR    = 4;
  localparam int GAIN_CMD_THRESHOLD_CLEAR = 5;
  localparam int GAIN_CMD_ENABLE_CLEAR    = 6;
  localparam int GAIN_CMD_LIMIT_CLEAR     = 7;
  localparam int GAIN_CMD_LIMIT_CAUSE     = 8;

  // Register map
  localparam int GAIN_CTRL_ADDR      = 'h180;
  localparam int GAIN_EDGE_ADDR      = 'h184;
  localparam int GAIN_HALF_ADDR      = 'h188;
  localparam int GAIN_WEIGHT_ADDR    = 'h18C;
  localparam int GAIN_THRESHOLD_ADDR = 'h190;
  localparam int GAIN_STEP_ADDR      = 'h194;
  localparam int GAIN_LIMIT_ADDR     = 'h198;
  localparam int GAIN_LIVE_ADDR      = 'h1C0;
  localparam int GAIN_LIMIT_CAUSE    = 15;

  localparam longint GAIN_ENERGY_MIN = -(longint'(1) << 20);
  localparam longint GAIN_ENERGY_MAX = (longint'(1) << 20) - 1;
  localparam longint GAIN_VALUE_MAX  = 65535;

  // A decision taken at edge j has its A before and after at j + 1 and
  // j + 2, its G before and after at j + 2 and j + 3, and its limit pulse at
  // j + 3, so it is judged three edges after it was taken
  localparam longint GAIN_JUDGE = 3;
  localparam longint GAIN_DEPTH = 8;

  // ==========================================================================
  // Cover groups
  // ==========================================================================
  // Energy of a gamma decision on a tracked channel against the windows, and
  // decisions in a window that the loop must not count
  covergroup cg_gain_window with function sample (int position);
    cp_position: coverpoint position {
      bins low_window  = {GAIN_POS_LOW};
      bins high_window = {GAIN_POS_HIGH};
      bins below_both  = {GAIN_POS_BELOW};
      bins above_both  = {GAIN_POS_ABOVE};
      bins low_start   = {GAIN_POS_LOW_START};
      bins low_end     = {GAIN_POS_LOW_END};
      bins high_start  = {GAIN_POS_HIGH_START};
      bins high_end    = {GAIN_POS_HIGH_END};
      bins first_below = {GAIN_POS_FIRST_BELOW};
      bins first_above = {GAIN_POS_FIRST_ABOVE};
      bins not_gamma   = {GAIN_POS_NOT_GAMMA};
      bins not_enabled = {GAIN_POS_NOT_ENABLED};
    }
  endgroup

  covergroup cg_gain_step with function sample (int kind);
    cp_kind: coverpoint kind {
      bins up_step          = {GAIN_STEP_UP};
      bins down_step        = {GAIN_STEP_DOWN};
      bins sum_plus_k       = {GAIN_STEP_PLUS_K};
      bins sum_minus_k      = {GAIN_STEP_MINUS_K};
      bins plus_k_at_min    = {GAIN_STEP_PLUS_K_AT_MIN};
      bins minus_k_at_min   = {GAIN_STEP_MINUS_K_AT_MIN};
      bins cut_short_up     = {GAIN_STEP_CUT_UP};
      bins cut_short_down   = {GAIN_STEP_CUT_DOWN};
      bins stopped_up       = {GAIN_STEP_STOP_UP};
      bins stopped_down     = {GAIN_STEP_STOP_DOWN};
      bins outside_toward   = {GAIN_STEP_OUTSIDE_TOWARD};
      bins outside_away     = {GAIN_STEP_OUTSIDE_AWAY};
      bins adjacent_edges   = {GAIN_STEP_ADJACENT};
      bins adjacent_counted = {GAIN_STEP_ADJACENT_BOTH};
    }
  endgroup

  // Each write refused for one reason alone
  covergroup cg_gain_refusal with function sample (int refusal);
    cp_refusal: coverpoint refusal {
      bins ctrl_running      = {GAIN_REFUSE_CTRL_RUNNING};
      bins edge_running      = {GAIN_REFUSE_EDGE_RUNNING};
      bins half_running      = {GAIN_REFUSE_HALF_RUNNING};
      bins weight_running    = {GAIN_REFUSE_WEIGHT_RUNNING};
      bins threshold_running = {GAIN_REFUSE_THRESHOLD_RUNNING};
      bins step_running      = {GAIN_REFUSE_STEP_RUNNING};
      bins edge_below_range  = {GAIN_REFUSE_EDGE_BELOW};
      bins edge_above_range  = {GAIN_REFUSE_EDGE_ABOVE};
      bins half_zero         = {GAIN_REFUSE_HALF_ZERO};
      bins half_below_range  = {GAIN_REFUSE_HALF_BELOW};
      bins half_above_range  = {GAIN_REFUSE_HALF_ABOVE};
      bins low_weight_zero   = {GAIN_REFUSE_LOW_ZERO};
      bins high_weight_zero  = {GAIN_REFUSE_HIGH_ZERO};
      bins weight_above_k    = {GAIN_REFUSE_WEIGHT_ABOVE_K};
      bins k_below_weights   = {GAIN_REFUSE_K_BELOW_WEIGHT};
      bins k_above_max       = {GAIN_REFUSE_K_ABOVE_MAX};
      bins step_zero         = {GAIN_REFUSE_STEP_ZERO};
      bins live_write        = {GAIN_REFUSE_LIVE_WRITE};
    }
  endgroup

  covergroup cg_gain_command with function sample (int kind);
    cp_kind: coverpoint kind {
      bins reload_moved_gain  = {GAIN_CMD_RELOAD_GAIN};
      bins reload_accumulator = {GAIN_CMD_RELOAD_ACCUM};
      bins edge_clear         = {GAIN_CMD_EDGE_CLEAR};
      bins half_clear         = {GAIN_CMD_HALF_CLEAR};
      bins weight_clear       = {GAIN_CMD_WEIGHT_CLEAR};
      bins threshold_clear    = {GAIN_CMD_THRESHOLD_CLEAR};
      bins enable_clear       = {GAIN_CMD_ENABLE_CLEAR};
      bins limit_flag_clear   = {GAIN_CMD_LIMIT_CLEAR};
      bins limit_cause        = {GAIN_CMD_LIMIT_CAUSE};
    }
  endgroup

  cg_gain_window  u_window = new;
  cg_gain_step    u_step = new;
  cg_gain_refusal u_refusal = new;
  cg_gain_command u_command = new;

  // ==========================================================================
  // Ports as sampled at each edge
  // ==========================================================================
  decision_t                                           gain_decision_q;
  gain_cfg_t                                           gain_cfg_q;
  logic          [NUM_CHANNELS-1:0][GAIN_VALUE_W-1:0] gain_base_q;
  logic          [NUM_CHANNELS-1:0][GAIN_VALUE_W-1:0] gain_value_q;
  logic          [NUM_CHANNELS-1:0][GAIN_ACCUM_W-1:0] gain_accum_q;
  logic          [NUM_CHANNELS-1:0]                   gain_limit_q;
  logic                                                gain_busy_q;
  logic                                                gain_setup_q;
  logic                                                gain_done_q;
  logic                                                gain_write_q;
  logic          [  APB_ADDR_W-1:0]                    gain_addr_q;
  logic          [  APB_DATA_W-1:0]                    gain_wdata_q;
  logic          [APB_DATA_W/8-1:0]                    gain_strb_q;
  logic          [  APB_DATA_W-1:0]                    gain_rdata_q;
  logic                                                gain_error_q;

  always @(posedge cm_tb.clk) begin
    gain_decision_q <= cm_tb.u_dut.u_gain.tree_gain_decision_i;
    gain_cfg_q      <= cm_tb.u_dut.u_gain.regs_gain_cfg_i;
    gain_base_q     <= cm_tb.u_dut.u_gain.regs_gain_base_i;
    gain_value_q    <= cm_tb.u_dut.u_gain.gain_all_gain_o;
    gain_accum_q    <= cm_tb.u_dut.u_gain.gain_regs_accum_o;
    gain_limit_q    <= cm_tb.u_dut.u_regs.gain_regs_limit_i;
    gain_busy_q     <= cm_tb.u_dut.u_regs.regs_all_global_o.run === 1'b1 ||
                       cm_tb.u_dut.u_regs.gain_regs_busy_i === 1'b1 ||
                       cm_tb.u_dut.u_regs.front_regs_busy_i !== '0 ||
                       cm_tb.u_dut.u_regs.feat_regs_busy_i !== '0 ||
                       cm_tb.u_dut.u_regs.arb_regs_busy_i !== 1'b0 ||
                       cm_tb.u_dut.u_regs.tree_regs_busy_i !== 1'b0 ||
                       cm_tb.u_dut.u_regs.rel_regs_busy_i !== 1'b0 ||
                       cm_tb.u_dut.u_regs.fab_regs_busy_i !== 1'b0 ||
                       cm_tb.u_dut.u_regs.dma_regs_busy_i !== 1'b0 ||
                       cm_tb.u_dut.u_regs.hist_regs_clearing_i !== 1'b0;
    gain_setup_q    <= cm_tb.u_dut.u_regs.psel_i === 1'b1 && cm_tb.u_dut.u_regs.penable_i !== 1'b1;
    gain_done_q     <= cm_tb.u_dut.u_regs.psel_i === 1'b1 && cm_tb.u_dut.u_regs.penable_i === 1'b1 &&
                       cm_tb.u_dut.u_regs.pready_o === 1'b1;
    gain_write_q    <= cm_tb.u_dut.u_regs.pwrite_i;
    gain_addr_q     <= cm_tb.u_dut.u_regs.paddr_i;
    gain_wdata_q    <= cm_tb.u_dut.u_regs.pwdata_i;
    gain_strb_q     <= cm_tb.u_dut.u_regs.pstrb_i;
    gain_rdata_q    <= cm_tb.u_dut.u_regs.prdata_o;
    gain_error_q    <= cm_tb.u_dut.u_regs.pslverr_o;
  end

  // ==========================================================================
  // History of the last edges
  // ==========================================================================
  typedef struct {
    bit                                 filled;
    decision_t                          decision;
    gain_cfg_t                          cfg;
    logic [NUM_CHANNELS-1:0][GAIN_VALUE_W-1:0] base;
    logic [NUM_CHANNELS-1:0][GAIN_VALUE_W-1:0] gain;
    logic [NUM_CHANNELS-1:0][GAIN_ACCUM_W-1:0] accum;
    logic [NUM_CHANNELS-1:0]            limit;
    bit                                 busy;
  } gain_edge_t;

  gain_edge_t        gain_history[GAIN_DEPTH];
  logic [NUM_CHANNELS-1:0] gain_flags;
  longint            gain_setup_edge;
  bit                gain_setup_busy;
  bit                gain_setup_idle;

  function automatic void gain_cover_reset();
    foreach (gain_history[index]) gain_history[index].filled = 1'b0;
    gain_flags      = '0;
    gain_setup_edge = -1;
    gain_setup_busy = 1'b0;
    gain_setup_idle = 1'b0;
  endfunction

  function automatic int gain_slot(longint edge_k);
    return int'(edge_k % GAIN_DEPTH);
  endfunction

  function automatic longint gain_max(longint first, longint second);
    return first > second ? first : second;
  endfunction

  function automatic logic [31:0] gain_merge(logic [31:0] current, logic [31:0] data, logic [3:0] strobes);
    logic [31:0] merged;
    merged = current;
    for (int lane = 0; lane < 4; lane++) begin
      if (strobes[lane]) merged[8*lane+:8] = data[8*lane+:8];
    end
    return merged;
  endfunction

  function automatic bit gain_accum_moved(logic [NUM_CHANNELS-1:0][GAIN_ACCUM_W-1:0] accum);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (accum[ch] !== '0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Decisions
  // ==========================================================================
  function automatic bit gain_counted(decision_t decision, gain_cfg_t cfg, output bit in_window);
    longint energy;
    longint edge_energy;
    longint half;
    energy      = longint'($signed(decision.pulse.features[FEAT_ENERGY]));
    edge_energy = longint'(cfg.edge_energy);
    half        = longint'(cfg.half_width);
    in_window   = energy >= edge_energy - half && energy < edge_energy + half;
    return decision.valid === 1'b1 && decision.class_id == CLASS_GAMMA &&
           cfg.enable[decision.pulse.channel] === 1'b1;
  endfunction

  function automatic void gain_window(decision_t decision, gain_cfg_t cfg);
    longint energy;
    longint edge_energy;
    longint half;
    bit     in_window;
    energy      = longint'($signed(decision.pulse.features[FEAT_ENERGY]));
    edge_energy = longint'(cfg.edge_energy);
    half        = longint'(cfg.half_width);
    if (!gain_counted(decision, cfg, in_window)) begin
      if (decision.valid === 1'b1 && in_window) begin
        if (decision.class_id != CLASS_GAMMA && cfg.enable[decision.pulse.channel] === 1'b1) begin
          u_window.sample(GAIN_POS_NOT_GAMMA);
        end
        if (decision.class_id == CLASS_GAMMA && cfg.enable[decision.pulse.channel] !== 1'b1) begin
          u_window.sample(GAIN_POS_NOT_ENABLED);
        end
      end
      return;
    end
    if (energy < edge_energy - half) u_window.sample(GAIN_POS_BELOW);
    if (energy == edge_energy - half - 1) u_window.sample(GAIN_POS_FIRST_BELOW);
    if (energy == edge_energy - half) u_window.sample(GAIN_POS_LOW_START);
    if (energy >= edge_energy - half && energy < edge_energy) u_window.sample(GAIN_POS_LOW);
    if (energy == edge_energy - 1) u_window.sample(GAIN_POS_LOW_END);
    if (energy == edge_energy) u_window.sample(GAIN_POS_HIGH_START);
    if (energy >= edge_energy && energy < edge_energy + half) u_window.sample(GAIN_POS_HIGH);
    if (energy == edge_energy + half - 1) u_window.sample(GAIN_POS_HIGH_END);
    if (energy == edge_energy + half) u_window.sample(GAIN_POS_FIRST_ABOVE);
    if (energy >= edge_energy + half) u_window.sample(GAIN_POS_ABOVE);
  endfunction

  // The step of a counted decision taken at edge j, judged from the A and G
  // that the unit shows before and after it
  function automatic void gain_step(longint edge_j);
    gain_edge_t taken;
    decision_t  decision;
    gain_cfg_t  cfg;
    int         ch;
    bit         in_window;
    longint     energy;
    longint     addend;
    longint     sum;
    longint     threshold;
    longint     weight_max;
    longint     base;
    longint     lower;
    longint     upper;
    longint     gain_before;
    longint     step;
    taken    = gain_history[gain_slot(edge_j)];
    decision = taken.decision;
    cfg      = taken.cfg;
    if (!gain_counted(decision, cfg, in_window) || !in_window) return;
    ch          = int'(decision.pulse.channel);
    energy      = longint'($signed(decision.pulse.features[FEAT_ENERGY]));
    addend      = energy < longint'(cfg.edge_energy) ? longint'(cfg.low_weight) : -longint'(cfg.high_weight);
    sum         = longint'($signed(gain_history[gain_slot(edge_j + 1)].accum[ch])) + addend;
    threshold   = longint'(cfg.threshold);
    weight_max  = gain_max(longint'(cfg.low_weight), longint'(cfg.high_weight));
    base        = longint'(taken.base[ch]);
    lower       = gain_max(base - longint'(cfg.limit), 0);
    upper       = base + longint'(cfg.limit) > GAIN_VALUE_MAX ? GAIN_VALUE_MAX : base + longint'(cfg.limit);
    gain_before = longint'(gain_history[gain_slot(edge_j + 2)].gain[ch]);
    step        = longint'(cfg.step);

    if (sum == threshold) u_step.sample(GAIN_STEP_PLUS_K);
    if (sum == -threshold) u_step.sample(GAIN_STEP_MINUS_K);
    if (sum == threshold && threshold == weight_max) u_step.sample(GAIN_STEP_PLUS_K_AT_MIN);
    if (sum == -threshold && threshold == weight_max) u_step.sample(GAIN_STEP_MINUS_K_AT_MIN);

    if (sum >= threshold) begin
      u_step.sample(GAIN_STEP_UP);
      if (gain_before < upper && gain_before + step > upper) u_step.sample(GAIN_STEP_CUT_UP);
      if (gain_before == upper) u_step.sample(GAIN_STEP_STOP_UP);
      if (gain_before > upper) u_step.sample(GAIN_STEP_OUTSIDE_AWAY);
      if (gain_before < lower) u_step.sample(GAIN_STEP_OUTSIDE_TOWARD);
    end else if (sum <= -threshold) begin
      u_step.sample(GAIN_STEP_DOWN);
      if (gain_before > lower && gain_before - step < lower) u_step.sample(GAIN_STEP_CUT_DOWN);
      if (gain_before == lower) u_step.sample(GAIN_STEP_STOP_DOWN);
      if (gain_before < lower) u_step.sample(GAIN_STEP_OUTSIDE_AWAY);
      if (gain_before > upper) u_step.sample(GAIN_STEP_OUTSIDE_TOWARD);
    end
  endfunction

  // Two decisions of one channel taken at edges j - 1 and j
  function automatic void gain_adjacent(longint edge_j);
    gain_edge_t earlier;
    gain_edge_t later;
    bit         earlier_window;
    bit         later_window;
    earlier = gain_history[gain_slot(edge_j - 1)];
    later   = gain_history[gain_slot(edge_j)];
    if (!earlier.filled || earlier.decision.valid !== 1'b1 || later.decision.valid !== 1'b1) return;
    if (earlier.decision.pulse.channel != later.decision.pulse.channel) return;
    u_step.sample(GAIN_STEP_ADJACENT);
    if (gain_counted(earlier.decision, earlier.cfg, earlier_window) && earlier_window &&
        gain_counted(later.decision, later.cfg, later_window) && later_window) begin
      u_step.sample(GAIN_STEP_ADJACENT_BOTH);
    end
  endfunction

  // ==========================================================================
  // APB transfers
  // ==========================================================================
  // A refused loop setting, as the one reason that refused it, else none.
  // Range reasons count only with the block idle at every edge of the
  // transfer, and the running reason only with the value in range and the
  // block busy at every edge.
  function automatic int gain_refusal(int unsigned addr, logic [31:0] data, logic [3:0] strobes,
                                      gain_cfg_t cfg, bit busy, bit idle);
    logic [31:0] merged;
    longint      edge_energy;
    longint      half;
    longint      low_weight;
    longint      high_weight;
    longint      threshold;
    int          reasons[$];
    int          running;
    edge_energy = longint'(cfg.edge_energy);
    half        = longint'(cfg.half_width);
    low_weight  = longint'(cfg.low_weight);
    high_weight = longint'(cfg.high_weight);
    threshold   = longint'(cfg.threshold);
    case (addr)
      GAIN_CTRL_ADDR: running = GAIN_REFUSE_CTRL_RUNNING;
      GAIN_EDGE_ADDR: begin
        running     = GAIN_REFUSE_EDGE_RUNNING;
        merged      = gain_merge(32'(unsigned'(cfg.edge_energy)), data, strobes);
        edge_energy = longint'($signed(merged[FEATURE_W-1:0]));
        if (edge_energy - half < GAIN_ENERGY_MIN) reasons.push_back(GAIN_REFUSE_EDGE_BELOW);
        if (edge_energy + half > GAIN_ENERGY_MAX) reasons.push_back(GAIN_REFUSE_EDGE_ABOVE);
      end
      GAIN_HALF_ADDR: begin
        running = GAIN_REFUSE_HALF_RUNNING;
        merged  = gain_merge(32'(cfg.half_width), data, strobes);
        half    = longint'(merged[FEATURE_W-1:0]);
        if (half == 0) reasons.push_back(GAIN_REFUSE_HALF_ZERO);
        if (edge_energy - half < GAIN_ENERGY_MIN) reasons.push_back(GAIN_REFUSE_HALF_BELOW);
        if (edge_energy + half > GAIN_ENERGY_MAX) reasons.push_back(GAIN_REFUSE_HALF_ABOVE);
      end
      GAIN_WEIGHT_ADDR: begin
        running     = GAIN_REFUSE_WEIGHT_RUNNING;
        merged      = gain_merge({16'b0, cfg.high_weight, cfg.low_weight}, data, strobes);
        low_weight  = longint'(merged[7:0]);
        high_weight = longint'(merged[15:8]);
        if (low_weight == 0) reasons.push_back(GAIN_REFUSE_LOW_ZERO);
        if (high_weight == 0) reasons.push_back(GAIN_REFUSE_HIGH_ZERO);
        if (gain_max(low_weight, high_weight) > threshold) reasons.push_back(GAIN_REFUSE_WEIGHT_ABOVE_K);
      end
      GAIN_THRESHOLD_ADDR: begin
        running   = GAIN_REFUSE_THRESHOLD_RUNNING;
        merged    = gain_merge(32'(cfg.threshold), data, strobes);
        threshold = longint'(merged[15:0]);
        if (threshold < gain_max(low_weight, high_weight)) reasons.push_back(GAIN_REFUSE_K_BELOW_WEIGHT);
        if (threshold > longint'(GAIN_THRESHOLD_MAX)) reasons.push_back(GAIN_REFUSE_K_ABOVE_MAX);
      end
      GAIN_STEP_ADDR: begin
        running = GAIN_REFUSE_STEP_RUNNING;
        merged  = gain_merge({cfg.limit, cfg.step}, data, strobes);
        if (merged[15:0] == 0) reasons.push_back(GAIN_REFUSE_STEP_ZERO);
      end
      default: return GAIN_REFUSE_NONE;
    endcase
    if (reasons.size() == 0) return busy ? running : GAIN_REFUSE_NONE;
    if (reasons.size() == 1 && idle) return reasons[0];
    return GAIN_REFUSE_NONE;
  endfunction

  function automatic void gain_refused(gain_edge_t now);
    int unsigned addr;
    int          refusal;
    addr = int'(gain_addr_q);
    if (addr[1:0] != 0) return;
    if (addr >= GAIN_LIVE_ADDR && addr < GAIN_LIVE_ADDR + 4 * NUM_CHANNELS) begin
      u_refusal.sample(GAIN_REFUSE_LIVE_WRITE);
      return;
    end
    if (gain_setup_edge < 0) return;
    refusal = gain_refusal(addr, gain_wdata_q, gain_strb_q, now.cfg, gain_setup_busy && now.busy,
                           gain_setup_idle && !now.busy);
    if (refusal != GAIN_REFUSE_NONE) u_refusal.sample(refusal);
  endfunction

  function automatic void gain_accepted(gain_edge_t now);
    int unsigned   addr;
    logic [31:0]   merged;
    int            ch;
    channel_mask_t cleared;
    addr = int'(gain_addr_q);
    if (addr[1:0] != 0) return;
    case (addr)
      GAIN_EDGE_ADDR:      if (gain_accum_moved(now.accum)) u_command.sample(GAIN_CMD_EDGE_CLEAR);
      GAIN_HALF_ADDR:      if (gain_accum_moved(now.accum)) u_command.sample(GAIN_CMD_HALF_CLEAR);
      GAIN_WEIGHT_ADDR:    if (gain_accum_moved(now.accum)) u_command.sample(GAIN_CMD_WEIGHT_CLEAR);
      GAIN_THRESHOLD_ADDR: if (gain_accum_moved(now.accum)) u_command.sample(GAIN_CMD_THRESHOLD_CLEAR);
      GAIN_CTRL_ADDR: begin
        merged = gain_merge(32'(now.cfg.enable), gain_wdata_q, gain_strb_q);
        for (ch = 0; ch < NUM_CHANNELS; ch++) begin
          if (merged[ch] && !now.cfg.enable[ch] && now.accum[ch] !== '0) begin
            u_command.sample(GAIN_CMD_ENABLE_CLEAR);
          end
        end
      end
      GAIN_LIMIT_ADDR: begin
        merged  = gain_merge(32'(0), gain_wdata_q, gain_strb_q);
        cleared = merged[NUM_CHANNELS-1:0] & gain_flags;
        if (cleared != '0) u_command.sample(GAIN_CMD_LIMIT_CLEAR);
        gain_flags &= ~cleared;
      end
      default: begin
        if (addr >= CH_BASE && addr < CH_BASE + NUM_CHANNELS * CH_STRIDE &&
            (addr - CH_BASE) % CH_STRIDE == CH_ENERGY) begin
          ch     = int'((addr - CH_BASE) / CH_STRIDE);
          merged = gain_merge(32'(now.base[ch]), gain_wdata_q, gain_strb_q);
          if (now.gain[ch] !== merged[GAIN_VALUE_W-1:0]) u_command.sample(GAIN_CMD_RELOAD_GAIN);
          if (now.accum[ch] !== '0) u_command.sample(GAIN_CMD_RELOAD_ACCUM);
        end
      end
    endcase
  endfunction

  // ==========================================================================
  // Each edge
  // ==========================================================================
  function automatic void gain_cover_edge(longint edge_k);
    gain_edge_t now;
    now.filled   = 1'b1;
    now.decision = gain_decision_q;
    now.cfg      = gain_cfg_q;
    now.base     = gain_base_q;
    now.gain     = gain_value_q;
    now.accum    = gain_accum_q;
    now.limit    = gain_limit_q;
    now.busy     = gain_busy_q;
    gain_history[gain_slot(edge_k)] = now;

    if (now.decision.valid === 1'b1) begin
      gain_window(now.decision, now.cfg);
      gain_adjacent(edge_k);
    end
    if (edge_k >= GAIN_JUDGE) begin
      bit complete;
      complete = 1'b1;
      for (longint edge_j = edge_k - GAIN_JUDGE; edge_j <= edge_k; edge_j++) begin
        if (!gain_history[gain_slot(edge_j)].filled) complete = 1'b0;
      end
      if (complete) gain_step(edge_k - GAIN_JUDGE);
    end

    // Transfer of this edge, busy and idle judged over all of its edges
    if (gain_setup_q) begin
      gain_setup_edge = edge_k;
      gain_setup_busy = now.busy;
      gain_setup_idle = !now.busy;
    end else if (gain_setup_edge >= 0) begin
      gain_setup_busy &= now.busy;
      gain_setup_idle &= !now.busy;
    end
    if (gain_done_q && gain_write_q === 1'b1 && gain_error_q === 1'b1) gain_refused(now);
    if (gain_done_q && gain_write_q === 1'b1 && gain_error_q === 1'b0) gain_accepted(now);
    if (gain_done_q && gain_write_q === 1'b0 && gain_error_q === 1'b0 && int'(gain_addr_q) == REG_IRQ_STATUS &&
        gain_rdata_q[GAIN_LIMIT_CAUSE] === 1'b1) begin
      u_command.sample(GAIN_CMD_LIMIT_CAUSE);
    end
    if (gain_done_q) gain_setup_edge = -1;

    // A flag set at the edge of its clearing write stays set
    gain_flags |= now.limit;
  endfunction

  initial begin : p_gain_cover
    gain_cover_reset();
    forever begin
      @(posedge cm_tb.clk);
      #(AT_CHECK + 4);
      if (tb_in_reset || tb_edge < 0) gain_cover_reset();
      else gain_cover_edge(tb_edge);
    end
  end
`endif

endmodule
