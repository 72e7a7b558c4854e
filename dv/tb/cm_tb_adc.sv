// ============================================================================
// cm_tb_adc.sv : ADC models for the sixteen channels
// ============================================================================

`timescale 1ps / 1ps

module cm_tb_adc
  import cm_pkg::*;
  import cm_tb_pkg::*;
(
    input  logic                                  clk,
    output logic [NUM_CHANNELS-1:0]               adc_valid,
    output logic [NUM_CHANNELS-1:0][SAMPLE_W-1:0] adc_data
);

  // ==========================================================================
  // Controls
  // ==========================================================================
  bit                          running;
  bit                          drive_in_reset;
  bit     [NUM_CHANNELS-1:0]   phase;
  int                          overruns_pending [NUM_CHANNELS];
  int                          underruns_pending[NUM_CHANNELS];
  longint                      valids_sent;

  bit     [NUM_CHANNELS-1:0]   last_regular;
  logic   [SAMPLE_W-1:0]       last_code        [NUM_CHANNELS];

  // Generator sample i of channel c arrives at edge first_edge[c] + 2 i
  longint                      first_edge       [NUM_CHANNELS];
  bit                          log_codes;
  int                          codes            [NUM_CHANNELS][$];
  bit                          repeats          [NUM_CHANNELS][$];

  // Codes that replace the generator's on the channel's next regular samples
  int                          driven           [NUM_CHANNELS][$];

  // Arrival edge parity of every channel; bit c set puts channel c on odd edges
  function automatic void set_phase(bit [NUM_CHANNELS-1:0] parity);
    phase = parity;
  endfunction

  function automatic void start();
    running = 1'b1;
  endfunction

  function automatic void stop();
    running = 1'b0;
  endfunction

  // An extra valid one edge after the channel's next regular sample
  function automatic void inject_overrun(int ch);
    overruns_pending[ch]++;
  endfunction

  // The channel's next regular valid is left out
  function automatic void inject_underrun(int ch);
    underruns_pending[ch]++;
  endfunction

  // ==========================================================================
  // Sample stream
  // ==========================================================================
  initial begin
    longint arrival;
    int     code;

    adc_valid = '0;
    adc_data  = '0;
    foreach (last_code[ch]) last_code[ch] = '0;
    foreach (first_edge[ch]) first_edge[ch] = -1;

    forever begin
      @(posedge clk);

      // Report what the block sees at this edge
      #(AT_SAMPLES);
      if (!tb_in_reset && tb_edge >= 0) begin
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          if (adc_valid[ch]) begin
            cm_model_sample(ch, tb_edge, int'(adc_data[ch]));
            valids_sent++;
          end
        end
      end

      // Drive the samples that arrive at the next edge
      #(AT_DRIVE - AT_SAMPLES);
      arrival = tb_edge + 1;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        bit regular;
        regular        = running && (tb_edge >= 1 || drive_in_reset)
                         && (arrival[0] == phase[ch]);
        adc_valid[ch]  = 1'b0;
        if (regular) begin
          code = pg_next(ch);
          if (driven[ch].size() > 0) code = driven[ch].pop_front();
          if (first_edge[ch] < 0) first_edge[ch] = arrival;
          if (log_codes) begin
            codes[ch].push_back(code);
            repeats[ch].push_back(underruns_pending[ch] > 0);
          end
          if (underruns_pending[ch] > 0) begin
            underruns_pending[ch]--;
            last_regular[ch] = 1'b0;
          end else begin
            adc_valid[ch]    = 1'b1;
            adc_data[ch]     = SAMPLE_W'(code);
            last_code[ch]    = SAMPLE_W'(code);
            last_regular[ch] = 1'b1;
          end
        end else begin
          if (last_regular[ch] && overruns_pending[ch] > 0) begin
            overruns_pending[ch]--;
            adc_valid[ch] = 1'b1;
            adc_data[ch]  = last_code[ch] ^ SAMPLE_W'(1);
          end
          last_regular[ch] = 1'b0;
        end
      end
    end
  end

endmodule
