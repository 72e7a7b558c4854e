// ============================================================================
// ram_1rw.f : ASAP7 single-port RAM wrapper unit test build
// ============================================================================

rtl/asap7/cm_ram_1rw.sv
dv/gate/cm_gate_ram_1rw.sv
dv/gate/fakeram_256x64.sv
dv/gate/fakeram7_64x25.sv
dv/gate/fakeram7_256x32.sv
dv/gate/fakeram7_2048x39.sv
dv/gate/fakeram_64x20.sv
dv/gate/fakeram7_64x21.sv
dv/gate/fakeram_64x22.sv
dv/gate/fakeram7_64x28.sv
dv/gate/fakeram_32x46.sv
dv/gate/fakeram_512x8.sv
dv/gate/fakeram7_128x64.sv
dv/gate/fakeram7_256x34.sv
dv/gate/fakeram_256x128.sv
dv/gate/fakeram7_256x256.sv

// The macro rule picks fakeram7_64x256 for no shape that fits in 16 macros.
// Its model is listed so that a wrong choice of it fails the test instead of
// the build.
dv/gate/fakeram7_64x256.sv

dv/unit/ram/tb_cm_ram_1rw.sv
