// ============================================================================
// cm_rtl.f : unit RTL files of both builds
// ============================================================================

rtl/cm_adc.sv
rtl/cm_front.sv
rtl/cm_wbuf.sv
rtl/cm_feat.sv
rtl/cm_pair.sv
rtl/cm_cfd_lane.sv
rtl/cm_time.sv
rtl/cm_arb.sv
rtl/cm_tree.sv
rtl/cm_rel.sv
rtl/cm_fab.sv
rtl/cm_fab_wave.sv
rtl/cm_fab_stage.sv
rtl/cm_dma.sv
rtl/cm_hist.sv
rtl/cm_regs.sv
rtl/cm_top.sv
rtl/cm_dma_ring.sv
rtl/cm_dma_axi.sv
rtl/cm_dma_format.sv
rtl/cm_tree_level.sv
rtl/cm_regs_counter.sv
rtl/cm_regs_channel.sv
rtl/cm_regs_ring.sv
rtl/cm_regs_calc.sv
rtl/cm_regs_apb.sv
rtl/cm_regs_bank.sv
rtl/cm_regs_msr.sv
rtl/cm_regs_global_counters.sv
rtl/cm_msr.sv
rtl/cm_msr_history.sv
rtl/cm_bin_array.sv
rtl/cm_msr_totals.sv
rtl/cm_tof.sv
rtl/cm_tof_slot.sv
rtl/cm_regs_tof.sv
rtl/cm_regs_global.sv
rtl/cm_gain.sv
rtl/cm_regs_gain.sv
