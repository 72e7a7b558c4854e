// ============================================================================
// tb_cm_tof.sv : time-of-flight unit test against the model
// ============================================================================

// Bin memory of one slot inside the unit, for presets and power-up contents
`ifndef TOF_BIN_MEMORY
`define TOF_BIN_MEMORY(slot) u_dut.g_slot[slot].u_slot.u_bins.u_ram.memory_q
`endif

module tb_cm_tof;

  import cm_pkg::*;

  // ==========================================================================
  // Reference model
  // ==========================================================================
  import "DPI-C" function void cm_tof_reset();
  import "DPI-C" function void cm_tof_strobe(
    input longint at_edge,
    input int     channel,
    input int     class_id,
    input int     fine
  );
  import "DPI-C" function void cm_tof_edge(input longint at_edge);
  import "DPI-C" function void cm_tof_run_start(input longint at_edge);
  import "DPI-C" function int cm_tof_write(
    input int          addr,
    input int unsigned data,
    input int          strb,
    input longint      at_edge,
    input longint      check_edge
  );
  import "DPI-C" function int cm_tof_cfg_error();
  import "DPI-C" function int cm_tof_refuse_window(
    input int          addr,
    input int unsigned data,
    input int          strb,
    input longint      first_edge,
    input longint      last_edge
  );
  import "DPI-C" function int unsigned cm_tof_status(input longint at_edge);
  import "DPI-C" function int unsigned cm_tof_register(input int addr);
  import "DPI-C" function int unsigned cm_tof_bin(
    input int slot,
    input int bin
  );
  import "DPI-C" function int unsigned cm_tof_bin_at(
    input int     slot,
    input int     bin,
    input longint at_edge
  );
  import "DPI-C" function void cm_tof_preset(
    input int          slot,
    input int          bin,
    input int unsigned value
  );
  import "DPI-C" function longint cm_tof_pairs(input int slot);
  import "DPI-C" function longint cm_tof_counted(input int slot);

  localparam int unsigned NUM_CHAN = NUM_CHANNELS;
  localparam int SLOTS = int'(TOF_SLOTS);
  localparam int BINS = int'(TOF_BINS);
  localparam longint unsigned VALUE_MAX = (64'd1 << TOF_VALUE_W) - 64'd1;
  localparam longint REACH = longint'(TOF_REACH);
  localparam int FINE_MIN = -256;
  localparam int FINE_MAX = 239;
  localparam longint DRAIN = longint'(TOF_DRAIN);
  localparam longint SWEEP = longint'(TOF_SWEEP);
  localparam longint HISTORY = 4096;
  localparam longint DEAD_EDGES = 17;
  localparam int READ_IDLE_LIMIT = 24;
  localparam int READ_LEGAL_LIMIT = 60;
  localparam longint READ_LOOKBACK = 64;
  localparam longint BIN_WINDOW = 1024;
  localparam longint SATURATE_EDGES = 8;
  localparam longint PAIR_HORIZON = 2200;
  localparam longint TEST_CYCLES = 64'd8_000_000;

  // Register offsets and status bits
  localparam int REG_CTRL = 'h300;
  localparam int REG_SLOT = 'h320;
  localparam int REG_WINDOW = 'h324;
  localparam int unsigned STATUS_STATE_MASK = 'h00F;
  localparam int unsigned STATUS_RESET = 'h3;
  localparam int STATUS_BUSY = 0;
  localparam int STATUS_CLEARING = 1;
  localparam int STATUS_PAIRING = 2;
  localparam int STATUS_DRAINING = 3;
  localparam int STATUS_SATURATED = 8;

  // Stimulus modes
  localparam int QUIET = 0;
  localparam int RANDOM = 1;
  localparam int LEGAL = 2;
  localparam int FIXED = 3;

  // Script entries
  localparam int SCRIPT_STROBE = 0;
  localparam int SCRIPT_RUN = 1;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                                    clk;
  logic                                    rst_n;
  logic         [NUM_CHAN-1:0]             neutron;
  logic         [NUM_CHAN-1:0]             gamma;
  logic         [NUM_CHAN-1:0]             pileup;
  logic         [NUM_CHAN-1:0]             saturated;
  logic         [NUM_CHAN-1:0][FINE_W-1:0] fine;
  logic         [ STAMP_W-1:0]             cycle;
  tof_cfg_t                                cfg;
  tof_command_t                            command;
  tof_read_t                               read_request;
  tof_rdata_t                              read_response;
  tof_status_t                             status;

  cm_tof #(
      .NUM_CHAN(NUM_CHAN)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .rel_tof_neutron_i  (neutron),
      .rel_tof_gamma_i    (gamma),
      .rel_tof_pileup_i   (pileup),
      .rel_tof_saturated_i(saturated),
      .rel_tof_fine_i     (fine),
      .time_tof_cycle_i   (cycle),
      .regs_tof_cfg_i     (cfg),
      .regs_tof_command_i (command),
      .regs_tof_read_i    (read_request),
      .tof_regs_rdata_o   (read_response),
      .tof_regs_status_o  (status)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // The cycle counter starts anywhere and steps at every edge
  initial begin
    cycle = STAMP_W'($urandom());
    forever begin
      @(negedge clk);
      cycle = cycle + 1'b1;
    end
  end

  // ==========================================================================
  // Bench state
  // ==========================================================================
  longint      edge_count;
  int unsigned errors;
  int unsigned model_errors;

  // Strobes of the next edge, a class code or -1, and their fine fields
  typedef struct {
    longint at;
    int     kind;
    int     channel;
    int     class_id;
    int     fine;
  } script_t;

  int              strobe_class    [NUM_CHAN];
  int              strobe_fine     [NUM_CHAN];
  int              strobe_mode;
  int              strobe_level;
  longint          strobe_spacing;
  int              fine_low;
  int              fine_high;
  bit              fine_unknown;
  longint          last_strobe     [NUM_CHAN];
  script_t         script          [       $];
  longint          disable_edge;
  longint          disabled_at;
  int              run_rate;
  int              noise_rate;

  // Writes
  longint          last_write_edge;
  bit              trace;
  int unsigned     writes_accepted;
  int unsigned     writes_refused;
  int unsigned     noise_writes;

  // Model status per edge
  bit              in_reset;
  int unsigned     state_ring      [ HISTORY];
  int unsigned     status_checks;

  // Read in flight
  bit              read_pending;
  bit              read_answered;
  int              read_slot;
  int              read_bin;
  longint          read_edge;
  longint unsigned read_floor;
  longint unsigned read_value;
  int unsigned     reads_idle;
  int unsigned     reads_busy;
  int unsigned     reads_clearing;
  int unsigned     bins_compared;
  int              latency_idle;
  int              latency_legal;
  int              latency_dense;
  bit              read_legal;

  `include "tb_cm_tof_scoreboard.svh"
  `include "tb_cm_tof_stimulus.svh"

  // The host sequence is a class, because Verilator copies a module task
  // that waits for the clock into every call site
  class tof_host;

    `include "tb_cm_tof_host.svh"
    `include "tb_cm_tof_tests_pairing.svh"
    `include "tb_cm_tof_tests_control.svh"

  endclass

  // ==========================================================================
  // Sequence
  // ==========================================================================
  int unsigned seed;
  string       test_name;
  tof_host     host;

  function automatic int slots_hit();
    int count;
    count = 0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int b = 0; b < BINS; b++) begin
        count += (bins_hit[s][b] != 0) ? 1 : 0;
      end
    end
    return count;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    void'($urandom(seed));
    trace             = $test$plusargs("trace");
    host              = new;
    errors            = 0;
    model_errors      = 0;
    edge_count        = -1;
    in_reset          = 1'b0;
    status_checks     = 0;
    reads_idle        = 0;
    reads_busy        = 0;
    reads_clearing    = 0;
    bins_compared     = 0;
    latency_idle      = 0;
    latency_legal     = 0;
    latency_dense     = 0;
    read_pending      = 1'b0;
    read_answered     = 1'b0;
    read_legal        = 1'b1;
    writes_accepted   = 0;
    writes_refused    = 0;
    noise_writes      = 0;
    last_write_edge   = -2;
    pairs_total       = 0;
    pairs_counted     = 0;
    pairs_same_edge   = 0;
    pairs_saturating  = 0;
    run_starts_seen   = 0;
    brute_on          = 1'b0;
    host.idle_edge    = -1;
    host.busy_before  = 1'b0;
    host.busy_earlier = 1'b0;
    host.runs_done    = 0;
    host.bound_pairs  = 0;
    foreach (density_edges[d]) begin
      density_edges[d] = 0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      brute_counted[s] = 0;
      for (int b = 0; b < BINS; b++) begin
        bins_hit[s][b] = 0;
      end
    end
    foreach (last_strobe[c]) begin
      last_strobe[c] = -DEAD_EDGES;
    end
    strobe_mode    = QUIET;
    strobe_level   = 0;
    strobe_spacing = DEAD_EDGES;
    fine_low       = FINE_MIN;
    fine_high      = FINE_MAX;
    fine_unknown   = 1'b0;
    disable_edge   = -1;
    disabled_at    = -1;
    run_rate       = 0;
    noise_rate     = 0;
    command        = '0;
    read_request   = '0;
    cfg            = reset_config();
    quiet_strobes();
    shadow_reset();
    cm_tof_reset();

    // Registers start from random values, so reset needs a falling edge
    rst_n = 1'b1;
    #0.2 rst_n = 1'b0;
    host.scramble_bins();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    host.wait_idle(int'(SWEEP) + READ_IDLE_LIMIT);
    check(host.idle_edge == SWEEP, $sformatf("reset sweep ended at edge %0d", host.idle_edge));
    host.read_all();

    case (test_name)
      "random":     host.test_random();
      "density":    host.test_density();
      "limits":     host.test_limits();
      "bound":      host.test_bound();
      "age":        host.test_age();
      "commands":   host.test_commands();
      "runs":       host.test_runs();
      "saturation": host.test_saturation();
      "reset":      host.test_reset();
      "reads":      host.test_reads();
      default:      check(1'b0, $sformatf("unknown test %s", test_name));
    endcase
    host.wait_idle(int'(SWEEP + DRAIN) + READ_IDLE_LIMIT);
    host.compare_model();
    host.idle_cycles(4);

    check(host.runs_done > 0, "no run completed");
    check(bins_compared >= SLOTS * BINS, "bins not all read");
    // Summary
    $display("tof %s: pairs %0d, counted %0d, same edge %0d, on full bins %0d, bins hit %0d",
             test_name, pairs_total, pairs_counted, pairs_same_edge, pairs_saturating, slots_hit());
    $display("tof %s: runs %0d, run starts %0d, edges with 16 strobes %0d, bound pairs %0d",
             test_name, host.runs_done, run_starts_seen, density_edges[NUM_CHAN], host.bound_pairs);
    $display("tof %s: bins compared %0d, reads idle %0d, busy %0d, clearing %0d", test_name,
             bins_compared, reads_idle, reads_busy, reads_clearing);
    $display("tof %s: longest read idle %0d, legal %0d, dense %0d", test_name, latency_idle,
             latency_legal, latency_dense);
    $display("tof %s: writes accepted %0d, refused %0d, noise writes %0d, status checks %0d",
             test_name, writes_accepted, writes_refused, noise_writes, status_checks);
    $display("tof %s: model disagreements %0d", test_name, model_errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
