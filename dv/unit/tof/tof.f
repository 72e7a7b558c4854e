// ============================================================================
// tof.f : time-of-flight unit test build
// ============================================================================

rtl/cm_pkg.sv
rtl/sim/cm_ram_1r1w.sv
rtl/cm_bin_array.sv
rtl/cm_tof_slot.sv
rtl/cm_tof.sv
dv/checkers/cm_tof_checker.sv
dv/checkers/cm_tof_port_checker.sv
+incdir+dv/unit/tof
dv/unit/tof/tb_cm_tof.sv
dv/model/cm_model_tof.c
