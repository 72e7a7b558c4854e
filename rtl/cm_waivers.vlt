`verilator_config
// Package constants are shared by every unit, and no single build reads them all
lint_off -rule UNUSEDPARAM -file "*rtl/cm_pkg.sv"
