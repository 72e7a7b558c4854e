// ============================================================================
// cm_tb_test.sv : top-level test sequences
// ============================================================================

`timescale 1ps / 1ps

module cm_tb_test
  import cm_pkg::*;
  import cm_tb_pkg::*;
();

  `include "cm_tb_test_steps.svh"
  `include "cm_tb_test_engine.svh"
  `include "cm_tb_test_errors.svh"
  `include "cm_tb_test_rate.svh"

  // ==========================================================================
  // Job slot
  // ==========================================================================
  // The common steps run in one server process, so that their bodies are not
  // copied into every test.
  localparam int JOB_BOOT      = 0;
  localparam int JOB_STOP      = 1;
  localparam int JOB_LATENCY   = 2;
  localparam int JOB_LOAD      = 3;
  localparam int JOB_START     = 4;

  bit    job_busy;
  bit    job_request;
  bit    job_response;
  int    job_kind;
  string job_text;
  bit    job_flag;

  task automatic job(input int kind, input string text, input bit flag);
    while (job_busy) #(CLOCK_PERIOD);
    job_busy    = 1'b1;
    job_kind    = kind;
    job_text    = text;
    job_flag    = flag;
    job_request = 1'b1;
    wait (job_response);
    job_response = 1'b0;
    job_busy     = 1'b0;
  endtask

  initial begin
    forever begin
      wait (job_request);
      job_request = 1'b0;
      case (job_kind)
        JOB_BOOT:    boot_body();
        JOB_STOP:    stop_run_body(job_text, job_flag);
        JOB_LATENCY: safe_latency_body();
        JOB_LOAD:    load_model_body(job_text);
        default:     start_run_body();
      endcase
      job_response = 1'b1;
    end
  end

  task automatic boot();
    job(JOB_BOOT, "", 1'b0);
  endtask

  task automatic stop_run(input string label, input bit drops_allowed);
    job(JOB_STOP, label, drops_allowed);
  endtask

  task automatic safe_latency();
    job(JOB_LATENCY, "", 1'b0);
  endtask

  task automatic load_model(input string name);
    job(JOB_LOAD, name, 1'b0);
  endtask

  task automatic start_run();
    job(JOB_START, "", 1'b0);
  endtask

  `include "cm_tb_test_front.svh"
  `include "cm_tb_test_front_close.svh"
  `include "cm_tb_test_front_rise.svh"
  `include "cm_tb_test_front_repeat.svh"
  `include "cm_tb_test_front_idle.svh"
  `include "cm_tb_test_front_idle_random.svh"
  `include "cm_tb_test_capture.svh"
  `include "cm_tb_test_regs.svh"
  `include "cm_tb_test_swap.svh"
  `include "cm_tb_test_bank.svh"
  `include "cm_tb_test_multiclass.svh"
  `include "cm_tb_test_hist.svh"
  `include "cm_tb_test_msr.svh"
  `include "cm_tb_test_msr_access.svh"
  `include "cm_tb_test_msr_registers.svh"
  `include "cm_tb_test_msr_edges.svh"
  `include "cm_tb_test_msr_saturation.svh"
  `include "cm_tb_test_msr_sustained.svh"
  `include "cm_tb_test_tof.svh"
  `include "cm_tb_test_tof_access.svh"
  `include "cm_tb_test_tof_edges.svh"
  `include "cm_tb_test_tof_registers.svh"
  `include "cm_tb_test_tof_saturation.svh"
  `include "cm_tb_test_tof_sustained.svh"
  `include "cm_tb_test_tof_random.svh"
  `include "cm_tb_test_gain_loop.svh"
  `include "cm_tb_test_gain_reference.svh"
  `include "cm_tb_test_gain_track.svh"
  `include "cm_tb_test_gain.svh"
  `include "cm_tb_test_gain_replay.svh"
  `include "cm_tb_test_gain_edges.svh"
  `include "cm_tb_test_gain_modes.svh"
  `include "cm_tb_test_gain_regs.svh"
`ifndef GATE_LEVEL
`ifndef VERILATOR
  `include "cm_tb_test_header.svh"
  `include "cm_tb_test_header_ports.svh"
  `include "cm_tb_test_header_units.svh"
  `include "cm_tb_test_header_run.svh"
