// ============================================================================
// gain.f : gain tracking unit test build
// ============================================================================

rtl/cm_pkg.sv
rtl/cm_gain.sv
dv/checkers/cm_gain_checker.sv
+incdir+dv/unit/gain
dv/unit/gain/tb_cm_gain.sv
dv/model/cm_model_gain.c
