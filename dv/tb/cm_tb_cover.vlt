// ============================================================================
// cm_tb_cover.vlt : coverage build waivers and exclusions
// ============================================================================
`verilator_config

// The ring status busy field reads the draining field of the same packed
// struct. Conditional-operator counters keep Verilator from splitting the
// struct, so it reports the two fields as a combinational loop.
lint_off -rule UNOPTFLAT -file "*rtl/cm_top.sv" -match "*dma_regs_*_status*"

// ============================================================================
// Exclusions
// ============================================================================
// Each exclusion names its lines, and a holds line gives the text of the
// first one, so the coverage report fails once an edit has moved it.

// A bin saturates only after 2^24 - 1 hits, more records than any test of
// the list produces.
// holds: assign count_next
coverage_off -file "*rtl/cm_hist.sv" -lines 208

// The four trigger states use every 2-bit code, so the default arm of the
// state case cannot be reached.
// holds: default: begin
coverage_off -file "*rtl/cm_front.sv" -lines 382-384

// The sixteen channel registers use every 4-bit word offset, so the default
// arm of the read decode cannot be reached.
// holds: default:
coverage_off -file "*rtl/cm_regs_channel.sv" -lines 252

// The eight ring registers use every 3-bit word offset, so the default arm
// of the read decode cannot be reached.
// holds: default:
coverage_off -file "*rtl/cm_regs_ring.sv" -lines 128
