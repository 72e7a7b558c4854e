// ============================================================================
// msr.f : multiplicity analyzer unit test build
// ============================================================================

rtl/cm_pkg.sv
rtl/sim/cm_ram_1rw.sv
rtl/sim/cm_ram_1r1w.sv
rtl/cm_msr_history.sv
rtl/cm_bin_array.sv
rtl/cm_msr_totals.sv
rtl/cm_msr.sv
dv/checkers/cm_msr_checker.sv
+incdir+dv/unit/msr
dv/unit/msr/tb_cm_msr.sv
dv/model/cm_model_msr.c
