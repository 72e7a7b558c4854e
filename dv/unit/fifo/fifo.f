// ============================================================================
// fifo.f : FIFO unit test build
// ============================================================================

rtl/cm_pkg.sv
rtl/lib/cm_fifo.sv
dv/checkers/cm_fifo_checker.sv
dv/unit/fifo/tb_cm_fifo.sv
