// ============================================================================
// tb.f : top-level testbench build
// ============================================================================

-f rtl/cm_sim.f
-f dv/checkers/checkers.f
dv/tb/cm_tb_pkg.sv
dv/tb/cm_tb_adc.sv
dv/tb/cm_tb_apb.sv
dv/tb/cm_tb_axi_mem.sv
dv/tb/cm_tb_strobes.sv
dv/tb/cm_tb_ring.sv
dv/tb/cm_tb_wave.sv
+incdir+dv/tb
dv/tb/cm_tb_test.sv
dv/tb/cm_tb_cover.sv
dv/tb/cm_tb_cover_tof.sv
dv/tb/cm_tb_cover_gain.sv
dv/tb/cm_tb.sv
-f dv/model/model.f
dv/gen/cm_pulsegen.c
dv/gen/cm_pulsegen_compton.c
dv/tb/cm_tb_header.c
