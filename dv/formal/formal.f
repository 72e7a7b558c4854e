// ============================================================================
// formal.f : simulation build of the engine path
// ============================================================================

rtl/cm_pkg.sv
rtl/lib/cm_fifo.sv
rtl/sim/cm_ram_1r1w.sv
rtl/cm_arb.sv
rtl/cm_rel.sv
dv/checkers/cm_fifo_checker.sv
dv/checkers/cm_arb_checker.sv
dv/checkers/cm_rel_checker.sv
dv/formal/cm_formal_tree.sv
dv/formal/cm_formal_checker.sv
dv/formal/cm_formal_engine.sv
dv/formal/tb_cm_formal.sv
