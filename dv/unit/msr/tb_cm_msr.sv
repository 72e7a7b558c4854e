// ============================================================================
// tb_cm_msr.sv : multiplicity analyzer unit test against the model
// ============================================================================

module tb_cm_msr;

  import cm_pkg::*;

  // ==========================================================================
  // Reference model
  // ==========================================================================
  import "DPI-C" function void cm_msr_reset();
  import "DPI-C" function void cm_msr_edge(
    input longint      at_edge,
    input int unsigned neutron_bits,
    input int unsigned gamma_bits,
    input int unsigned pileup_bits,
    input int unsigned saturated_bits,
    input longint      stamp
  );
  import "DPI-C" function int cm_msr_write(
    input int          addr,
    input int unsigned data,
    input int          strb,
    input longint      at_edge,
    input longint      check_edge
  );
  import "DPI-C" function int unsigned cm_msr_status(input longint at_edge);
  import "DPI-C" function int unsigned cm_msr_register(input int addr);
  import "DPI-C" function longint unsigned cm_msr_result(input int result);
  import "DPI-C" function longint unsigned cm_msr_result_at(
    input int     result,
    input longint at_edge
  );
  import "DPI-C" function void cm_msr_preset(
    input int              result,
    input longint unsigned value
  );
  import "DPI-C" function void cm_msr_run(
    output longint first_edge,
    output longint count_edge,
    output longint end_edge,
    output int     runs
  );
  import "DPI-C" function int cm_msr_done_count();

  localparam int unsigned NUM_CHAN = NUM_CHANNELS;
  localparam longint unsigned VALUE_MAX = (64'd1 << MSR_VALUE_W) - 64'd1;
  localparam int PREDELAY_MAX = (1 << MSR_PREDELAY_W) - 1;
  localparam int GATE_MAX = (1 << MSR_GATE_W) - 1;
  localparam int DELAY_MAX = (1 << MSR_DELAY_W) - 1;
  localparam longint HISTORY = 16384;
  localparam longint DEAD_EDGES = 17;
  localparam int READ_IDLE_LIMIT = 24;
  localparam int READ_LEGAL_LIMIT = 64;
  localparam longint READ_LOOKBACK = 64;
  localparam longint RESULT_WINDOW = 1024;
  localparam int START_TS_RESULT = int'(MSR_RESULT_START_TS);
  localparam longint TEST_CYCLES = 64'd4_000_000;

  // Register offsets and status bits
  localparam int REG_CTRL = 'h200;
  localparam int REG_SELECT = 'h208;
  localparam int REG_GATE = 'h20C;
  localparam int REG_DELAY = 'h210;
  localparam int REG_COUNT_LO = 'h214;
  localparam int REG_COUNT_HI = 'h218;
  localparam int unsigned STATUS_MASK = 'h11F;
  localparam int unsigned STATUS_SATURATED_MASK = 'h200;
  localparam longint SATURATE_EDGES = 32;
  localparam int unsigned STATUS_RESET = 'h3;
  localparam int STATUS_SATURATED = 9;

  // Stimulus modes
  localparam int QUIET = 0;
  localparam int RANDOM = 1;
  localparam int LEGAL = 2;
  localparam int FIXED = 3;
  localparam int PATTERN = 4;
  localparam int FIRST = 5;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                        clk;
  logic                        rst_n;
  logic         [NUM_CHAN-1:0] neutron;
  logic         [NUM_CHAN-1:0] gamma;
  logic         [NUM_CHAN-1:0] pileup;
  logic         [NUM_CHAN-1:0] saturated;
  logic         [    TS_W-1:0] ts;
  msr_cfg_t                    cfg;
  msr_command_t                command;
  msr_read_t                   read_request;
  msr_rdata_t                  read_response;
  msr_status_t                 status;

  cm_msr #(
      .NUM_CHAN     (NUM_CHAN),
      .HISTORY_WORDS(MSR_HISTORY_WORDS)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .rel_msr_neutron_i  (neutron),
      .rel_msr_gamma_i    (gamma),
      .rel_msr_pileup_i   (pileup),
      .rel_msr_saturated_i(saturated),
      .time_msr_ts_i      (ts),
      .regs_msr_cfg_i     (cfg),
      .regs_msr_command_i (command),
      .regs_msr_read_i    (read_request),
      .msr_regs_rdata_o   (read_response),
      .msr_regs_status_o  (status)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Checks
  // ==========================================================================
  longint      edge_count;
  int unsigned errors;
  int unsigned model_errors;

  function automatic void check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      if (errors <= 20) begin
        $display("TEST FAILED at edge %0d: %s", edge_count, message);
      end
    end
  endfunction

  // A disagreement between the model and the bench's own count of the run
  function automatic void model_check(input bit condition, input string message);
    if (!condition) begin
      model_errors++;
      check(1'b0, {"model and bench disagree: ", message});
    end
  endfunction

  function automatic string result_name(input int result);
    if (result < int'(MSR_RESULT_A)) begin
      return $sformatf("R+A bin %0d", result);
    end
    if (result < int'(MSR_RESULT_TRIGGERS)) begin
      return $sformatf("A bin %0d", result - int'(MSR_RESULT_A));
    end
    case (result)
      int'(MSR_RESULT_TRIGGERS): return "TRIGGERS";
      int'(MSR_RESULT_RA_SUM):   return "RA_SUM";
      int'(MSR_RESULT_A_SUM):    return "A_SUM";
      int'(MSR_RESULT_EDGES):    return "EDGES";
      default:                   return "START_TS";
    endcase
  endfunction

  function automatic int unsigned status_word(input msr_status_t value);
    return {
      22'd0,
      value.saturated,
      value.done,
      3'd0,
      value.draining,
      value.counting,
      value.filling,
      value.clearing,
      value.busy
    };
  endfunction

  function automatic string config_text(input msr_cfg_t value);
    return $sformatf(
        "P %0d G %0d D %0d COUNT %0d channels %04h classes %01h",
        value.predelay,
        value.gate,
        value.delay,
        value.count_time,
        value.channels,
        value.classes
    );
  endfunction

  function automatic msr_cfg_t reset_config();
    msr_cfg_t value;
    value.channels   = MSR_CHANNELS_RESET;
    value.classes    = MSR_CLASSES_RESET;
    value.predelay   = MSR_PREDELAY_RESET;
    value.gate       = MSR_GATE_RESET;
    value.delay      = MSR_DELAY_RESET;
    value.count_time = '0;
    return value;
  endfunction

  `include "tb_cm_msr_scoreboard.svh"

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  int              strobe_mode;
  int              strobe_level;
  int              pattern        [       $];
  longint          pattern_origin;
  longint          first_from;
  longint          first_to;
  int              first_span;
  longint          stop_edge;
  longint          last_strobe    [NUM_CHAN];
  bit              noise;
  longint unsigned ts_next;
  int              ts_jumps;

  function automatic void put_strobe(input int channel, input int code);
    case (code)
      int'(CLASS_GAMMA):   gamma[channel] = 1'b1;
      int'(CLASS_NEUTRON): neutron[channel] = 1'b1;
      int'(CLASS_PILEUP):  pileup[channel] = 1'b1;
      default:             saturated[channel] = 1'b1;
    endcase
  endfunction

  function automatic int random_class(input logic [NUM_CLASSES-1:0] allowed);
    int code;
    if (allowed == '0) begin
      return -1;
    end
    do begin
      code = $urandom_range(NUM_CLASSES - 1);
    end while (!allowed[code]);
    return code;
  endfunction

  // Exactly `wanted` selected events on random enabled channels, and with
  // noise some strobes that the masks must remove
  function automatic void selected_strobes(input int wanted);
    int order  [NUM_CHAN];
    int placed;
    int swap;
    int other;
    int code;
    for (int c = 0; c < int'(NUM_CHAN); c++) begin
      order[c] = c;
    end
    for (int c = int'(NUM_CHAN) - 1; c > 0; c--) begin
      other        = $urandom_range(c);
      swap         = order[c];
      order[c]     = order[other];
      order[other] = swap;
    end
    placed = 0;
    foreach (order[i]) begin
      code = random_class(cfg.classes);
      if (placed < wanted && cfg.channels[order[i]] && code >= 0) begin
        put_strobe(order[i], code);
        placed++;
      end else if (noise && $urandom_range(3) == 0) begin
        if (!cfg.channels[order[i]]) begin
          put_strobe(order[i], $urandom_range(NUM_CLASSES - 1));
        end else if (random_class(~cfg.classes) >= 0) begin
          put_strobe(order[i], random_class(~cfg.classes));
        end
      end
    end
  endfunction

  function automatic void drive_strobes(input longint at_edge);
    int index;
    neutron   = '0;
    gamma     = '0;
    pileup    = '0;
    saturated = '0;
    case (strobe_mode)
      RANDOM: begin
        for (int c = 0; c < int'(NUM_CHAN); c++) begin
          if ($urandom_range(255) < strobe_level) begin
            put_strobe(c, $urandom_range(NUM_CLASSES - 1));
          end
        end
      end
      LEGAL: begin
        for (int c = 0; c < int'(NUM_CHAN); c++) begin
          if (at_edge - last_strobe[c] >= DEAD_EDGES && $urandom_range(255) < strobe_level) begin
            put_strobe(c, $urandom_range(NUM_CLASSES - 1));
            last_strobe[c] = at_edge;
          end
        end
      end
      FIXED:   selected_strobes(strobe_level);
      PATTERN: begin
        index = int'((at_edge - pattern_origin) % longint'(pattern.size()));
        selected_strobes((at_edge >= pattern_origin) ? pattern[index] : 0);
      end
      FIRST: begin
        if (at_edge >= first_from && at_edge <= first_to) begin
          selected_strobes((strobe_level > 0) ? strobe_level : $urandom_range(NUM_CHAN, 1));
        end
      end
      default: ;
    endcase
  endfunction

  // The host sequence is a class, because Verilator copies a module task
  // that waits for the clock into every call site, and the nested calls of
  // the tests gave a model too large to compile
  class msr_host;

    `include "tb_cm_msr_host.svh"

    `include "tb_cm_msr_tests.svh"

  endclass

  // ==========================================================================
  // Sequence
  // ==========================================================================
  int unsigned seed;
  string       test_name;
  msr_host     host;

  function automatic int bins_hit(input longint unsigned hits[MSR_BINS]);
    int count;
    count = 0;
    foreach (hits[b]) begin
      count += (hits[b] != 0) ? 1 : 0;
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
    host                = new;
    errors              = 0;
    model_errors        = 0;
    edge_count          = -1;
    idle_edge           = -1;
    busy_before         = 1'b0;
    in_reset            = 1'b0;
    status_checks       = 0;
    done_pulses         = 0;
    reads_idle          = 0;
    reads_busy          = 0;
    reads_clearing      = 0;
    latency_idle        = 0;
    latency_busy        = 0;
    latency_total       = 0;
    read_pending        = 1'b0;
    read_answered       = 1'b0;
    host.runs_done      = 0;
    host.stops_filling  = 0;
    host.stops_counting = 0;
    host.count_ends     = 0;
    counted_edges       = 0;
    counted_triggers    = 0;
    zero_ra_edges       = 0;
    foreach (ra_hits[b]) begin
      ra_hits[b] = 0;
      a_hits[b]  = 0;
    end
    foreach (density_edges[e]) begin
      density_edges[e] = 0;
    end
    foreach (last_strobe[c]) begin
      last_strobe[c] = -DEAD_EDGES;
    end
    strobe_mode  = QUIET;
    strobe_level = 0;
    stop_edge    = -1;
    first_from   = -1;
    first_to     = -1;
    noise        = 1'b0;
    ts_jumps     = (test_name == "random") ? 1 : 0;
    ts_next      = {$urandom(), $urandom()};
    neutron      = '0;
    gamma        = '0;
    pileup       = '0;
    saturated    = '0;
    ts           = '0;
    command      = '0;
    read_request = '0;
    cfg          = reset_config();
    pattern.push_back(0);
    shadow_reset();
    cm_msr_reset();

    // Registers start from random values, so reset needs a falling edge
    rst_n = 1'b1;
    #0.2 rst_n = 1'b0;
    if (test_name == "reset") begin
      host.scramble_bins();
    end
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "random":      host.test_random();
      "limits":      host.test_limits();
      "bins":        host.test_bins();
      "first_edges": host.test_first_edges();
      "commands":    host.test_commands();
      "stop":        host.test_stop();
      "accumulate":  host.test_accumulate();
      "saturation":  host.test_saturation();
      "reset":       host.test_reset();
      default:       check(1'b0, $sformatf("unknown test %s", test_name));
    endcase
    host.wait_idle(int'(MSR_SWEEP) + int'(MSR_DRAIN) + READ_IDLE_LIMIT);
    host.compare_model();
    host.idle_cycles(4);

    check(host.runs_done > 0, "no run completed");
    check(reads_idle > 0, "no result read");
    // Summary
    $display("msr %s: runs %0d, stopped filling %0d, stopped counting %0d, count ends %0d",
             test_name, host.runs_done, host.stops_filling, host.stops_counting, host.count_ends);
    $display("msr %s: counted edges %0d, triggers %0d, edges with 16 events %0d", test_name,
             counted_edges, counted_triggers, density_edges[NUM_CHAN]);
    $display("msr %s: bins hit R+A %0d A %0d, bin 63 hits R+A %0d A %0d, R+A 0 edges %0d",
             test_name, bins_hit(ra_hits), bins_hit(a_hits), ra_hits[MSR_BINS-1],
             a_hits[MSR_BINS-1], zero_ra_edges);
    $display("msr %s: status compared on %0d edges, done pulses %0d", test_name, status_checks,
             done_pulses);
    $display("msr %s: reads idle %0d, busy %0d, clearing %0d, model disagreements %0d", test_name,
             reads_idle, reads_busy, reads_clearing, model_errors);
    $display("msr %s: longest read idle %0d, busy %0d, of a total while busy %0d", test_name,
             latency_idle, latency_busy, latency_total);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
