// ============================================================================
// pair.f : pair datapath unit test build
// ============================================================================

rtl/cm_pkg.sv
rtl/lib/cm_sync.sv
rtl/lib/cm_rst_sync.sv
rtl/lib/cm_fifo.sv
rtl/sim/cm_ram_1rw.sv
rtl/sim/cm_ram_1r1w.sv
rtl/cm_time.sv
rtl/cm_cfd_lane.sv
rtl/cm_adc.sv
rtl/cm_front.sv
rtl/cm_wbuf.sv
rtl/cm_feat.sv
dv/checkers/cm_fifo_checker.sv
dv/checkers/cm_adc_checker.sv
dv/checkers/cm_front_checker.sv
dv/checkers/cm_time_checker.sv
dv/checkers/cm_wbuf_checker.sv
dv/checkers/cm_feat_checker.sv
+incdir+dv/unit/pair
dv/unit/pair/tb_cm_pair.sv
-f dv/model/model.f
dv/gen/cm_pulsegen.c
dv/gen/cm_pulsegen_compton.c
