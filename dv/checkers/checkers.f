// ============================================================================
// checkers.f : bound assertion checkers
// ============================================================================

dv/checkers/cm_fifo_checker.sv
dv/checkers/cm_hist_checker.sv
dv/checkers/cm_fab_checker.sv
dv/checkers/cm_dma_checker.sv
dv/checkers/cm_dma_ring_checker.sv
dv/checkers/cm_rel_checker.sv
dv/checkers/cm_arb_checker.sv
dv/checkers/cm_tree_checker.sv
dv/checkers/cm_regs_checker.sv
dv/checkers/cm_adc_checker.sv
dv/checkers/cm_front_checker.sv
dv/checkers/cm_wbuf_checker.sv
dv/checkers/cm_feat_checker.sv
dv/checkers/cm_time_checker.sv
dv/checkers/cm_fab_wave_checker.sv
dv/checkers/cm_msr_checker.sv
dv/checkers/cm_tof_checker.sv
dv/checkers/cm_rel_fine_checker.sv
dv/checkers/cm_tof_port_checker.sv
dv/checkers/cm_gain_checker.sv
dv/checkers/cm_gain_ref_checker.sv
