// ============================================================================
// ram_1rw.f : ASAP7 single-port RAM wrapper unit test build
// ============================================================================

rtl/asap7/cm_ram_1rw.sv
dv/gate/cm_gate_ram_1rw.sv
dv/gate/fakeram_256x64.sv
dv/gate/fakeram7_64x25.sv
dv/gate/fakeram7_256x32.sv
dv/gate/fakeram7_2048x39.sv
dv/unit/ram/tb_cm_ram_1rw.sv
