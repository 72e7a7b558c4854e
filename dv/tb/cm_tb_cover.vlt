// ============================================================================
// cm_tb_cover.vlt : coverage build waivers and exclusions
// ============================================================================
`verilator_config

// The ring status busy field reads the draining field of the same packed
// struct. Conditional-operator counters keep Verilator from splitting the
// struct, so it reports the two fields as a combinational loop.
lint_off -rule UNOPTFLAT -file "*rtl/cm_top.sv" -match "*dma_regs_*_status*"
