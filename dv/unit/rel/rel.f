// ============================================================================
// rel.f : release stage unit test build
// ============================================================================

rtl/cm_pkg.sv
rtl/lib/cm_fifo.sv
rtl/sim/cm_ram_1r1w.sv
rtl/sim/cm_ram_1rw.sv
rtl/cm_rel.sv
rtl/cm_regs.sv
rtl/cm_regs_apb.sv
rtl/cm_regs_bank.sv
rtl/cm_regs_calc.sv
rtl/cm_regs_channel.sv
rtl/cm_regs_counter.sv
rtl/cm_regs_gain.sv
rtl/cm_regs_global.sv
rtl/cm_regs_global_counters.sv
rtl/cm_regs_msr.sv
rtl/cm_regs_ring.sv
rtl/cm_regs_tof.sv
dv/checkers/cm_fifo_checker.sv
dv/checkers/cm_rel_checker.sv
dv/checkers/cm_rel_fine_checker.sv
dv/checkers/cm_regs_checker.sv
dv/unit/rel/tb_cm_rel.sv
