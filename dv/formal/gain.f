// ============================================================================
// gain.f : simulation build of the gain tracking harness
// ============================================================================

rtl/cm_pkg.sv
rtl/cm_gain.sv
dv/checkers/cm_gain_checker.sv
dv/checkers/cm_gain_ref_checker.sv
dv/formal/tb_cm_formal_gain.sv
