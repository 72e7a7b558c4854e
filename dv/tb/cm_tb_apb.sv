// ============================================================================
// cm_tb_apb.sv : APB4 host driver checked against the model
// ============================================================================

`timescale 1ps / 1ps

module cm_tb_apb
  import cm_pkg::*;
  import cm_tb_pkg::*;
(
    input  logic                    clk,
    output logic                    psel,
    output logic                    penable,
    output logic                    pwrite,
    output logic [  APB_ADDR_W-1:0] paddr,
    output logic [  APB_DATA_W-1:0] pwdata,
    output logic [APB_DATA_W/8-1:0] pstrb,
    output logic [             2:0] pprot,
    input  logic                    pready,
    input  logic [  APB_DATA_W-1:0] prdata,
    input  logic                    pslverr
);

  localparam int unsigned MAX_WAIT = 64;

  import "DPI-C" function void cm_model_wave_ring_write(
      input int offset, input int unsigned data, input int strb, input longint edge_k);

  // How an operation reaches the model
  localparam int IDLE_LOW    = 0;
  localparam int IDLE_HIGH   = 1;
  localparam int IDLE_STATUS = 2;

  localparam int OUTCOME_ANY     = 0;
  localparam int OUTCOME_OKAY    = 1;
  localparam int OUTCOME_REFUSED = 2;

  localparam int READ_PLAIN  = 0;
  localparam int READ_MODEL  = 1;
  localparam int READ_ERROR  = 2;
  localparam int READ_EXPECT = 3;

  bit          compare_reads = 1'b1;
  int unsigned writes_done;
  int unsigned reads_done;
  int unsigned wait_max;

  // Setup edge of the last transfer, for the model's judgment of it
  longint      setup_edge;

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  // ==========================================================================
  // Operation slot
  // ==========================================================================
  // Callers post one operation and wait for its response, so the bus
  // sequence exists once and is not copied into every caller.
  bit          busy;
  bit          request;
  bit          response;
  bit          request_write;
  int          request_addr;
  int unsigned request_data;
  int          request_strb;
  int          request_idle;
  int          request_outcome;
  int          request_read;
  int unsigned request_expected;
  string       request_label;
  int unsigned response_data;
  bit          response_error;

  task automatic call(input bit write, input int addr, input int unsigned data, input int strb,
                      input int idle, input int outcome, input int read_mode,
                      input int unsigned expected, input string label,
                      output int unsigned rdata, output bit error);
    while (busy) @(posedge clk);
    busy             = 1'b1;
    request_write    = write;
    request_addr     = addr;
    request_data     = data;
    request_strb     = strb;
    request_idle     = idle;
    request_outcome  = outcome;
    request_read     = read_mode;
    request_expected = expected;
    request_label    = label;
    request          = 1'b1;
    wait (response);
    response = 1'b0;
    rdata    = response_data;
    error    = response_error;
    busy     = 1'b0;
  endtask

  // ==========================================================================
  // Bus
  // ==========================================================================
  bit release_due;

  // Bus release after a completed transfer, ahead of the next drive time
  initial begin
    forever begin
      @(posedge clk);
      #(AT_DRIVE - 50);
      if (release_due) begin
        release_due = 1'b0;
        psel        = 1'b0;
        penable     = 1'b0;
        pwrite      = 1'b0;
        pstrb       = 4'h0;
      end
    end
  end

  // Returns after the completion edge, at AT_HOST, with done_edge set to it
  task automatic transfer(input bit write, input int addr, input int unsigned wdata,
                          input int strb, output int unsigned rdata, output bit error,
                          output longint done_edge);
    int waited;
    bit ready;

    @(posedge clk);
    #(AT_DRIVE);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = APB_ADDR_W'(addr);
    pwdata  = write ? wdata : 32'h0;
    pstrb   = write ? 4'(strb) : 4'h0;
    pprot   = 3'b010;

    @(posedge clk);
    #(AT_DRIVE);
    penable = 1'b1;

    waited = 0;
    ready  = 1'b0;
    rdata  = '0;
    error  = 1'b0;
    do begin
      @(posedge clk);
      ready = pready;
      rdata = prdata;
      error = pslverr;
      waited++;
      if (waited > MAX_WAIT + 1 || tb_in_reset) break;
    end while (!ready);
    if (waited - 1 > int'(wait_max)) wait_max = waited - 1;

    #(AT_HOST);
    done_edge  = tb_edge;
    setup_edge = done_edge - longint'(waited);
    if (!ready && !tb_in_reset) begin
      tb_error($sformatf("APB %s 0x%04h did not complete within %0d cycles",
                         write ? "write" : "read", addr, MAX_WAIT));
    end
    release_due = 1'b1;
  endtask

  // ==========================================================================
  // Operation server
  // ==========================================================================
  initial begin
    int unsigned rdata;
    int unsigned status;
    int unsigned expected;
    bit          error;
    bit          idle;
    longint      done_edge;
    int          model_error;

    forever begin
      wait (request);
      request = 1'b0;

      // Idle state handed to the model
      idle = request_idle == IDLE_HIGH;
      if (request_idle == IDLE_STATUS) begin
        transfer(1'b0, REG_STATUS, 0, 0, status, error, done_edge);
        idle = status[STATUS_IDLE];
      end

      transfer(request_write, request_addr, request_data, request_strb, rdata, error, done_edge);

      if (request_write) begin
        writes_done++;
        cm_model_apb_transfer(setup_edge, int'(error), rdata);
        model_error = cm_model_apb_write(request_addr, request_data, request_strb, done_edge,
                                         int'(idle));
        if (model_error != int'(error)) begin
          tb_error($sformatf("APB write 0x%04h <- 0x%08h strb %h (idle %0d): PSLVERR expected %0d, seen %0d",
                             request_addr, request_data, request_strb, idle, model_error, error));
        end
        if (!error && request_addr >= RING_WAVE && request_addr < RING_WAVE + 'h40) begin
          cm_model_wave_ring_write(request_addr - RING_WAVE, request_data, request_strb, done_edge);
        end
        if (!error && request_addr >= CH_BASE
            && request_addr < CH_BASE + CH_STRIDE * NUM_CHANNELS
            && (request_addr - CH_BASE) % CH_STRIDE == CH_SINKS && request_strb == 'hF) begin
          tb_sinks[(request_addr-CH_BASE)/CH_STRIDE] = request_data & 'hFFF;
        end
      end else begin
        reads_done++;
        if (request_read == READ_ERROR) begin
          model_error = cm_model_apb_read_error(request_addr, int'(idle));
          tb_reads_checked++;
          if (model_error != int'(error)) begin
            tb_error($sformatf("APB read 0x%04h (idle %0d): PSLVERR expected %0d, seen %0d",
                               request_addr, idle, model_error, error));
          end
        end else if (request_read == READ_EXPECT) begin
          tb_reads_checked++;
          if (error || rdata !== request_expected) begin
            tb_error($sformatf("%s at 0x%04h: expected 0x%08h, seen 0x%08h (PSLVERR %0d)",
                               request_label, request_addr, request_expected, rdata, error));
          end
        end else if (request_read == READ_MODEL && compare_reads && !error) begin
          cm_model_apb_transfer(setup_edge, int'(error), rdata);
          if (cm_model_apb_read(request_addr, expected) != 0) begin
            tb_reads_checked++;
            if (expected != rdata) begin
              tb_error($sformatf("APB read 0x%04h: expected 0x%08h (model), seen 0x%08h",
                                 request_addr, expected, rdata));
            end
          end
        end
      end

      if (request_outcome == OUTCOME_OKAY && error) begin
        tb_error($sformatf("APB %s 0x%04h <- 0x%08h refused", request_write ? "write" : "read",
                           request_addr, request_data));
      end
      if (request_outcome == OUTCOME_REFUSED && !error) begin
        tb_error($sformatf("APB %s 0x%04h <- 0x%08h strb %h accepted, PSLVERR expected",
                           request_write ? "write" : "read", request_addr, request_data,
                           request_strb));
      end

      response_data  = rdata;
      response_error = error;
      response       = 1'b1;
    end
  end

  // ==========================================================================
  // Reads
  // ==========================================================================
  // Compared with the model when it knows the value
  task automatic read(input int addr, output int unsigned data, output bit error);
    call(1'b0, addr, 0, 0, IDLE_LOW, OUTCOME_ANY, READ_MODEL, 0, "", data, error);
  endtask

  task automatic read_ok(input int addr, output int unsigned data);
    bit error;
    call(1'b0, addr, 0, 0, IDLE_LOW, OUTCOME_OKAY, READ_MODEL, 0, "", data, error);
  endtask

  // Compared with a value given by the specification
  task automatic read_expect(input int addr, input int unsigned expected, input string what);
    int unsigned data;
    bit          error;
    call(1'b0, addr, 0, 0, IDLE_LOW, OUTCOME_ANY, READ_EXPECT, expected, what, data, error);
  endtask

  // PSLVERR compared with the model's for a known idle state
  task automatic read_error_expect(input int addr, input bit idle);
    int unsigned data;
    bit          error;
    call(1'b0, addr, 0, 0, idle ? IDLE_HIGH : IDLE_LOW, OUTCOME_ANY, READ_ERROR, 0, "", data,
         error);
  endtask

  task automatic read_status(output int unsigned status);
    bit error;
    call(1'b0, REG_STATUS, 0, 0, IDLE_LOW, OUTCOME_ANY, READ_PLAIN, 0, "", status, error);
  endtask

  // ==========================================================================
  // Writes
  // ==========================================================================
  // The model is told the idle state; PSLVERR must equal its expectation
  task automatic write_known(input int addr, input int unsigned data, input int strb,
                             input bit idle, output bit error);
    int unsigned unused;
    call(1'b1, addr, data, strb, idle ? IDLE_HIGH : IDLE_LOW, OUTCOME_ANY, READ_PLAIN, 0, "",
         unused, error);
  endtask

  // STATUS.IDLE read just before; the write must be accepted
  task automatic write(input int addr, input int unsigned data);
    int unsigned unused;
    bit          error;
    call(1'b1, addr, data, 'hF, IDLE_STATUS, OUTCOME_OKAY, READ_PLAIN, 0, "", unused, error);
  endtask

  // STATUS.IDLE read just before; the write must be refused
  task automatic write_refused(input int addr, input int unsigned data, input int strb);
    int unsigned unused;
    bit          error;
    call(1'b1, addr, data, strb, IDLE_STATUS, OUTCOME_REFUSED, READ_PLAIN, 0, "", unused, error);
  endtask

endmodule
