// ============================================================================
// rel.f : simulation build of the release stage harness
// ============================================================================

rtl/cm_pkg.sv
rtl/lib/cm_fifo.sv
rtl/sim/cm_ram_1r1w.sv
rtl/cm_rel.sv
dv/checkers/cm_fifo_checker.sv
dv/checkers/cm_rel_checker.sv
dv/checkers/cm_rel_fine_checker.sv
dv/formal/cm_formal_rel.sv
dv/formal/tb_cm_formal_rel.sv