`endif
`endif

  // ==========================================================================
  // Selection
  // ==========================================================================
  // Every test runs in a process of its own, started by run. The simulator
  // builds each process as one C++ function with its tasks inlined, and the
  // compile time of a function grows much faster than its size, so small
  // processes keep the testbench build short.
  typedef enum int {
    TEST_ONE_PAIR_ONE_TREE,
    TEST_RANDOM_START,
    TEST_ONE_PAIR_TRAINED,
    TEST_ONE_PAIR_RANDOM,
    TEST_BACK_TO_BACK,
    TEST_ALL_CHANNELS_LMIN,
    TEST_SYNC_IN_FLIGHT,
    TEST_SAME_CYCLE_RELEASE,
    TEST_CORNER_PULSES,
    TEST_GATE_EDGES,
    TEST_CONFIG_WHILE_RUNNING,
    TEST_CHANNEL_SELECT,
    TEST_RING_FULL,
    TEST_RING_ERROR,
    TEST_RESET_UNDER_TRAFFIC,
    TEST_WATERMARK,
    TEST_SUSTAINED_RATE,
    TEST_HISTOGRAM,
    TEST_BASELINE_STEP,
    TEST_BASELINE_STEP_NO_TIMEOUT,
    TEST_TAIL_LOSSES,
    TEST_LOSS_ACCOUNTING,
    TEST_HIST_CLEAR_RACE,
    TEST_REGISTER_ACCESS,
    TEST_HISTOGRAM_EDGES,
    TEST_CLASSIFICATION,
    TEST_TRAINING_CAPTURE,
    TEST_CAPTURE_WINDOWS,
    TEST_CAPTURE_OVERWRITE,
    TEST_CAPTURE_WAIT,
    TEST_WAVE_RING_FULL,
    TEST_WAVE_RING_ERROR,
    TEST_WAVE_RING_DISABLE,
    TEST_CAPTURE_RESET,
    TEST_IDLE_AW_PENDING,
    TEST_RESTART_OLD_B,
    TEST_RESTART_MID_ENTRY,
    TEST_CAPTURE_DRAIN_BUDGET,
    TEST_CAPTURE_CAPACITY,
    TEST_BANK_SWAP_SUSTAINED,
    TEST_BANK_SWAP_BOUNDARY,
    TEST_BANK_SWAP_HISTOGRAM,
    TEST_BANK_SWAP_FULL,
    TEST_BANK_ACCESS_RULES,
    TEST_MULTICLASS_SUSTAINED,
    TEST_MULTICLASS_REGISTERS,
    TEST_MULTICLASS_DECISIONS,
    TEST_MULTICLASS_DISARM_RACE,
    TEST_HIST_SATURATION,
    TEST_MSR_SUSTAINED,
    TEST_MSR_EDGES,
    TEST_MSR_REGISTERS,
    TEST_MSR_SATURATION,
    TEST_MSR_RESET,
    TEST_TOF_SUSTAINED,
    TEST_TOF_EDGES,
    TEST_TOF_RELEASE_BURST,
    TEST_TOF_REGISTERS,
    TEST_TOF_SATURATION,
    TEST_TOF_RESET,
    TEST_TOF_AGES,
    TEST_TOF_RANDOM,
    TEST_REGISTER_HEADER,
    TEST_GAIN_TRACKING,
    TEST_GAIN_SETTLING,
    TEST_GAIN_EDGES,
    TEST_GAIN_SWAP_ADJACENT,
    TEST_GAIN_REGISTERS,
    TEST_GAIN_RESET,
    TEST_REARM_TIMEOUT_MIDWAIT,
    TEST_PILEUP_CLOSE_PAIR,
    TEST_PILEUP_ON_FALL,
    TEST_ONE_EDGE_PER_RISE,
    TEST_RISE_REPEAT,
    TEST_IDLE_LAG_WRITE,
    TEST_IDLE_SETTINGS_RANDOM,
    TEST_NONE
  } test_e;

  string run_name;
  test_e run_test = TEST_NONE;
  bit    run_done;
  int    run_trees;
  int    run_microseconds;
  int    run_record_target;

  function automatic test_e test_of(string name);
    case (name)
      "one_pair_one_tree":        return TEST_ONE_PAIR_ONE_TREE;
      "random_start":             return TEST_RANDOM_START;
      "one_pair_trained":         return TEST_ONE_PAIR_TRAINED;
      "one_pair_random":          return TEST_ONE_PAIR_RANDOM;
      "back_to_back":             return TEST_BACK_TO_BACK;
      "all_channels_lmin":        return TEST_ALL_CHANNELS_LMIN;
      "sync_in_flight":           return TEST_SYNC_IN_FLIGHT;
      "same_cycle_release":       return TEST_SAME_CYCLE_RELEASE;
      "corner_pulses":            return TEST_CORNER_PULSES;
      "gate_edges":               return TEST_GATE_EDGES;
      "config_while_running":     return TEST_CONFIG_WHILE_RUNNING;
      "channel_select":           return TEST_CHANNEL_SELECT;
      "ring_full":                return TEST_RING_FULL;
      "ring_error":               return TEST_RING_ERROR;
      "reset_under_traffic":      return TEST_RESET_UNDER_TRAFFIC;
      "watermark":                return TEST_WATERMARK;
      "sustained_rate":           return TEST_SUSTAINED_RATE;
      "histogram":                return TEST_HISTOGRAM;
      "baseline_step":            return TEST_BASELINE_STEP;
      "baseline_step_no_timeout": return TEST_BASELINE_STEP_NO_TIMEOUT;
      "tail_losses":              return TEST_TAIL_LOSSES;
      "loss_accounting":          return TEST_LOSS_ACCOUNTING;
      "hist_clear_race":          return TEST_HIST_CLEAR_RACE;
      "register_access":          return TEST_REGISTER_ACCESS;
      "histogram_edges":          return TEST_HISTOGRAM_EDGES;
      "classification":           return TEST_CLASSIFICATION;
      "training_capture":         return TEST_TRAINING_CAPTURE;
      "capture_windows":          return TEST_CAPTURE_WINDOWS;
      "capture_overwrite":        return TEST_CAPTURE_OVERWRITE;
      "capture_wait":             return TEST_CAPTURE_WAIT;
      "wave_ring_full":           return TEST_WAVE_RING_FULL;
      "wave_ring_error":          return TEST_WAVE_RING_ERROR;
      "wave_ring_disable":        return TEST_WAVE_RING_DISABLE;
      "capture_reset":            return TEST_CAPTURE_RESET;
      "idle_aw_pending":          return TEST_IDLE_AW_PENDING;
      "restart_old_b":            return TEST_RESTART_OLD_B;
      "restart_mid_entry":        return TEST_RESTART_MID_ENTRY;
      "capture_drain_budget":     return TEST_CAPTURE_DRAIN_BUDGET;
      "capture_capacity":         return TEST_CAPTURE_CAPACITY;
      "bank_swap_sustained":      return TEST_BANK_SWAP_SUSTAINED;
      "bank_swap_boundary":       return TEST_BANK_SWAP_BOUNDARY;
      "bank_swap_histogram":      return TEST_BANK_SWAP_HISTOGRAM;
      "bank_swap_full":           return TEST_BANK_SWAP_FULL;
      "bank_access_rules":        return TEST_BANK_ACCESS_RULES;
      "multiclass_sustained":     return TEST_MULTICLASS_SUSTAINED;
      "multiclass_registers":     return TEST_MULTICLASS_REGISTERS;
      "multiclass_decisions":     return TEST_MULTICLASS_DECISIONS;
      "multiclass_disarm_race":   return TEST_MULTICLASS_DISARM_RACE;
      "hist_saturation":          return TEST_HIST_SATURATION;
      "msr_sustained":            return TEST_MSR_SUSTAINED;
      "msr_edges":                return TEST_MSR_EDGES;
      "msr_registers":            return TEST_MSR_REGISTERS;
      "msr_saturation":           return TEST_MSR_SATURATION;
      "msr_reset":                return TEST_MSR_RESET;
      "tof_sustained":            return TEST_TOF_SUSTAINED;
      "tof_edges":                return TEST_TOF_EDGES;
      "tof_release_burst":        return TEST_TOF_RELEASE_BURST;
      "tof_registers":            return TEST_TOF_REGISTERS;
      "tof_saturation":           return TEST_TOF_SATURATION;
      "tof_reset":                return TEST_TOF_RESET;
      "tof_ages":                 return TEST_TOF_AGES;
      "tof_random":               return TEST_TOF_RANDOM;
      "register_header":          return TEST_REGISTER_HEADER;
      "gain_tracking":            return TEST_GAIN_TRACKING;
      "gain_settling":            return TEST_GAIN_SETTLING;
      "gain_edges":               return TEST_GAIN_EDGES;
      "gain_swap_adjacent":       return TEST_GAIN_SWAP_ADJACENT;
      "gain_registers":           return TEST_GAIN_REGISTERS;
      "gain_reset":               return TEST_GAIN_RESET;
      "rearm_timeout_midwait":    return TEST_REARM_TIMEOUT_MIDWAIT;
      "pileup_close_pair":        return TEST_PILEUP_CLOSE_PAIR;
      "pileup_on_fall":           return TEST_PILEUP_ON_FALL;
      "one_edge_per_rise":        return TEST_ONE_EDGE_PER_RISE;
      "rise_repeat":              return TEST_RISE_REPEAT;
      "idle_lag_write":           return TEST_IDLE_LAG_WRITE;
      "idle_settings_random":     return TEST_IDLE_SETTINGS_RANDOM;
      default: return TEST_NONE;
    endcase
  endfunction

  task automatic run(input string name);
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("T=%d", run_trees)) run_trees = 0;
    if (!$value$plusargs("us=%d", run_microseconds)) run_microseconds = 300;
    if (!$value$plusargs("records=%d", run_record_target)) run_record_target = 50000;
    prng = 32'h1234_5678 ^ (seed * 32'h9E37_79B9);
    if (cm_tb.cycle_budget == 0) cm_tb.cycle_budget = 600000;
    cm_tb.u_ring.records_log = 0;

    if (test_of(name) == TEST_NONE) begin
      tb_error($sformatf("unknown test %s", name));
      return;
    end
    run_name = name;
    run_done = 1'b0;
    run_test = test_of(name);
    wait (run_done);
  endtask

  initial begin : p_one_pair_one_tree
    wait (run_test == TEST_ONE_PAIR_ONE_TREE || run_test == TEST_RANDOM_START);
    one_pair(run_name, "model_one_tree.apb", 1, 1'b0);
    run_done = 1'b1;
  end

  initial begin : p_one_pair_trained
    wait (run_test == TEST_ONE_PAIR_TRAINED);
    one_pair(run_name, "model_trained.apb", 0, 1'b1);
    run_done = 1'b1;
  end

  initial begin : p_one_pair_random
    wait (run_test == TEST_ONE_PAIR_RANDOM);
    one_pair(run_name, "", run_trees == 0 ? 16 : run_trees, 1'b1);
    run_done = 1'b1;
  end

  initial begin : p_back_to_back
    wait (run_test == TEST_BACK_TO_BACK);
    back_to_back(run_trees == 0 ? 32 : run_trees);
    run_done = 1'b1;
  end

  initial begin : p_all_channels_lmin
    wait (run_test == TEST_ALL_CHANNELS_LMIN);
    all_channels_lmin(run_trees == 0 ? 32 : run_trees);
    run_done = 1'b1;
  end

  initial begin : p_sync_in_flight
    wait (run_test == TEST_SYNC_IN_FLIGHT);
    sync_in_flight();
    run_done = 1'b1;
  end

  initial begin : p_same_cycle_release
    wait (run_test == TEST_SAME_CYCLE_RELEASE);
    same_cycle_release();
    run_done = 1'b1;
  end

  initial begin : p_corner_pulses
    wait (run_test == TEST_CORNER_PULSES);
    corner_pulses();
    run_done = 1'b1;
  end

  initial begin : p_gate_edges
    wait (run_test == TEST_GATE_EDGES);
    gate_edges();
    run_done = 1'b1;
  end

  initial begin : p_config_while_running
    wait (run_test == TEST_CONFIG_WHILE_RUNNING);
    config_while_running();
    run_done = 1'b1;
  end

  initial begin : p_channel_select
    wait (run_test == TEST_CHANNEL_SELECT);
    channel_select();
    run_done = 1'b1;
  end

  initial begin : p_ring_full
    wait (run_test == TEST_RING_FULL);
    ring_full();
    run_done = 1'b1;
  end

  initial begin : p_ring_error
    wait (run_test == TEST_RING_ERROR);
    ring_error();
    run_done = 1'b1;
  end

  initial begin : p_reset_under_traffic
    wait (run_test == TEST_RESET_UNDER_TRAFFIC);
    reset_under_traffic();
    run_done = 1'b1;
  end

  initial begin : p_watermark
    wait (run_test == TEST_WATERMARK);
    watermark();
    run_done = 1'b1;
  end

  initial begin : p_sustained_rate
    wait (run_test == TEST_SUSTAINED_RATE);
    cm_tb.cycle_budget = 200000 + longint'(run_microseconds) * 600;
    sustained_rate(run_microseconds);
    run_done = 1'b1;
  end

  initial begin : p_histogram
    wait (run_test == TEST_HISTOGRAM);
    histogram();
    run_done = 1'b1;
  end

  initial begin : p_baseline_step
    wait (run_test == TEST_BASELINE_STEP);
    baseline_step(200);
    run_done = 1'b1;
  end

  initial begin : p_baseline_step_no_timeout
    wait (run_test == TEST_BASELINE_STEP_NO_TIMEOUT);
    baseline_step(0);
    run_done = 1'b1;
  end

  initial begin : p_tail_losses
    wait (run_test == TEST_TAIL_LOSSES);
    tail_losses();
    run_done = 1'b1;
  end

  initial begin : p_loss_accounting
    wait (run_test == TEST_LOSS_ACCOUNTING);
    cm_tb.cycle_budget = 200000 + longint'(run_microseconds) * 600;
    loss_accounting(run_microseconds);
    run_done = 1'b1;
  end

  initial begin : p_rearm_timeout_midwait
    wait (run_test == TEST_REARM_TIMEOUT_MIDWAIT);
    rearm_timeout_midwait();
    run_done = 1'b1;
  end

  initial begin : p_pileup_close_pair
    wait (run_test == TEST_PILEUP_CLOSE_PAIR);
    pileup_close_pair();
    run_done = 1'b1;
  end

  initial begin : p_pileup_on_fall
    wait (run_test == TEST_PILEUP_ON_FALL);
    pileup_on_fall();
    run_done = 1'b1;
  end

  initial begin : p_one_edge_per_rise
    wait (run_test == TEST_ONE_EDGE_PER_RISE);
    one_edge_per_rise();
    run_done = 1'b1;
  end

  initial begin : p_rise_repeat
    wait (run_test == TEST_RISE_REPEAT);
    rise_repeat();
    run_done = 1'b1;
  end

  initial begin : p_idle_lag_write
    wait (run_test == TEST_IDLE_LAG_WRITE);
    idle_lag_write();
    run_done = 1'b1;
  end

  initial begin : p_idle_settings_random
    int runs;
    int run_samples;
    wait (run_test == TEST_IDLE_SETTINGS_RANDOM);
    if (!$value$plusargs("idle_runs=%d", runs)) runs = 6;
    if (!$value$plusargs("idle_samples=%d", run_samples)) run_samples = 12000;
    cm_tb.cycle_budget = 200000 + longint'(runs) * (2 * longint'(run_samples) + 30000);
    idle_settings_random(runs, run_samples);
    run_done = 1'b1;
  end

  initial begin : p_hist_clear_race
    wait (run_test == TEST_HIST_CLEAR_RACE);
    hist_clear_race();
    run_done = 1'b1;
  end

  initial begin : p_register_access
    wait (run_test == TEST_REGISTER_ACCESS);
    register_access();
    run_done = 1'b1;
  end

  initial begin : p_histogram_edges
    wait (run_test == TEST_HISTOGRAM_EDGES);
    histogram_edges();
    run_done = 1'b1;
  end

  initial begin : p_classification
    wait (run_test == TEST_CLASSIFICATION);
    cm_tb.cycle_budget = 400000 + longint'(run_record_target) * 120;
    classification(run_record_target);
    run_done = 1'b1;
  end

  initial begin : p_training_capture
    wait (run_test == TEST_TRAINING_CAPTURE);
    cm_tb.cycle_budget = 200000 + longint'(run_microseconds) * 600;
    training_capture(run_microseconds);
    run_done = 1'b1;
  end

  initial begin : p_capture_windows
    wait (run_test == TEST_CAPTURE_WINDOWS);
    capture_windows();
    run_done = 1'b1;
  end

  initial begin : p_capture_overwrite
    wait (run_test == TEST_CAPTURE_OVERWRITE);
    capture_overwrite();
    run_done = 1'b1;
  end

  initial begin : p_capture_wait
    wait (run_test == TEST_CAPTURE_WAIT);
    capture_wait();
    run_done = 1'b1;
  end

  initial begin : p_wave_ring_full
    wait (run_test == TEST_WAVE_RING_FULL);
    wave_ring_full();
    run_done = 1'b1;
  end

  initial begin : p_wave_ring_error
    wait (run_test == TEST_WAVE_RING_ERROR);
    wave_ring_error();
    run_done = 1'b1;
  end

  initial begin : p_wave_ring_disable
    wait (run_test == TEST_WAVE_RING_DISABLE);
    wave_ring_disable();
    run_done = 1'b1;
  end

  initial begin : p_capture_reset
    wait (run_test == TEST_CAPTURE_RESET);
    capture_reset();
    run_done = 1'b1;
  end

  initial begin : p_idle_aw_pending
    wait (run_test == TEST_IDLE_AW_PENDING);
    idle_aw_pending();
    run_done = 1'b1;
  end

  initial begin : p_restart_old_b
    wait (run_test == TEST_RESTART_OLD_B);
    restart_old_b();
    run_done = 1'b1;
  end

  initial begin : p_restart_mid_entry
    wait (run_test == TEST_RESTART_MID_ENTRY);
    restart_mid_entry();
    run_done = 1'b1;
  end

  initial begin : p_capture_drain_budget
    wait (run_test == TEST_CAPTURE_DRAIN_BUDGET);
    capture_drain_budget();
    run_done = 1'b1;
  end

  initial begin : p_capture_capacity
    wait (run_test == TEST_CAPTURE_CAPACITY);
    capture_capacity();
    run_done = 1'b1;
  end

  initial begin : p_bank_swap_sustained
    wait (run_test == TEST_BANK_SWAP_SUSTAINED);
    cm_tb.cycle_budget = 400000 + longint'(run_microseconds) * 1500;
    bank_swap_sustained(run_microseconds);
    run_done = 1'b1;
  end

  initial begin : p_bank_swap_boundary
    wait (run_test == TEST_BANK_SWAP_BOUNDARY);
    cm_tb.cycle_budget = 400000;
    bank_swap_boundary();
    run_done = 1'b1;
  end

  initial begin : p_bank_swap_histogram
    wait (run_test == TEST_BANK_SWAP_HISTOGRAM);
    bank_swap_histogram();
    run_done = 1'b1;
  end

  initial begin : p_bank_swap_full
    wait (run_test == TEST_BANK_SWAP_FULL);
    bank_swap_full();
    run_done = 1'b1;
  end

  initial begin : p_bank_access_rules
    wait (run_test == TEST_BANK_ACCESS_RULES);
    bank_access_rules();
    run_done = 1'b1;
  end

  initial begin : p_multiclass_sustained
    wait (run_test == TEST_MULTICLASS_SUSTAINED);
    cm_tb.cycle_budget = 400000 + longint'(run_microseconds) * 1500;
    multiclass_sustained(run_microseconds);
    run_done = 1'b1;
  end

  initial begin : p_multiclass_registers
    wait (run_test == TEST_MULTICLASS_REGISTERS);
    multiclass_registers();
    run_done = 1'b1;
  end

  initial begin : p_multiclass_decisions
    wait (run_test == TEST_MULTICLASS_DECISIONS);
    multiclass_decisions();
    run_done = 1'b1;
  end

  initial begin : p_multiclass_disarm_race
    wait (run_test == TEST_MULTICLASS_DISARM_RACE);
    multiclass_disarm_race();
    run_done = 1'b1;
  end

  initial begin : p_hist_saturation
    wait (run_test == TEST_HIST_SATURATION);
    hist_saturation();
    run_done = 1'b1;
  end

  initial begin : p_msr_sustained
    wait (run_test == TEST_MSR_SUSTAINED);
    msr_sustained_settings();
    cm_tb.cycle_budget = 600000 + 3 * (msr_plus_count + longint'(msr_plus_d) + longint'(msr_plus_g) + 30000);
    msr_sustained();
    run_done = 1'b1;
  end

  initial begin : p_msr_edges
    wait (run_test == TEST_MSR_EDGES);
    msr_edges();
    run_done = 1'b1;
  end

  initial begin : p_msr_registers
    wait (run_test == TEST_MSR_REGISTERS);
    msr_registers();
    run_done = 1'b1;
  end

  initial begin : p_msr_saturation
    wait (run_test == TEST_MSR_SATURATION);
    msr_saturation();
    run_done = 1'b1;
  end

  initial begin : p_msr_reset
    wait (run_test == TEST_MSR_RESET);
    msr_reset();
    run_done = 1'b1;
  end

  initial begin : p_tof_sustained
    wait (run_test == TEST_TOF_SUSTAINED);
    cm_tb.cycle_budget = 300000 + longint'(run_microseconds) * 600;
    tof_sustained(run_microseconds);
    run_done = 1'b1;
  end

  initial begin : p_tof_edges
    wait (run_test == TEST_TOF_EDGES);
    tof_edges();
    run_done = 1'b1;
  end

  initial begin : p_tof_release_burst
    wait (run_test == TEST_TOF_RELEASE_BURST);
    tof_release_burst();
    run_done = 1'b1;
  end

  initial begin : p_tof_registers
    wait (run_test == TEST_TOF_REGISTERS);
    tof_registers();
    run_done = 1'b1;
  end

  initial begin : p_tof_saturation
    wait (run_test == TEST_TOF_SATURATION);
    tof_saturation();
    run_done = 1'b1;
  end

  initial begin : p_tof_reset
    wait (run_test == TEST_TOF_RESET);
    tof_reset();
    run_done = 1'b1;
  end

  initial begin : p_tof_ages
    wait (run_test == TEST_TOF_AGES);
    tof_ages();
    run_done = 1'b1;
  end

  initial begin : p_tof_random
    int rounds;
    int edges;
    wait (run_test == TEST_TOF_RANDOM);
    if (!$value$plusargs("tof_rounds=%d", rounds)) rounds = 8;
    if (!$value$plusargs("tof_edges=%d", edges)) edges = 24000;
    cm_tb.cycle_budget = 300000 + 2 * longint'(rounds) * (longint'(edges) + 20000);
    tof_random();
    run_done = 1'b1;
  end

  initial begin : p_gain_tracking
    int check_lock;
    wait (run_test == TEST_GAIN_TRACKING);
    if (!$value$plusargs("gain_lock=%d", check_lock)) check_lock = 1;
    cm_tb.cycle_budget = 400000 + longint'(run_microseconds) * 600;
    gain_tracking(run_microseconds, check_lock != 0);
    run_done = 1'b1;
  end

  initial begin : p_gain_settling
    int settle;
    int measure;
    wait (run_test == TEST_GAIN_SETTLING);
    if (!$value$plusargs("settle_us=%d", settle)) settle = 1000;
    if (!$value$plusargs("measure_us=%d", measure)) measure = 2000;
    cm_tb.cycle_budget = 600000 + (longint'(settle) + longint'(measure)) * 600;
    gain_settling(settle, measure);
    run_done = 1'b1;
  end

  initial begin : p_gain_edges
    wait (run_test == TEST_GAIN_EDGES);
    cm_tb.cycle_budget = 1500000;
    gain_edges();
    run_done = 1'b1;
  end

  initial begin : p_gain_swap_adjacent
    wait (run_test == TEST_GAIN_SWAP_ADJACENT);
    cm_tb.cycle_budget = 400000;
    gain_swap_adjacent();
    run_done = 1'b1;
  end

  initial begin : p_gain_registers
    wait (run_test == TEST_GAIN_REGISTERS);
    gain_registers();
    run_done = 1'b1;
  end

  initial begin : p_gain_reset
    wait (run_test == TEST_GAIN_RESET);
    gain_reset();
    run_done = 1'b1;
  end

  // The gate-level file list does not compile the header's C file, so the
  // header test is left out of that build. Verilator makes each step of the
  // test one C++ function of some 30,000 lines, whose compile alone took
  // longer than the model build time-out, so the test runs in the second
  // simulator only.
  initial begin : p_register_header
    wait (run_test == TEST_REGISTER_HEADER);
`ifdef GATE_LEVEL
    tb_error("register_header needs the header's C file, which the gate-level build leaves out");
`elsif VERILATOR
    tb_error("register_header runs in the second simulator only");
`else
    register_header();
`endif
    run_done = 1'b1;
  end

endmodule
