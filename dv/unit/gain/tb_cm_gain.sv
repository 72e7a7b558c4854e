// ============================================================================
// tb_cm_gain.sv : gain tracking unit test against the model
// ============================================================================

module tb_cm_gain;

  import cm_pkg::*;

  // ==========================================================================
  // Reference model
  // ==========================================================================
  import "DPI-C" function void cm_gain_unit_reset();
  import "DPI-C" function void cm_gain_unit_config(
    input int enable_mask,
    input int edge_energy,
    input int half_width,
    input int low_weight,
    input int high_weight,
    input int threshold,
    input int step,
    input int limit
  );
  import "DPI-C" function void cm_gain_unit_base(
    input int ch,
    input int base
  );
  import "DPI-C" function void cm_gain_unit_command(
    input int reload_mask,
    input int clear_mask
  );
  import "DPI-C" function int cm_gain_unit_decision(
    input int ch,
    input int class_id,
    input int energy
  );
  import "DPI-C" function void cm_gain_unit_state(
    input  int ch,
    output int gain,
    output int accum
  );

  localparam int unsigned NUM_CHAN = NUM_CHANNELS;
  localparam int CHANNELS = int'(NUM_CHAN);

  // Port timing, in edges after the decision's edge t_d. The engine loads
  // its decision register at t_d, so the record is sampled at t_d + 1.
  localparam longint SAMPLE_LAG = 1;
  localparam longint ACCUM_LAG = 3;
  localparam longint GAIN_LAG = 4;
  localparam longint LIMIT_LAG = 4;
  localparam longint BUSY_FIRST = 1;
  localparam longint BUSY_LAST = 4;
  localparam longint RING = 16;

  // Ranges of the settings
  localparam int ENERGY_MIN = -(1 << 20);
  localparam int ENERGY_MAX = (1 << 20) - 1;
  localparam int HALF_MAX = (1 << 20) - 1;
  localparam int WEIGHT_MAX = 255;
  localparam int THRESHOLD_MAX = 32767;
  localparam int VALUE_MAX = 65535;
  localparam int RESET_GAIN = 256;
  localparam int ALL_CHANNELS = (1 << CHANNELS) - 1;

  // Channel patterns of a stream
  localparam int ANY = 0;
  localparam int SAME = 1;
  localparam int ALTERNATE = 2;

  // Energy choices
  localparam int NEAR = 0;
  localparam int LOW = 1;
  localparam int HIGH = 2;
  localparam int ENDS = 3;

  localparam longint WATCHDOG_CYCLES = 64'd20_000_000;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                                           clk;
  logic                                           rst_n;
  decision_t                                      decision;
  logic          [NUM_CHAN-1:0][GAIN_VALUE_W-1:0] base;
  gain_cfg_t                                      cfg;
  gain_command_t                                  command;
  logic          [NUM_CHAN-1:0][GAIN_VALUE_W-1:0] gain;
  logic          [NUM_CHAN-1:0][GAIN_ACCUM_W-1:0] accum;
  logic          [NUM_CHAN-1:0]                   limit;
  logic                                           busy;

  cm_gain #(
      .NUM_CHAN(NUM_CHAN)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .tree_gain_decision_i(decision),
      .regs_gain_base_i    (base),
      .regs_gain_cfg_i     (cfg),
      .regs_gain_command_i (command),
      .gain_all_gain_o     (gain),
      .gain_regs_accum_o   (accum),
      .gain_regs_limit_o   (limit),
      .gain_regs_busy_o    (busy)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Bench state
  // ==========================================================================
  // A decision between its edge and its last effect
  typedef struct {
    longint at;
    int     channel;
    int     class_id;
    int     energy;
    int     gain;
    bit     limit;
    bit     counts;
  } flight_t;

  flight_t     ring             [int'(RING)];
  longint      edge_count;
  bit          trace;
  int unsigned errors;
  int unsigned model_errors;
  int unsigned bench_errors;

  // Expected outputs and the settings seen at the last edge
  int          expected_gain    [  NUM_CHAN];
  int          expected_accum   [  NUM_CHAN];
  gain_cfg_t   seen_cfg;
  int          seen_base        [  NUM_CHAN];

  // Last decision of each channel, for reports
  longint      last_at          [  NUM_CHAN];
  int          last_class       [  NUM_CHAN];
  int          last_energy      [  NUM_CHAN];
  longint      last_step_at     [  NUM_CHAN];
  longint      previous_at;
  int          previous_channel;

  // Bench loop
  gain_cfg_t   shadow_cfg;
  int          shadow_base      [  NUM_CHAN];
  int          shadow_gain      [  NUM_CHAN];
  int          shadow_accum     [  NUM_CHAN];

  // Counts
  int unsigned decisions;
  int unsigned counted;
  int unsigned steps_up;
  int unsigned steps_down;
  int unsigned limit_events;
  int unsigned limits_stopped;
  int unsigned limits_cut;
  int unsigned exact_threshold;
  int unsigned adjacent_same;
  int unsigned adjacent_steps;
  int unsigned outside_steps;
  int unsigned comparisons;
  int unsigned gain_mismatches;
  int unsigned accum_mismatches;
  int unsigned limit_mismatches;
  int unsigned busy_mismatches;
  int unsigned busy_high;
  int unsigned busy_low;
  int unsigned commands;
  int unsigned far_clears;
  int unsigned configs;
  int unsigned resets;
  int unsigned flight_resets;
  int unsigned edge_hits        [         8];

  // ==========================================================================
  // Checks
  // ==========================================================================
  function automatic void check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      if (errors <= 20) begin
        $display("TEST FAILED at edge %0d: %s", edge_count, message);
      end
    end
  endfunction

  function automatic void fail(input string message);
    check(1'b0, message);
  endfunction

  function automatic void model_fail(input string message);
    model_errors++;
    fail({"model and bench disagree: ", message});
  endfunction

  // The stimulus broke a rule of the port contract
  function automatic void bench_fail(input string message);
    bench_errors++;
    fail({"stimulus: ", message});
  endfunction

  function automatic string last_text(input int ch);
    if (last_at[ch] < 0) begin
      return "no decision since reset";
    end
    return $sformatf(
        "last decision t_d %0d, class %0d, energy %0d", last_at[ch], last_class[ch], last_energy[ch]
    );
  endfunction

  function automatic string cfg_text(input gain_cfg_t value);
    return $sformatf(
        "enable %04h E_c %0d H %0d a %0d b %0d K %0d S %0d M %0d",
        value.enable,
        $signed(
            value.edge_energy
        ),
        value.half_width,
        value.low_weight,
        value.high_weight,
        value.threshold,
        value.step,
        value.limit
    );
  endfunction

  `include "tb_cm_gain_scoreboard.svh"

  `include "tb_cm_gain_stimulus.svh"

  `include "tb_cm_gain_tests.svh"

  // ==========================================================================
  // Sequence
  // ==========================================================================
  int unsigned seed;
  string       test_name;
  int          rounds;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    if (!$value$plusargs("rounds=%d", rounds)) begin
      rounds = 0;
    end
    void'($urandom(seed));
    trace            = $test$plusargs("trace");
    errors           = 0;
    model_errors     = 0;
    bench_errors     = 0;
    edge_count       = -1;
    decisions        = 0;
    counted          = 0;
    steps_up         = 0;
    steps_down       = 0;
    limit_events     = 0;
    limits_stopped   = 0;
    limits_cut       = 0;
    exact_threshold  = 0;
    adjacent_same    = 0;
    adjacent_steps   = 0;
    outside_steps    = 0;
    comparisons      = 0;
    gain_mismatches  = 0;
    accum_mismatches = 0;
    limit_mismatches = 0;
    busy_mismatches  = 0;
    busy_high        = 0;
    busy_low         = 0;
    commands         = 0;
    far_clears       = 0;
    configs          = 0;
    flight_resets    = 0;
    previous_channel = -1;
    foreach (edge_hits[i]) begin
      edge_hits[i] = 0;
    end
    cfg = make_config(
        0,
        int'($signed(
            GAIN_EDGE_RESET
        )),
        int'(GAIN_HALF_RESET),
        int'(GAIN_WEIGHT_RESET),
        int'(GAIN_WEIGHT_RESET),
        int'(GAIN_THRESHOLD_RESET),
        int'(GAIN_STEP_RESET),
        int'(GAIN_STEP_LIMIT_RESET)
    );
    for (int c = 0; c < CHANNELS; c++) begin
      base[c] = GAIN_RESET;
    end
    idle_ports();

    // Registers start from random values, so reset needs a falling edge
    rst_n = 1'b1;
    #0.2 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n  = 1'b1;
    resets = 0;
    idle(4);

    case (test_name)
      "random":   test_random((rounds > 0) ? rounds : 400);
      "adjacent": test_adjacent((rounds > 0) ? rounds : 100);
      "edges":    test_edges((rounds > 0) ? rounds : 400);
      "limits":   test_limits((rounds > 0) ? rounds : 80);
      "commands": test_commands((rounds > 0) ? rounds : 80);
      "busy":     test_busy((rounds > 0) ? rounds : 20000);
      default:    fail($sformatf("unknown test %s", test_name));
    endcase
    settle();
    idle(8);
    refresh_expected();

    // Summary
    check(decisions > 0 && counted > 0 && steps_up > 0 && steps_down > 0, $sformatf(
          "too little traffic: decisions %0d, counted %0d, steps up %0d, down %0d",
          decisions,
          counted,
          steps_up,
          steps_down
          ));
    $display("gain %s: decisions %0d, counted %0d, steps up %0d, down %0d", test_name, decisions,
             counted, steps_up, steps_down);
    $display(
        "gain %s: limit events %0d (cut short %0d, stopped %0d), steps from outside %0d, sums at +-K %0d",
        test_name, limit_events, limits_cut, limits_stopped, outside_steps, exact_threshold);
    $display("gain %s: adjacent decisions of one channel %0d, back-to-back steps %0d", test_name,
             adjacent_same, adjacent_steps);
    $display("gain %s: window points %0d %0d %0d %0d %0d %0d, range ends %0d %0d", test_name,
             edge_hits[0], edge_hits[1], edge_hits[2], edge_hits[3], edge_hits[4], edge_hits[5],
             edge_hits[6], edge_hits[7]);
    $display(
        "gain %s: commands %0d (clears far from 0 %0d), settings %0d, resets %0d (%0d in flight)",
        test_name, commands, far_clears, configs, resets, flight_resets);
    $display("gain %s: comparisons %0d over %0d edges, busy edges %0d, idle edges %0d", test_name,
             comparisons, edge_count, busy_high, busy_low);
    $display("gain %s: mismatches of G %0d, A %0d, limit %0d, busy %0d", test_name,
             gain_mismatches, accum_mismatches, limit_mismatches, busy_mismatches);
    $display("gain %s: model disagreements %0d, stimulus faults %0d", test_name, model_errors,
             bench_errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
