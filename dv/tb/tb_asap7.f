// ============================================================================
// tb_asap7.f : top-level testbench build with the ASAP7 RAM wrappers
// ============================================================================

// The RAMs are the wrappers of the synthesis build over the macro models.
// With MACRO_RAMS a test that presets words of the simulation RAM model
// stops with an error.
+define+MACRO_RAMS
-f rtl/cm_syn.f
dv/gate/cm_gate_ram_1rw.sv
dv/gate/cm_gate_ram_1r1w.sv
dv/gate/fakeram_256x64.sv
dv/gate/fakeram7_64x25.sv
dv/gate/fakeram7_256x32.sv
dv/gate/fakeram7_2048x39.sv
dv/gate/fakeregfile_32x46.sv
dv/gate/fakeregfile_64x64.sv
dv/gate/fakeregfile_128x64.sv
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
