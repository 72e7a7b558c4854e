// ============================================================================
// cm_tb_pkg.sv : testbench constants, model imports and shared state
// ============================================================================

`timescale 1ps / 1ps

package cm_tb_pkg;

  import cm_pkg::*;

  // ==========================================================================
  // Reference model
  // ==========================================================================
  import "DPI-C" function void cm_model_reset();
  import "DPI-C" function int cm_model_apb_write(
    input int addr, input int unsigned data, input int strb, input longint edge_k, input int idle);
  import "DPI-C" function void cm_model_apb_transfer(
    input longint setup_k, input int pslverr, input int unsigned rdata);
  import "DPI-C" function int cm_model_apb_read(input int addr, output int unsigned data);
  import "DPI-C" function int cm_model_apb_read_error(input int addr, input int idle);
  import "DPI-C" function void cm_model_sample(input int ch, input longint edge_k, input int code);
  import "DPI-C" function void cm_model_sync(input longint edge_k);
  import "DPI-C" function void cm_model_advance(input longint edge_k);
  import "DPI-C" function int cm_model_next_strobe(
    output int ch, output int class_id, output longint edge_k);
  import "DPI-C" function int cm_model_next_record(
    output int unsigned words[10], output longint edge_hold, output longint edge_issue);
  import "DPI-C" function int cm_model_next_event(output int unsigned words[10]);
  import "DPI-C" function int unsigned cm_model_hist_bin(input int bin);
  import "DPI-C" function int unsigned cm_model_counter(input int ch, input int which);
  import "DPI-C" function int cm_model_eval(input int features[8], input int ch, output int score);
  import "DPI-C" function int cm_model_eval_bank(
    input int features[8], input int ch, input int bank, output int score);
  import "DPI-C" function int cm_model_eval_multi(
    input int features[8], input int ch, input int bank, output int margin, output int model_class);
  import "DPI-C" function int unsigned cm_model_engine_busy();
  import "DPI-C" function int cm_model_active_bank();
  import "DPI-C" function int cm_model_pulse_bank(input longint port_edge);
  import "DPI-C" function int cm_model_swap_count();
  import "DPI-C" function longint cm_model_swap_edge(input int index);
  import "DPI-C" function int cm_model_swap_read(
    input int addr, input longint first, input longint last, output int unsigned data);
  import "DPI-C" function int cm_model_drained(input longint first, input longint last);
  import "DPI-C" function void cm_model_idle(input longint edge_k);
  import "DPI-C" function int cm_model_drain_end(
    input int index, output longint first, output longint last);
  import "DPI-C" function int cm_model_last_disarm(output longint edge_k);
  import "DPI-C" function longint cm_model_trigger_edge(input int ch);
  import "DPI-C" function int cm_model_hist_race(input int bin, output int fewer, output int more);
  import "DPI-C" function void cm_model_hist_preset(input int bin, input int unsigned count);
  import "DPI-C" function void cm_model_ratio_log(input string path);
  import "DPI-C" function int cm_model_strobe_fine(input int ch, input longint edge_k, output int fine);
  import "DPI-C" function int cm_model_strobe_close(input int ch, input longint edge_k);
  import "DPI-C" function int cm_model_next_front_event(
    input int ch, output longint port_edge, output int kind);

  // ==========================================================================
  // Gain tracking model
  // ==========================================================================
  import "DPI-C" function void cm_model_gain_state(
    input int ch, output int gain, output int accum, output int limit_flag);
  import "DPI-C" function void cm_model_gain_step_count(input int ch, output int up, output int down);
  import "DPI-C" function void cm_model_gain_last_step(
    input int ch, output longint t_d, output int direction);

  // ==========================================================================
  // Multiplicity analyzer model
  // ==========================================================================
  import "DPI-C" function void cm_msr_edge(
    input longint edge_k, input int unsigned neutron, input int unsigned gamma,
    input int unsigned pileup, input int unsigned saturated, input longint unsigned ts);
  import "DPI-C" function int cm_msr_cfg_error();
  import "DPI-C" function int cm_msr_busy_window(input longint first, input longint last);
  import "DPI-C" function int unsigned cm_msr_status(input longint edge_k);
  import "DPI-C" function int unsigned cm_msr_register(input int addr);
  import "DPI-C" function longint cm_msr_last_edge();
  import "DPI-C" function longint unsigned cm_msr_result(input int r);
  import "DPI-C" function longint unsigned cm_msr_result_at(input int r, input longint edge_k);
  import "DPI-C" function void cm_msr_preset(input int r, input longint unsigned value);
  import "DPI-C" function void cm_msr_run(
    output longint n0, output longint c0, output longint u, output int runs);
  import "DPI-C" function int cm_msr_done_count();

  // ==========================================================================
  // Time-of-flight model
  // ==========================================================================
  import "DPI-C" function int cm_tof_write(
    input int addr, input int unsigned data, input int strb, input longint edge_k,
    input longint check);
  import "DPI-C" function int cm_tof_cfg_error();
  import "DPI-C" function int cm_tof_refuse_window(
    input int addr, input int unsigned data, input int strb, input longint first,
    input longint last);
  import "DPI-C" function int unsigned cm_tof_status(input longint edge_k);
  import "DPI-C" function int cm_tof_status_window(
    input longint first, input longint last, output int unsigned status);
  import "DPI-C" function int cm_tof_status_allowed(
    input longint first, input longint last, input int unsigned value);
  import "DPI-C" function int cm_tof_mapped(input int addr);
  import "DPI-C" function int unsigned cm_tof_register(input int addr);
  import "DPI-C" function longint cm_tof_last_edge();
  import "DPI-C" function int unsigned cm_tof_bin(input int slot, input int bin);
  import "DPI-C" function int unsigned cm_tof_bin_at(input int slot, input int bin, input longint edge_k);
  import "DPI-C" function void cm_tof_preset(input int slot, input int bin, input int unsigned value);
  import "DPI-C" function longint cm_tof_pairs(input int slot);
  import "DPI-C" function longint cm_tof_counted(input int slot);

  // ==========================================================================
  // Pulse generator
  // ==========================================================================
  import "DPI-C" function void pg_reset(input int unsigned seed);
  import "DPI-C" function void pg_set(input int ch, input string key, input real value);
  import "DPI-C" function int pg_next(input int ch);
  import "DPI-C" function void pg_pulse(
    input int ch, input real delay_samples, input real amplitude, input int neutron);
  import "DPI-C" function int pg_truth(
    input int ch, input int index, output real start, output real amplitude);
  import "DPI-C" function int pg_count(input int ch);
  import "DPI-C" function void pg_burst_set(input string key, input real value);
  import "DPI-C" function int pg_burst_count();
  import "DPI-C" function int pg_burst_truth(input int index, output real start, output int detected);
  import "DPI-C" function void pg_flight_set(input int pair, input string key, input real value);
  import "DPI-C" function int pg_flight_count();
  import "DPI-C" function int pg_flight_truth(input int index, output real start, output real flight);
  import "DPI-C" function int pg_flight_route(input int index, output int start_channel, output int stop_channel);

  // Compton gammas, gain factors and the ideal lock gain
  import "DPI-C" function void pg_compton(
    input int ch, input int on, input real line_kev, input real resolution,
    input real reference_kev, input real codes_per_kev);
  import "DPI-C" function real pg_compton_edge(input real line_kev);
  import "DPI-C" function int pg_truth_energy(
    input int ch, input int index, output real deposit, output real smeared, output real factor);
  import "DPI-C" function void pg_gain_constant(input int ch, input real factor);
  import "DPI-C" function void pg_gain_ramp(
    input int ch, input real start_factor, input real end_factor, input real start_sample,
    input real span_samples);
  import "DPI-C" function void pg_gain_step(
    input int ch, input real start_factor, input real end_factor, input real at_sample);
  import "DPI-C" function real pg_gain_at(input int ch, input real sample);
  import "DPI-C" function real pg_lock_fractions(
    input int ch, input int threshold, input int pre, input int long_gate, input int sum_shift,
    input int energy_shift, input int energy_offset, input int edge_energy, input int half,
    input real gain, input real factor, output real low, output real high);
  import "DPI-C" function real pg_lock_gain(
    input int ch, input int threshold, input int pre, input int long_gate, input int sum_shift,
    input int energy_shift, input int energy_offset, input int edge_energy, input int half,
    input int low_weight, input int high_weight, input real factor);

  // ==========================================================================
  // Timing inside a cycle
  // ==========================================================================
  // Every testbench action sits at a fixed offset after the rising edge, so
  // that model calls arrive in edge order and inputs change well away from
  // the edge.
  localparam time CLOCK_PERIOD  = 1875;
  localparam time AT_EDGE_COUNT = 1;
  localparam time AT_SAMPLES    = 5;
  localparam time AT_HOST       = 10;
  localparam time AT_ADVANCE    = 20;
  localparam time AT_CHECK      = 30;
  localparam time AT_DRIVE      = 200;

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam int REG_ID             = 'h000;
  localparam int REG_VERSION        = 'h004;
  localparam int REG_CTRL           = 'h008;
  localparam int REG_STATUS         = 'h00C;
  localparam int REG_LATENCY        = 'h010;
  localparam int REG_LATENCY_MIN    = 'h014;
  localparam int REG_MODEL          = 'h018;
  localparam int REG_BASE_SCORE     = 'h01C;
  localparam int REG_SYNC_LO        = 'h020;
  localparam int REG_SYNC_HI        = 'h024;
  localparam int REG_TS_LO          = 'h028;
  localparam int REG_TS_HI          = 'h02C;
  localparam int REG_IRQ_STATUS     = 'h030;
  localparam int REG_IRQ_ENABLE     = 'h034;
  localparam int REG_ENGINE_BUSY    = 'h038;
  localparam int REG_ENGINE_CYCLES  = 'h03C;
  localparam int REG_WAIT_MAX       = 'h040;
  localparam int REG_LATE_COUNT     = 'h044;
  localparam int REG_FAB_DROP_EVENT = 'h048;
  localparam int REG_FAB_DROP_WAVE  = 'h04C;
  localparam int REG_FAB_DROP_HIST  = 'h050;
  localparam int REG_HIST_CTRL      = 'h054;
  localparam int REG_HIST_SCORE     = 'h058;
  localparam int REG_HIST_ENERGY    = 'h05C;
  localparam int REG_HIST_DROPS     = 'h060;
  localparam int REG_TREE_MAX       = 'h064;
  localparam int REG_BANK_SEL       = 'h068;
  localparam int REG_SWAP_CTRL      = 'h06C;
  localparam int REG_SWAP_LO        = 'h070;
  localparam int REG_SWAP_HI        = 'h074;
  localparam int REG_BANK_STATUS    = 'h078;
  localparam int REG_CLASSES        = 'h07C;
  localparam int REG_BASE_SCORE_1   = 'h080;
  localparam int REG_BASE_SCORE_2   = 'h084;
  localparam int REG_BASE_SCORE_3   = 'h088;

  localparam int RING_EVENT         = 'h100;
  localparam int RING_WAVE          = 'h140;
  localparam int RING_CTRL          = 'h00;
  localparam int RING_STATUS        = 'h04;
  localparam int RING_BASE          = 'h08;
  localparam int RING_SIZE          = 'h0C;
  localparam int RING_WPTR          = 'h10;
  localparam int RING_RPTR          = 'h14;
  localparam int RING_WMARK         = 'h18;
  localparam int RING_DROPS         = 'h1C;

  localparam int REG_MSR_CTRL       = 'h200;
  localparam int REG_MSR_STATUS     = 'h204;
  localparam int REG_MSR_SELECT     = 'h208;
  localparam int REG_MSR_GATE       = 'h20C;
  localparam int REG_MSR_DELAY      = 'h210;
  localparam int REG_MSR_COUNT_LO   = 'h214;
  localparam int REG_MSR_COUNT_HI   = 'h218;

  localparam int CH_BASE            = 'h400;
  localparam int CH_STRIDE          = 'h40;
  localparam int CH_CTRL            = 'h00;
  localparam int CH_SAT             = 'h04;
  localparam int CH_TRIGGER         = 'h08;
  localparam int CH_PILEUP          = 'h0C;
  localparam int CH_DEAD_TIME       = 'h10;
  localparam int CH_DEAD_TIME_EFF   = 'h14;
  localparam int CH_GATE0           = 'h18;
  localparam int CH_GATE1           = 'h1C;
  localparam int CH_ENERGY          = 'h20;
  localparam int CH_ENERGY_OFFSET   = 'h24;
  localparam int CH_SCORE_THRESHOLD = 'h28;
  localparam int CH_SINKS           = 'h2C;
  localparam int CH_TRIGGERS        = 'h30;
  localparam int CH_LOSSES          = 'h34;
  localparam int CH_OVERRUNS        = 'h38;
  localparam int CH_UNDERRUNS       = 'h3C;

  localparam int MSR_WINDOW         = 'h0800;
  localparam int HIST_WINDOW        = 'h4000;
  localparam int MODEL_WINDOW       = 'h8000;
  localparam int MODEL_TREE_STRIDE  = 'h200;
  localparam int MODEL_LEAF_OFFSET  = 'h100;

  localparam int STATUS_IDLE          = 0;
  localparam int STATUS_RUN           = 1;
  localparam int STATUS_CALC_BUSY     = 2;
  localparam int STATUS_EVENT_STOPPED = 4;
  localparam int STATUS_HIST_CLEARING = 6;

  localparam int IRQ_CFG_ERROR        = 0;
  localparam int IRQ_OVERRUN          = 1;
  localparam int IRQ_UNDERRUN         = 2;
  localparam int IRQ_LATE             = 3;
  localparam int IRQ_EVENT_WATERMARK  = 4;
  localparam int IRQ_EVENT_ERROR      = 5;
  localparam int IRQ_EVENT_DROP       = 6;
  localparam int IRQ_FAB_DROP         = 10;
  localparam int IRQ_LOSS             = 12;
  localparam int IRQ_BANK_DRAINED     = 13;
  localparam int IRQ_MSR_DONE         = 14;

  localparam int MSR_ST_BUSY          = 0;
  localparam int MSR_ST_CLEARING      = 1;
  localparam int MSR_ST_FILLING       = 2;
  localparam int MSR_ST_COUNTING      = 3;
  localparam int MSR_ST_DRAINING      = 4;
  localparam int MSR_ST_DONE          = 8;
  localparam int MSR_ST_SATURATED     = 9;

  localparam int BANK_STANDBY         = 0;
  localparam int BANK_ACTIVE          = 1;
  localparam int BANK_DRAINING        = 2;
  localparam int HIST_CTRL_BANK       = 4;

  localparam int RING_ST_ENABLED      = 0;
  localparam int RING_ST_STOPPED      = 1;
  localparam int RING_ST_DRAINING     = 2;

  localparam int CH_SINKS_RESET       = 'h003F0249;
  localparam int CLASSES_RESET        = 'h00002101;
  localparam int CLASSES_FIELDS       = 'h0000FF07;

  // Events of the multi-class cover group
  localparam int MULTICLASS_TIE          = 0;
  localparam int MULTICLASS_AT_THRESHOLD = 1;
  localparam int MULTICLASS_SWAP         = 2;

  function automatic int ch_reg(int ch, int offset);
    return CH_BASE + CH_STRIDE * ch + offset;
  endfunction

  // ==========================================================================
  // Shared state
  // ==========================================================================
  // Cycle number k of the specification, valid from AT_EDGE_COUNT after each
  // rising edge; negative before edge 0.
  longint      tb_edge = -1000;
  bit          tb_in_reset = 1'b1;

  // Host memory behind the AXI port, one 64-bit word per address / 8
  logic [63:0] tb_memory[int unsigned];

  // Class-to-sink tables as last accepted over APB
  int unsigned tb_sinks[NUM_CHANNELS];

  int unsigned tb_errors;
  string       tb_first_error;
  int unsigned tb_pulses;
  int unsigned tb_strobes_checked;
  int unsigned tb_records_checked;
  int unsigned tb_reads_checked;

  function automatic void tb_error(string message);
    tb_errors++;
    if (tb_errors == 1) tb_first_error = message;
    if (tb_errors <= 40) $display("[%0t] k=%0d ERROR: %s", $time, tb_edge, message);
  endfunction

  function automatic void tb_note(string message);
    $display("[%0t] k=%0d %s", $time, tb_edge, message);
  endfunction

  function automatic void tb_reset_shadows();
    foreach (tb_sinks[ch]) tb_sinks[ch] = CH_SINKS_RESET;
  endfunction

  // ==========================================================================
  // Pseudo-random numbers
  // ==========================================================================
  // xorshift32, used in per-cycle loops instead of randomize()
  function automatic int unsigned prng_next(ref int unsigned state);
    if (state == 0) state = 32'h2545F491;
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int prng_range(ref int unsigned state, input int low, input int high);
    int unsigned span;
    span = int'(high - low + 1);
    return low + int'(prng_next(state) % span);
  endfunction

endpackage
