// ============================================================================
// cm_formal_msr.sv : reduced analyzer for the window count proofs
// ============================================================================

module cm_formal_msr
  import cm_pkg::*;
#(
    parameter int unsigned NUM_CHAN      = 4,
    parameter int unsigned HISTORY_WORDS = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         [NUM_CHAN-1:0] env_neutron_i,
    input logic         [NUM_CHAN-1:0] env_gamma_i,
    input logic         [NUM_CHAN-1:0] env_pileup_i,
    input logic         [NUM_CHAN-1:0] env_saturated_i,
    input logic         [    TS_W-1:0] env_ts_i,
    input msr_cfg_t                    env_cfg_i,
    input msr_command_t                env_command_i,
    input msr_read_t                   env_read_i
);

  // The results and the status are left open, so that synthesis drops the
  // bins and totals, which no proved property reads
  msr_rdata_t  rdata;
  msr_status_t status;

  // A task that defines MSR_FIXED_GATES ties P, G and D to constants, so
  // that every history look-up of the proof is at a constant age. The
  // other fields stay free.
  msr_cfg_t cfg;

  always_comb begin
    cfg = env_cfg_i;
`ifdef MSR_FIXED_GATES
    cfg.predelay = MSR_PREDELAY_W'(`MSR_PREDELAY);
    cfg.gate     = MSR_GATE_W'(`MSR_GATE);
    cfg.delay    = MSR_DELAY_W'(`MSR_DELAY);
`endif
  end

  cm_msr #(
      .NUM_CHAN     (NUM_CHAN),
      .HISTORY_WORDS(HISTORY_WORDS)
  ) u_msr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .rel_msr_neutron_i  (env_neutron_i),
      .rel_msr_gamma_i    (env_gamma_i),
      .rel_msr_pileup_i   (env_pileup_i),
      .rel_msr_saturated_i(env_saturated_i),
      .time_msr_ts_i      (env_ts_i),
      .regs_msr_cfg_i     (cfg),
      .regs_msr_command_i (env_command_i),
      .regs_msr_read_i    (env_read_i),
      .msr_regs_rdata_o   (rdata),
      .msr_regs_status_o  (status)
  );

endmodule
