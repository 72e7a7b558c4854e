// ============================================================================
// cm_syn.f : synthesis build of cm_top
// ============================================================================

rtl/cm_pkg.sv
rtl/lib/cm_sync.sv
rtl/lib/cm_rst_sync.sv
rtl/lib/cm_fifo.sv
rtl/asap7/cm_ram_1rw.sv
rtl/asap7/cm_ram_1r1w.sv
-f rtl/cm_rtl.f
