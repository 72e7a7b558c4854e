// ============================================================================
// reset.f : reset test around the cm_top netlist
// ============================================================================

// The netlist and the PDK cell models are added on the command line
rtl/cm_pkg.sv
dv/gate/cm_gate_ram_1rw.sv
dv/gate/cm_gate_ram_1r1w.sv
dv/gate/fakeram_256x64.sv
dv/gate/fakeram7_64x25.sv
dv/gate/fakeram7_256x32.sv
dv/gate/fakeram7_2048x39.sv
dv/gate/fakeregfile_32x46.sv
dv/gate/fakeregfile_64x64.sv
dv/gate/fakeregfile_128x64.sv
dv/gate/cm_gate_reset_tb.sv
