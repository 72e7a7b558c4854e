// ============================================================================
// cm_tb_cover.vlt : coverage build waivers and exclusions
// ============================================================================
`verilator_config

// The ring status busy field reads the draining field of the same packed
// struct. Conditional-operator counters keep Verilator from splitting the
// struct, so it reports the two fields as a combinational loop.
lint_off -rule UNOPTFLAT -file "*rtl/cm_top.sv" -match "*dma_regs_*_status*"

// ============================================================================
// Instrumented files
// ============================================================================

// Only RTL lines and branches are reported, so the testbench and the checkers
// are built without line points. Their cover groups and cover properties are
// kept, because these do not depend on line coverage.
coverage_off -file "dv/*"

// ============================================================================
// Exclusions
// ============================================================================
// Each exclusion names its lines, and a holds line gives the text of the
// first one, so the coverage report fails once an edit has moved it.

// The trigger state register is reset to START and loaded only with the
// case's own next state, one of the five states, so the default arm for the
// three unused 3-bit codes cannot be reached.
// holds: default: begin
coverage_off -file "*rtl/cm_front.sv" -lines 512-514

// The sixteen channel registers use every 4-bit word offset, so the default
// arm of the read decode cannot be reached.
// holds: default:
coverage_off -file "*rtl/cm_regs_channel.sv" -lines 254

// The eight ring registers use every 3-bit word offset, so the default arm
// of the read decode cannot be reached.
// holds: default:
coverage_off -file "*rtl/cm_regs_ring.sv" -lines 128

// The four states of the time-of-flight unit fill their 2-bit code, so the
// default arm is reached only by an unknown state before reset, which a
// two-state build never holds.
// holds: default: ;
coverage_off -file "*rtl/cm_tof.sv" -lines 87

// The functions that choose the macro of the single-port wrapper are called
// only to set its localparams. They run during elaboration alone, so no
// simulation reaches their lines.
// holds: function automatic macro_t macro_shape
coverage_off -file "*rtl/asap7/cm_ram_1rw.sv" -lines 35-82

// The functions that choose the macro of the register-file wrapper are called
// only to set its localparams, as in the single-port wrapper.
// holds: function automatic macro_t macro_shape
coverage_off -file "*rtl/asap7/cm_ram_1r1w.sv" -lines 37-72

// ============================================================================
// Cover point waivers
// ============================================================================

// One channel's decisions reach the gain unit at adjacent edges only across a
// swap from 64 trees to one, after an engine wait of 961 edges, and the
// engine has not been seen to wait more than 15 T = 960. gain_swap_adjacent
// asks for the case and fails as a known issue, and the unit bench and the
// gain proof take adjacent decisions of one channel.
// waive: cg_gain_step.cp_kind.adjacent_edges
// waive: cg_gain_step.cp_kind.adjacent_counted
