// ============================================================================
// ram_1r1w.f : ASAP7 one-read one-write RAM unit test build
// ============================================================================

rtl/asap7/cm_ram_1r1w.sv
dv/gate/cm_gate_ram_1r1w.sv
dv/gate/fakeregfile_32x46.sv
dv/gate/fakeregfile_64x64.sv
dv/gate/fakeregfile_128x64.sv
dv/unit/ram/tb_cm_ram_1r1w.sv
