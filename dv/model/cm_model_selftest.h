// ============================================================================
// cm_model_selftest.h : checks and stimulus shared by the self-test files
// ============================================================================

#ifndef CM_MODEL_SELFTEST_H
#define CM_MODEL_SELFTEST_H

#include <stdint.h>

// ============================================================================
// Checks
// ============================================================================
void check(int ok, const char *name, long long got, long long expected);

// Each argument is evaluated once, because some are calls that pop a queue.
#define CHECK_EQ(name, got, expected)                 \
  do {                                                \
    long long got_value      = (long long)(got);      \
    long long expected_value = (long long)(expected); \
    check(got_value == expected_value, name, got_value, expected_value); \
  } while (0)

// ============================================================================
// Stimulus
// ============================================================================
// First sample of the test pulse
#define PULSE_AT 100

int      pulse_code(int64_t m);
void     waveform(int64_t step, int height, int count, const int64_t *pulses);
void     run_samples(const int *delay, uint32_t channels, int64_t last);
uint64_t word64(const uint32_t *words, int index);
int32_t  field21(uint64_t word, int lsb);
void     load_root_tree(uint32_t root);

// Class decisions, also taken by the gain cases
int  decide(int flags, int *margin, int *model_class);
void set_threshold(int threshold);

// ============================================================================
// Cases
// ============================================================================
// Registers, engine and trigger states
void case_registers(void);
void case_latency(void);
void case_ratio(void);
void case_pulse(void);
void case_round_robin(void);
void case_sync(void);
void case_trigger_states(void);

// Model banks and classes
void case_banks(void);
void case_bank_transfers(void);
void case_class_registers(void);
void case_class_decision(void);
void case_class_records(void);

// Multiplicity analyzer
void case_msr_reset(void);
void case_msr_same_edge(void);
void case_msr_gate_one(void);
void case_msr_sixteen(void);
void case_msr_deepest(void);
void case_msr_stop_filling(void);
void case_msr_saturation(void);
void case_msr_refusals(void);
void case_msr_transfers(void);

// Time of flight
void case_tof_reset(void);
void case_tof_pairs(void);
void case_tof_wide(void);
void case_tof_saturation(void);
void case_tof_refusals(void);
void case_tof_transfers(void);
void case_tof_bound(void);
void case_tof_later_role(void);
void case_tof_model(void);
void case_tof_early(void);

// Gain tracking
void case_gain_windows(void);
void case_gain_excess(void);
void case_gain_bounds(void);
void case_gain_registers(void);
void case_gain_lags(void);
void case_gain_commands(void);
void case_gain_pulses(void);
void case_gain_load_edge(void);

// Rising edges and the re-arm timeout
void case_front_pair_offsets(void);
void case_front_step_threshold(void);
void case_front_zero_threshold(void);
void case_front_hidden(void);
void case_front_seed(void);
void case_front_timeout_write(void);
void case_front_threshold_write(void);
void case_front_fall_pulse(void);
void case_front_near_threshold(void);
void case_front_repeat_rise(void);
void case_front_slow_start(void);
void case_front_step_edge(void);

// Waveform request fates
void case_wave_fates(void);

#endif
