// ============================================================================
// tree.f : tree engine unit test build
// ============================================================================

rtl/cm_pkg.sv
rtl/lib/cm_sync.sv
rtl/lib/cm_rst_sync.sv
rtl/lib/cm_fifo.sv
rtl/sim/cm_ram_1rw.sv
rtl/sim/cm_ram_1r1w.sv
rtl/cm_tree_level.sv
rtl/cm_tree.sv
dv/checkers/cm_fifo_checker.sv
dv/checkers/cm_tree_checker.sv
dv/unit/tree/tb_cm_tree.sv
-f dv/model/model.f
dv/model/cm_feature_vectors.c
dv/gen/cm_pulsegen.c
dv/gen/cm_pulsegen_compton.c
