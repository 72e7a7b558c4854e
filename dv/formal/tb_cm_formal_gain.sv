// ============================================================================
// tb_cm_formal_gain.sv : gain tracking harness with its own reference
// ============================================================================

// The harness reads the energy, channel and class of a decision, and the low
// bits of the masks
/* verilator lint_off UNUSEDSIGNAL */
module tb_cm_formal_gain
  import cm_pkg::*;
#(
    parameter int unsigned NUM_CHAN = 4
)
`ifdef FORMAL
(
    input logic                                         clk_i,
    input decision_t                                    env_decision_i,
    input logic          [NUM_CHAN-1:0][GAIN_VALUE_W-1:0] env_base_i,
    input gain_cfg_t                                    env_cfg_i,
    input gain_command_t                                env_command_i
);
`else
();
  logic                                  clk_i;
  decision_t                             env_decision_i;
  logic      [NUM_CHAN-1:0][GAIN_VALUE_W-1:0] env_base_i;
  gain_cfg_t                             env_cfg_i;
  gain_command_t                         env_command_i;
`endif

  localparam int unsigned CHAN_W   = $clog2(NUM_CHAN);
  localparam int unsigned ENERGY_W = FEATURE_W + 2;
  localparam int unsigned WIDE_W   = GAIN_VALUE_W + 2;

  // Lags of the outputs behind the edge t_d of a decision. The decision
  // register of the engine is loaded at t_d, so the harness samples the
  // valid one edge later, and each output lags that edge by its stages.
  localparam int unsigned SAMPLE_LAG   = 1;
  localparam int unsigned ACCUM_LAG    = 3;
  localparam int unsigned GAIN_LAG     = 4;
  localparam int unsigned LIMIT_LAG    = 4;
  localparam int unsigned ACCUM_STAGES = ACCUM_LAG - SAMPLE_LAG;
  localparam int unsigned GAIN_STAGES  = GAIN_LAG - SAMPLE_LAG;
  localparam int unsigned LIMIT_STAGES = LIMIT_LAG - SAMPLE_LAG;

  localparam logic signed [  WIDE_W-1:0] GAIN_TOP   = WIDE_W'((1 << GAIN_VALUE_W) - 1);
  localparam logic signed [ENERGY_W-1:0] ENERGY_MIN = -ENERGY_W'(1 << (FEATURE_W - 1));
  localparam logic signed [ENERGY_W-1:0] ENERGY_MAX = ENERGY_W'((1 << (FEATURE_W - 1)) - 1);

  // ==========================================================================
  // Reset
  // ==========================================================================
  // The proof asserts reset in the first cycle only, from an initialized
  // flop. Simulation resets at the start of every run.
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  assign rst_n = !first_q;
`endif

  // ==========================================================================
  // Unit
  // ==========================================================================
  logic [NUM_CHAN-1:0][GAIN_VALUE_W-1:0] gain;
  logic [NUM_CHAN-1:0][GAIN_ACCUM_W-1:0] accum;
  logic [NUM_CHAN-1:0]                   limit;
  logic                                  busy;

  cm_gain #(
      .NUM_CHAN(NUM_CHAN)
  ) u_gain (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .tree_gain_decision_i(env_decision_i),
      .regs_gain_base_i    (env_base_i),
      .regs_gain_cfg_i     (env_cfg_i),
      .regs_gain_command_i (env_command_i),
      .gain_all_gain_o     (gain),
      .gain_regs_accum_o   (accum),
      .gain_regs_limit_o   (limit),
      .gain_regs_busy_o    (busy)
  );

  // ==========================================================================
  // Windows and bounds
  // ==========================================================================
  logic                       presented;
  logic        [  CHAN_W-1:0] channel;
  logic signed [ENERGY_W-1:0] energy;
  logic signed [ENERGY_W-1:0] edge_energy;
  logic signed [ENERGY_W-1:0] half_width;
  logic signed [  WIDE_W-1:0] low_weight;
  logic signed [  WIDE_W-1:0] high_weight;
  logic signed [  WIDE_W-1:0] threshold;
  logic signed [  WIDE_W-1:0] step;
  logic signed [  WIDE_W-1:0] base;
  logic signed [  WIDE_W-1:0] lower;
  logic signed [  WIDE_W-1:0] upper;
  logic        [NUM_CHAN-1:0] enable;
  logic                       counted;
  logic                       in_low;
  logic                       in_high;

  assign presented   = env_decision_i.valid;
  assign channel     = CHAN_W'(env_decision_i.pulse.channel);
  assign energy      = ENERGY_W'($signed(env_decision_i.pulse.features[FEAT_ENERGY]));
  assign edge_energy = ENERGY_W'($signed(env_cfg_i.edge_energy));
  assign half_width  = $signed({2'b00, env_cfg_i.half_width});
  assign low_weight  = $signed(WIDE_W'(env_cfg_i.low_weight));
  assign high_weight = $signed(WIDE_W'(env_cfg_i.high_weight));
  assign threshold   = $signed(WIDE_W'(env_cfg_i.threshold));
  assign step        = $signed(WIDE_W'(env_cfg_i.step));
  assign base        = $signed(WIDE_W'(env_base_i[channel]));

  assign enable  = env_cfg_i.enable[NUM_CHAN-1:0];
  assign counted = presented && env_decision_i.class_id == CLASS_GAMMA && enable[channel];
  assign in_low  = counted && energy >= edge_energy - half_width && energy < edge_energy;
  assign in_high = counted && energy >= edge_energy && energy < edge_energy + half_width;

  always_comb begin
    lower = base - $signed(WIDE_W'(env_cfg_i.limit));
    if (lower < 0) lower = '0;
    upper = base + $signed(WIDE_W'(env_cfg_i.limit));
    if (upper > GAIN_TOP) upper = GAIN_TOP;
  end

  // ==========================================================================
  // Decisions in flight
  // ==========================================================================
  // presented_q[n] holds the valid of the decision sampled n + 1 edges ago,
  // windowed_q[n] whether it was counted in a window, and channel_q[n] its
  // channel. Busy is high at the edge that samples a decision. It must stay
  // high to the edge after the gain write of every decision that can change
  // A or G, and may drop earlier for one that cannot.
  logic [GAIN_STAGES-1:0]             presented_q;
  logic [GAIN_STAGES-1:0]             windowed_q;
  logic [GAIN_STAGES-1:0][CHAN_W-1:0] channel_q;
  logic                               flight;
  logic                               updating;

  assign flight   = presented_q != '0;
  assign updating = windowed_q != '0;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      presented_q <= '0;
      windowed_q  <= '0;
    end else begin
      presented_q <= {presented_q[GAIN_STAGES-2:0], presented};
      windowed_q  <= {windowed_q[GAIN_STAGES-2:0], in_low || in_high};
    end
  end

  always_ff @(posedge clk_i) begin
    channel_q <= {channel_q[GAIN_STAGES-2:0], channel};
  end

  // ==========================================================================
  // Reference loop
  // ==========================================================================
  // Each decision updates the channel's A and G at the edge that samples it,
  // one at a time. A command acts at the edge that samples it.
  logic        [NUM_CHAN-1:0][GAIN_ACCUM_W-1:0] ref_accum_q;
  logic        [NUM_CHAN-1:0][GAIN_VALUE_W-1:0] ref_gain_q;
  logic signed [  WIDE_W-1:0]                   old_accum;
  logic signed [  WIDE_W-1:0]                   old_gain;
  logic signed [  WIDE_W-1:0]                   sum;
  logic signed [  WIDE_W-1:0]                   new_accum;
  logic signed [  WIDE_W-1:0]                   new_gain;
  logic                                         step_up;
  logic                                         step_down;
  logic                                         limited;

  always_comb begin
    old_accum = WIDE_W'($signed(ref_accum_q[channel]));
    old_gain  = $signed(WIDE_W'(ref_gain_q[channel]));

    // Accumulator
    sum = old_accum;
    if (in_low) sum = old_accum + low_weight;
    if (in_high) sum = old_accum - high_weight;
    step_up   = (in_low || in_high) && sum >= threshold;
    step_down = (in_low || in_high) && sum <= -threshold;
    new_accum = sum;
    if (step_up) new_accum = sum - threshold;
    if (step_down) new_accum = sum + threshold;

    // Step and bounds
    new_gain = old_gain;
    limited  = 1'b0;
    if (step_up) begin
      if (old_gain < upper) begin
        new_gain = old_gain + step > upper ? upper : old_gain + step;
        limited  = old_gain + step > upper;
      end else begin
        limited = 1'b1;
      end
    end
    if (step_down) begin
      if (old_gain > lower) begin
        new_gain = old_gain - step < lower ? lower : old_gain - step;
        limited  = old_gain - step < lower;
      end else begin
        limited = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ref_accum_q <= '0;
      ref_gain_q  <= {NUM_CHAN{GAIN_RESET}};
    end else begin
      if (presented) begin
        ref_accum_q[channel] <= GAIN_ACCUM_W'(new_accum);
        ref_gain_q[channel]  <= GAIN_VALUE_W'(new_gain);
      end
      for (int ch = 0; ch < NUM_CHAN; ch++) begin
        if (env_command_i.reload[ch]) begin
          ref_accum_q[ch] <= '0;
          ref_gain_q[ch]  <= env_base_i[ch];
        end else if (env_command_i.clear[ch]) begin
          ref_accum_q[ch] <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // Reference at the lags of the outputs
  // ==========================================================================
  // Stage n holds the reference of n + 1 edges ago. A command reaches every
  // stage at once, because it comes only while no decision is in flight.
  logic [ACCUM_STAGES-2:0][NUM_CHAN-1:0][GAIN_ACCUM_W-1:0] lag_accum_q;
  logic [ GAIN_STAGES-2:0][NUM_CHAN-1:0][GAIN_VALUE_W-1:0] lag_gain_q;
  logic [LIMIT_STAGES-1:0][NUM_CHAN-1:0]                   lag_limit_q;
  logic [NUM_CHAN-1:0]                                  limit_now;

  always_comb begin
    limit_now = '0;
    limit_now[channel] = presented && limited;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      lag_accum_q <= '0;
      lag_gain_q  <= {(GAIN_STAGES - 1) * NUM_CHAN{GAIN_RESET}};
      lag_limit_q <= '0;
    end else begin
      lag_limit_q <= {lag_limit_q[LIMIT_STAGES-2:0], limit_now};
      for (int ch = 0; ch < NUM_CHAN; ch++) begin
        for (int stage = 0; stage < ACCUM_STAGES - 1; stage++) begin
          if (env_command_i.reload[ch] || env_command_i.clear[ch]) begin
            lag_accum_q[stage][ch] <= '0;
          end else begin
            lag_accum_q[stage][ch] <= stage == 0 ? ref_accum_q[ch] : lag_accum_q[stage-1][ch];
          end
        end
        for (int stage = 0; stage < GAIN_STAGES - 1; stage++) begin
          if (env_command_i.reload[ch]) begin
            lag_gain_q[stage][ch] <= env_base_i[ch];
          end else begin
            lag_gain_q[stage][ch] <= stage == 0 ? ref_gain_q[ch] : lag_gain_q[stage-1][ch];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // At most one decision per edge, on a channel of the proof, none in the
  // reset cycle. The settings and G_0 keep the ranges of the specification
  // and change only at an edge with no decision in flight or presented.
  // Commands come only while busy is low and no decision is presented.
  gain_cfg_t                                  cfg_q;
  logic        [NUM_CHAN-1:0][GAIN_VALUE_W-1:0] base_q;
  logic signed [ENERGY_W-1:0]                 window_low;
  logic signed [ENERGY_W-1:0]                 window_high;
  logic                                       commanded;
  logic                                       in_range;
  logic                                       stable;
  logic                                       quiet;

  always_ff @(posedge clk_i) begin
    cfg_q  <= env_cfg_i;
    base_q <= env_base_i;
  end

  assign window_low  = edge_energy - half_width;
  assign window_high = edge_energy + half_width;
  assign commanded   = env_command_i != '0;
  assign in_range    = env_cfg_i.half_width != '0 && window_low >= ENERGY_MIN && window_high <= ENERGY_MAX &&
                       env_cfg_i.low_weight != '0 && env_cfg_i.high_weight != '0 &&
                       env_cfg_i.threshold >= GAIN_THRESHOLD_W'(env_cfg_i.low_weight) &&
                       env_cfg_i.threshold >= GAIN_THRESHOLD_W'(env_cfg_i.high_weight) &&
                       env_cfg_i.threshold <= GAIN_THRESHOLD_W'(GAIN_THRESHOLD_MAX) && env_cfg_i.step != '0;
  assign stable      = !(flight || presented) || (env_cfg_i == cfg_q && env_base_i == base_q);
  assign quiet       = !commanded || (!busy && !presented);

  // ==========================================================================
  // Reachability events
  // ==========================================================================
  // Each event of the reference is delayed to the edge where the outputs
  // show it
  logic [GAIN_STAGES-1:0] up_q;
  logic [GAIN_STAGES-1:0] down_q;
  logic [GAIN_STAGES-1:0] short_up_q;
  logic [GAIN_STAGES-1:0] short_down_q;
  logic [GAIN_STAGES-1:0] stop_up_q;
  logic [GAIN_STAGES-1:0] stop_down_q;
  logic [GAIN_STAGES-1:0] accum_top_q;
  logic [GAIN_STAGES-1:0] accum_bottom_q;
  logic                reload_q;
  logic                clear_q;
  logic                stepped_twice;
  logic                reloaded;
  logic                cleared;

  logic [NUM_CHAN-1:0][GAIN_VALUE_W-1:0] gain_before_q;
  logic [NUM_CHAN-1:0][GAIN_ACCUM_W-1:0] accum_before_q;

  always_ff @(posedge clk_i) begin
    gain_before_q  <= gain;
    accum_before_q <= accum;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      up_q           <= '0;
      down_q         <= '0;
      short_up_q     <= '0;
      short_down_q   <= '0;
      stop_up_q      <= '0;
      stop_down_q    <= '0;
      accum_top_q    <= '0;
      accum_bottom_q <= '0;
      reload_q       <= 1'b0;
      clear_q        <= 1'b0;
    end else begin
      up_q           <= {up_q[GAIN_STAGES-2:0], presented && step_up};
      down_q         <= {down_q[GAIN_STAGES-2:0], presented && step_down};
      short_up_q     <= {short_up_q[GAIN_STAGES-2:0], presented && step_up && old_gain < upper && limited};
      short_down_q   <= {short_down_q[GAIN_STAGES-2:0], presented && step_down && old_gain > lower && limited};
      stop_up_q      <= {stop_up_q[GAIN_STAGES-2:0], presented && step_up && old_gain >= upper};
      stop_down_q    <= {stop_down_q[GAIN_STAGES-2:0], presented && step_down && old_gain <= lower};
      accum_top_q    <= {accum_top_q[GAIN_STAGES-2:0], presented && new_accum == threshold - 1};
      accum_bottom_q <= {accum_bottom_q[GAIN_STAGES-2:0], presented && new_accum == 1 - threshold};
      reload_q       <= env_command_i.reload[NUM_CHAN-1:0] != '0;
      clear_q        <= env_command_i.clear[NUM_CHAN-1:0] != '0;
    end
  end

  assign stepped_twice = (up_q[GAIN_STAGES-1] || down_q[GAIN_STAGES-1]) && (up_q[GAIN_STAGES-2] || down_q[GAIN_STAGES-2]) &&
                         channel_q[GAIN_STAGES-1] == channel_q[GAIN_STAGES-2];
  assign reloaded      = reload_q && gain != gain_before_q;
  assign cleared       = clear_q && !reload_q && accum != accum_before_q;

`ifdef FORMAL
  always_comb begin
    if (!rst_n) begin
      assume (!presented);
      assume (!commanded);
    end
    if (presented) assume (32'(env_decision_i.pulse.channel) < NUM_CHAN);
    assume (in_range);
    assume (stable);
    assume (quiet);
  end

  // ==========================================================================
  // Proved properties
  // ==========================================================================
  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_channel
    ap_accum :
    assert property (@(posedge clk_i) !rst_n || accum[ch] == lag_accum_q[ACCUM_STAGES-2][ch]);
    ap_gain :
    assert property (@(posedge clk_i) !rst_n || gain[ch] == lag_gain_q[GAIN_STAGES-2][ch]);
    ap_limit :
    assert property (@(posedge clk_i) !rst_n || limit[ch] == lag_limit_q[LIMIT_STAGES-1][ch]);
  end

  ap_busy_update :
  assert property (@(posedge clk_i) !rst_n || !(presented || updating) || busy);
  ap_busy_flight :
  assert property (@(posedge clk_i) !rst_n || !busy || presented || flight);

  // ==========================================================================
  // Reachability
  // ==========================================================================
  cp_step_up :
  cover property (@(posedge clk_i) rst_n && up_q[GAIN_STAGES-1]);
  cp_step_down :
  cover property (@(posedge clk_i) rst_n && down_q[GAIN_STAGES-1]);
  cp_short_upper :
  cover property (@(posedge clk_i) rst_n && short_up_q[GAIN_STAGES-1]);
  cp_short_lower :
  cover property (@(posedge clk_i) rst_n && short_down_q[GAIN_STAGES-1]);
  cp_stop_upper :
  cover property (@(posedge clk_i) rst_n && stop_up_q[GAIN_STAGES-1]);
  cp_stop_lower :
  cover property (@(posedge clk_i) rst_n && stop_down_q[GAIN_STAGES-1]);
  cp_stepped_twice :
  cover property (@(posedge clk_i) rst_n && stepped_twice);
  cp_accum_top :
  cover property (@(posedge clk_i) rst_n && accum_top_q[ACCUM_STAGES-1]);
  cp_accum_bottom :
  cover property (@(posedge clk_i) rst_n && accum_bottom_q[ACCUM_STAGES-1]);
  cp_reload :
  cover property (@(posedge clk_i) rst_n && reloaded);
  cp_clear :
  cover property (@(posedge clk_i) rst_n && cleared);

`else
  // ==========================================================================
  // Simulation environment
  // ==========================================================================
  // The driver below must keep to the environment of the proof
  am_channel :
  assume property (@(posedge clk_i) disable iff (!rst_n) presented |-> 32'(env_decision_i.pulse.channel) < NUM_CHAN);

  am_range :
  assume property (@(posedge clk_i) disable iff (!rst_n) in_range);

  am_stable :
  assume property (@(posedge clk_i) disable iff (!rst_n) stable);

  am_quiet :
  assume property (@(posedge clk_i) disable iff (!rst_n) quiet);

  // ==========================================================================
  // Simulation properties
  // ==========================================================================
  for (genvar ch = 0; ch < NUM_CHAN; ch++) begin : g_channel
    as_accum :
    assert property (@(posedge clk_i) disable iff (!rst_n) accum[ch] == lag_accum_q[ACCUM_STAGES-2][ch]);

    as_gain :
    assert property (@(posedge clk_i) disable iff (!rst_n) gain[ch] == lag_gain_q[GAIN_STAGES-2][ch]);

    as_limit :
    assert property (@(posedge clk_i) disable iff (!rst_n) limit[ch] == lag_limit_q[LIMIT_STAGES-1][ch]);
  end

  as_busy_update :
  assert property (@(posedge clk_i) disable iff (!rst_n) presented || updating |-> busy);

  as_busy_flight :
  assert property (@(posedge clk_i) disable iff (!rst_n) busy |-> presented || flight);

  // ==========================================================================
  // Cover hit counts
  // ==========================================================================
  // The names follow the covers of the proof. Neither simulator reports
  // cover hits in the log, so the testbench counts them.
  localparam int unsigned NUM_COVERS = 11;
  localparam string COVER_NAME[NUM_COVERS] = '{
      "step_up",
      "step_down",
      "short_upper",
      "short_lower",
      "stop_upper",
      "stop_lower",
      "stepped_twice",
      "accum_top",
      "accum_bottom",
      "reload",
      "clear"
  };

  logic        [NUM_COVERS-1:0] cover_event;
  int unsigned                  hits         [NUM_COVERS];

  assign cover_event = {
    cleared,
    reloaded,
    accum_bottom_q[ACCUM_STAGES-1],
    accum_top_q[ACCUM_STAGES-1],
    stepped_twice,
    stop_down_q[GAIN_STAGES-1],
    stop_up_q[GAIN_STAGES-1],
    short_down_q[GAIN_STAGES-1],
    short_up_q[GAIN_STAGES-1],
    down_q[GAIN_STAGES-1],
    up_q[GAIN_STAGES-1]
  };

  initial begin
    for (int index = 0; index < NUM_COVERS; index++) hits[index] = 0;
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      for (int index = 0; index < NUM_COVERS; index++) begin
        if (cover_event[index]) hits[index] <= hits[index] + 1;
      end
    end
  end

  // ==========================================================================
  // Clock
  // ==========================================================================
  initial begin
    clk_i = 1'b0;
    forever #1 clk_i = ~clk_i;
  end

  // ==========================================================================
  // Settings
  // ==========================================================================
  // Small thresholds and limits make steps and bounds frequent. Some runs
  // place G_0 at the ends of the gain range or take any threshold.
  localparam int unsigned RUNS   = 8;
  localparam int unsigned CYCLES = 40000;
  localparam int unsigned GAP    = 6;

  function automatic gain_cfg_t random_settings(input int unsigned run);
    gain_cfg_t settings;
    int        half;
    int        center;
    settings.enable      = NUM_CHANNELS'($urandom());
    settings.enable[0]   = 1'b1;
    half                 = $urandom_range(8, 1);
    if ($urandom_range(3) == 0) half = $urandom_range(1 << 19, 1);
    center               = $urandom_range((1 << 20) - 1 - half, 0) - $urandom_range((1 << 20) - half, 0);
    settings.edge_energy = FEATURE_W'(center);
    settings.half_width  = FEATURE_W'(half);
    settings.low_weight  = GAIN_WEIGHT_W'($urandom_range(255, 1));
    settings.high_weight = GAIN_WEIGHT_W'($urandom_range(255, 1));
    if ($urandom_range(1) == 0) begin
      settings.low_weight  = GAIN_WEIGHT_W'($urandom_range(4, 1));
      settings.high_weight = GAIN_WEIGHT_W'($urandom_range(4, 1));
    end
    settings.threshold = GAIN_THRESHOLD_W'(settings.low_weight > settings.high_weight ?
                                           settings.low_weight : settings.high_weight);
    if (run % 4 == 3) begin
      settings.threshold = GAIN_THRESHOLD_W'($urandom_range(GAIN_THRESHOLD_MAX, settings.threshold));
    end else begin
      settings.threshold = settings.threshold + GAIN_THRESHOLD_W'($urandom_range(3));
    end
    settings.step  = GAIN_VALUE_W'($urandom_range(5, 1));
    settings.limit = GAIN_VALUE_W'($urandom_range(12));
    if ($urandom_range(3) == 0) begin
      settings.step  = GAIN_VALUE_W'($urandom_range(65535, 1));
      settings.limit = GAIN_VALUE_W'($urandom());
    end
    return settings;
  endfunction

  function automatic logic [GAIN_VALUE_W-1:0] random_base();
    case ($urandom_range(3))
      0: return GAIN_VALUE_W'($urandom_range(6));
      1: return GAIN_VALUE_W'(65535 - $urandom_range(6));
      default: return GAIN_VALUE_W'($urandom());
    endcase
  endfunction

  // ==========================================================================
  // Driver
  // ==========================================================================
  // Decisions come in bursts with gaps of GAP edges between them. Settings,
  // G_0 and commands change only in a gap, once the last decision has left
  // the pipeline. Energies fall mostly in or next to the two windows.
  int unsigned run;
  int unsigned offered;
  int unsigned commands;
  int unsigned burst_left;
  int unsigned quiet_edges;
  int unsigned load_percent;

  /* verilator lint_off WIDTHTRUNC */
  function automatic decision_t random_decision(input logic [CHAN_W-1:0] previous);
    decision_t next;
    int        low;
    int        span;
    next               = '0;
    next.valid         = $urandom_range(99) < load_percent;
    next.class_id      = $urandom_range(3) == 0 ? class_e'($urandom_range(3)) : CLASS_GAMMA;
    next.pulse.channel = $urandom_range(1) == 0 ? CHANNEL_W'(previous) : CHANNEL_W'($urandom_range(NUM_CHAN - 1));
    low                = int'($signed(env_cfg_i.edge_energy)) - int'(env_cfg_i.half_width) - 2;
    span               = 2 * int'(env_cfg_i.half_width) + 4;
    next.pulse.features[FEAT_ENERGY] = FEATURE_W'(low + int'($urandom_range(span - 1)));
    if ($urandom_range(7) == 0) next.pulse.features[FEAT_ENERGY] = FEATURE_W'($urandom());
    return next;
  endfunction
  /* verilator lint_on WIDTHTRUNC */

  // The new settings are compared with the old ones within the same edge
  gain_cfg_t next_settings;

  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      env_decision_i <= '0;
      env_command_i  <= '0;
      env_cfg_i      <= random_settings(run);
      for (int ch = 0; ch < NUM_CHAN; ch++) env_base_i[ch] <= random_base();
      burst_left  <= $urandom_range(300, 20);
      quiet_edges <= 0;
    end else begin
      env_decision_i <= '0;
      env_command_i  <= '0;
      if (burst_left != 0) begin
        env_decision_i <= random_decision(CHAN_W'(env_decision_i.pulse.channel));
        burst_left     <= burst_left - 1;
        quiet_edges    <= 0;
      end else begin
        quiet_edges <= quiet_edges + 1;
        // The cycle driven now is sampled GAIN_STAGES + 1 edges or more
        // after the last decision, so busy is low in it
        if (quiet_edges >= GAIN_STAGES) begin
          if ($urandom_range(2) == 0) begin
            env_command_i.reload[NUM_CHAN-1:0] <= NUM_CHAN'($urandom()) & NUM_CHAN'($urandom());
            env_command_i.clear[NUM_CHAN-1:0]  <= NUM_CHAN'($urandom());
            commands                           <= commands + 1;
          end

          // As the registers do, a new window, weight or threshold clears
          // every A and a new G_0 reloads its channel, in the same cycle
          if ($urandom_range(3) == 0) begin
            next_settings = random_settings(run);
            env_cfg_i <= next_settings;
            if (next_settings.edge_energy != env_cfg_i.edge_energy ||
                next_settings.half_width != env_cfg_i.half_width ||
                next_settings.low_weight != env_cfg_i.low_weight ||
                next_settings.high_weight != env_cfg_i.high_weight ||
                next_settings.threshold != env_cfg_i.threshold) begin
              env_command_i.clear[NUM_CHAN-1:0] <= '1;
            end
          end
          for (int ch = 0; ch < NUM_CHAN; ch++) begin
            if ($urandom_range(7) == 0) begin
              env_base_i[ch]            <= random_base();
              env_command_i.reload[ch] <= 1'b1;
            end
          end
        end
        if (quiet_edges >= GAP) burst_left <= $urandom_range(300, 1);
      end
      if (env_decision_i.valid) offered <= offered + 1;
    end
  end
  /* verilator lint_on BLKSEQ */

  // ==========================================================================
  // Run
  // ==========================================================================
  int unsigned seed;
  int unsigned missed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    offered  = 0;
    commands = 0;
    for (run = 0; run < RUNS; run++) begin
      load_percent = run % 2 == 0 ? 100 : $urandom_range(90, 20);
      rst_n        = 1'b1;
      #0.2 rst_n = 1'b0;
      repeat (3) @(posedge clk_i);
      rst_n <= 1'b1;
      repeat (CYCLES) @(posedge clk_i);
    end

    $display("decisions %0d, commands %0d", offered, commands);
    missed = 0;
    for (int index = 0; index < NUM_COVERS; index++) begin
      $display("cover %s hit %0d times", COVER_NAME[index], hits[index]);
      if (hits[index] == 0) missed++;
    end
    if (missed == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d covers not hit", missed);
    end
    $finish;
  end
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */
