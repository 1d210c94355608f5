// ============================================================================
// hw_apb_host.sv  APB4 host bus-functional model
// ============================================================================

`timescale 1ns / 1ps

module hw_apb_host (
    input  logic        clk_i,
    output logic        psel_o,
    output logic        penable_o,
    output logic        pwrite_o,
    output logic [11:0] paddr_o,
    output logic [31:0] pwdata_o,
    output logic [ 3:0] pstrb_o,
    output logic [ 2:0] pprot_o,
    input  logic [31:0] prdata_i,
    input  logic        pready_i,
    input  logic        pslverr_i
);

  int unsigned max_wait = 10_000;
  int unsigned timeouts;
  int unsigned wait_states;

  initial begin
    psel_o      = 1'b0;
    penable_o   = 1'b0;
    pwrite_o    = 1'b0;
    paddr_o     = '0;
    pwdata_o    = '0;
    pstrb_o     = '0;
    pprot_o     = '0;
    timeouts    = 0;
    wait_states = 0;
  end

  // One transfer. The setup phase starts at the (delay+1)-th rising edge
  // after the call, so a caller that waits on an event can place it on an
  // exact cycle. Returns at the edge that completes the transfer.
  task automatic transfer(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output logic pslverr,
                          input int unsigned delay = 0);
    int unsigned waited;
    repeat (delay + 1) @(posedge clk_i);

    // Setup
    psel_o    <= 1'b1;
    penable_o <= 1'b0;
    pwrite_o  <= write;
    paddr_o   <= addr;
    pwdata_o  <= write ? wdata : '0;
    pstrb_o   <= write ? strb : '0;
    pprot_o   <= 3'b000;
    @(posedge clk_i);

    // Access
    penable_o <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk_i);
      waited++;
    end while (pready_i !== 1'b1 && waited < max_wait);
    wait_states = waited - 1;
    rdata       = prdata_i;
    pslverr     = pslverr_i;
    if (pready_i !== 1'b1) begin
      timeouts++;
      pslverr = 1'bx;
      $error("apb host: no PREADY after %0d cycles at %03h", max_wait, addr);
    end
    psel_o    <= 1'b0;
    penable_o <= 1'b0;
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] rdata, output logic pslverr,
                      input int unsigned delay = 0);
    transfer(1'b0, addr, '0, 4'h0, rdata, pslverr, delay);
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] wdata, output logic pslverr,
                       input logic [3:0] strb = 4'hF, input int unsigned delay = 0);
    logic [31:0] unused_rdata;
    transfer(1'b1, addr, wdata, strb, unused_rdata, pslverr, delay);
  endtask

endmodule
