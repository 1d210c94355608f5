// ============================================================================
// hw_jtag_host.sv  JTAG host bus-functional model
// ============================================================================

`timescale 1ns / 1ps

module hw_jtag_host
  import hw_ref_pkg::*;
(
    output logic tck_o = 1'b0,
    output logic trst_no = 1'b1,
    output logic tms_o = 1'b1,
    output logic tdi_o = 1'b0,
    input  logic tdo_i,
    input  logic tdo_oe_i
);

  // ==========================================================================
  // TCK generator
  // ==========================================================================

  // Edges sit on a grid of half periods starting at phase_ps, so a new
  // period or phase takes effect at the next edge and keeps a fixed phase to
  // any clock on a commensurate grid.
  longint                            half_ps = 10_000;
  longint                            phase_ps = 333;

  logic            [JtagIrWidth-1:0] current_ir;
  bit                                ir_known;
  longint unsigned                   shift_count;
  longint unsigned                   update_count;
  int unsigned                       protocol_errors;
  int unsigned                       max_polls = 64;

  // Pins start from their declarations, ahead of every initial block, so a
  // caller may assert trst_no at time zero
  initial begin
    current_ir      = JtagIrIdcode;
    ir_known        = 1'b0;
    shift_count     = 0;
    update_count    = 0;
    protocol_errors = 0;
  end

  initial begin : tck_generator
    longint now_ps;
    longint index;
    longint next_ps;
    forever begin
      now_ps = longint'($realtime * 1000.0);
      if (now_ps < phase_ps) begin
        index = 0;
      end else begin
        index = (now_ps - phase_ps) / half_ps + 1;
      end
      next_ps = phase_ps + index * half_ps;
      #(real'(next_ps - now_ps) / 1000.0);
      tck_o = index[0];
    end
  end

  task automatic set_tck(input longint period_ps, input longint start_ps);
    half_ps  = period_ps / 2;
    phase_ps = start_ps;
    repeat (2) @(posedge tck_o);
  endtask

  // ==========================================================================
  // Pin level
  // ==========================================================================

  task automatic clock_bit(input logic tms, input logic tdi, output logic tdo);
    @(negedge tck_o);
    tms_o = tms;
    tdi_o = tdi;
    @(posedge tck_o);
    tdo = tdo_i;
  endtask

  task automatic clock_idle(input int unsigned cycles);
    logic unused_tdo;
    repeat (cycles) clock_bit(1'b0, 1'b0, unused_tdo);
  endtask

  // Shift one bit in a Shift state, checking the output enable
  task automatic shift_bit(input logic tms, input logic tdi, output logic tdo);
    @(negedge tck_o);
    tms_o = tms;
    tdi_o = tdi;
    @(posedge tck_o);
    tdo = tdo_i;
    if (tdo_oe_i !== 1'b1) begin
      protocol_errors++;
      $error("jtag host: tdo_oe_o low in a Shift state");
    end
  endtask

  // ==========================================================================
  // TAP reset
  // ==========================================================================

  task automatic reset_by_tms();
    logic unused_tdo;
    repeat (5) clock_bit(1'b1, 1'b0, unused_tdo);
    clock_bit(1'b0, 1'b0, unused_tdo);
    current_ir = JtagIrIdcode;
    ir_known   = 1'b1;
  endtask

  // Asserted at once, released on a falling TCK, then to Run-Test/Idle
  task automatic reset_by_trst(input longint low_ps = 30_000);
    trst_assert();
    #(real'(low_ps) / 1000.0);
    trst_release();
  endtask

  task automatic trst_assert();
    trst_no = 1'b0;
    tms_o   = 1'b0;
  endtask

  task automatic trst_release();
    logic unused_tdo;
    @(negedge tck_o);
    trst_no = 1'b1;
    tms_o   = 1'b0;
    clock_bit(1'b0, 1'b0, unused_tdo);
    current_ir = JtagIrIdcode;
    ir_known   = 1'b1;
  endtask

  // ==========================================================================
  // Scans, from and back to Run-Test/Idle
  // ==========================================================================

  task automatic ir_scan(input logic [JtagIrWidth-1:0] ir, output logic [JtagIrWidth-1:0] captured);
    logic unused_tdo;
    logic bit_out;
    clock_bit(1'b1, 1'b0, unused_tdo);
    clock_bit(1'b1, 1'b0, unused_tdo);
    clock_bit(1'b0, 1'b0, unused_tdo);
    clock_bit(1'b0, 1'b0, unused_tdo);
    for (int i = 0; i < JtagIrWidth; i++) begin
      shift_bit(i == JtagIrWidth - 1, ir[i], bit_out);
      captured[i] = bit_out;
    end
    clock_bit(1'b1, 1'b0, unused_tdo);
    clock_bit(1'b0, 1'b0, unused_tdo);
    current_ir = ir;
    ir_known   = 1'b1;
  endtask

  // Any length up to JtagMaxDrWidth. With cut_at below length, trst_ni is
  // asserted in Shift-DR before that bit and the scan ends there.
  task automatic dr_scan(input logic [JtagMaxDrWidth-1:0] din, input int unsigned length,
                         output logic [JtagMaxDrWidth-1:0] dout,
                         input int unsigned cut_at = JtagMaxDrWidth + 1);
    logic unused_tdo;
    logic bit_out;
    dout = '0;
    clock_bit(1'b1, 1'b0, unused_tdo);
    clock_bit(1'b0, 1'b0, unused_tdo);
    clock_bit(1'b0, 1'b0, unused_tdo);
    for (int i = 0; i < length; i++) begin
      if (i == cut_at) begin
        trst_assert();
        return;
      end
      shift_bit(i == length - 1, din[i], bit_out);
      dout[i] = bit_out;
    end
    shift_count++;

    // Update-DR, then Run-Test/Idle after its falling edge
    clock_bit(1'b1, 1'b0, unused_tdo);
    update_count++;
    clock_bit(1'b0, 1'b0, unused_tdo);
  endtask

  task automatic select_ir(input logic [JtagIrWidth-1:0] ir);
    logic [JtagIrWidth-1:0] captured;
    if (!ir_known || current_ir !== ir) begin
      ir_scan(ir, captured);
      if (captured !== JtagIrCapture) begin
        protocol_errors++;
        $error("jtag host: Capture-IR gave %4b", captured);
      end
    end
  endtask

  task automatic read_idcode(output logic [31:0] idcode);
    logic [JtagMaxDrWidth-1:0] dout;
    select_ir(JtagIrIdcode);
    dr_scan('0, JtagIdcodeWidth, dout);
    idcode = dout[31:0];
  endtask

  // Length of the data register behind ir: a random pattern is shifted
  // through and found again at the output. The last bit stays zero so that a
  // FABRIC update starts nothing.
  task automatic measure_dr(input logic [JtagIrWidth-1:0] ir, output int length,
                            output logic [JtagMaxDrWidth-1:0] captured);
    logic [JtagMaxDrWidth-1:0] pattern;
    logic [JtagMaxDrWidth-1:0] dout;
    bit                        match;
    select_ir(ir);
    for (int word = 0; word < JtagMaxDrWidth / 32; word++) pattern[32*word+:32] = $urandom;
    pattern[JtagMaxDrWidth-1] = 1'b0;
    dr_scan(pattern, JtagMaxDrWidth, dout);
    length   = -1;
    captured = dout;
    for (int candidate = 1; candidate <= JtagMaxDrWidth / 2 && length < 0; candidate++) begin
      match = 1'b1;
      for (int i = candidate; i < JtagMaxDrWidth; i++) begin
        if (dout[i] !== pattern[i-candidate]) match = 1'b0;
      end
      if (match) length = candidate;
    end
  endtask

  // ==========================================================================
  // Fabric access through the FABRIC register
  // ==========================================================================

  task automatic fabric_start(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                              input int unsigned cut_at = JtagMaxDrWidth + 1);
    jtag_fabric_in_t                      request;
    logic            [JtagMaxDrWidth-1:0] dout;
    select_ir(JtagIrFabric);
    request = '{start: 1'b1, write: write, word_address: addr[11:2], wdata: wdata};
    dr_scan(JtagMaxDrWidth'(request), JtagFabricWidth, dout, cut_at);
  endtask

  task automatic fabric_capture(output jtag_status_e status, output logic [31:0] rdata);
    logic             [JtagMaxDrWidth-1:0] dout;
    jtag_fabric_out_t                      captured;
    select_ir(JtagIrFabric);
    dr_scan('0, JtagFabricWidth, dout);
    captured = dout[JtagFabricWidth-1:0];
    status   = captured.status;
    rdata    = captured.rdata;
    if (captured.zero !== '0 || $isunknown(
            captured.status
        ) || (captured.status == JTAG_OK && $isunknown(
            captured.rdata
        ))) begin
      protocol_errors++;
      $error("jtag host: FABRIC capture %011h has bad upper bits", dout[JtagFabricWidth-1:0]);
    end
  endtask

  // Polls until the status leaves BUSY; BUSY comes back after max_polls
  task automatic fabric_wait(output jtag_status_e status, output logic [31:0] rdata);
    int unsigned polls;
    polls = 0;
    do begin
      fabric_capture(status, rdata);
      polls++;
    end while (status == JTAG_BUSY && polls < max_polls);
  endtask

  task automatic fabric_read(input logic [11:0] addr, output logic [31:0] rdata,
                             output jtag_status_e status);
    fabric_start(1'b0, addr, '0);
    fabric_wait(status, rdata);
  endtask

  task automatic fabric_write(input logic [11:0] addr, input logic [31:0] wdata,
                              output jtag_status_e status);
    logic [31:0] unused_rdata;
    fabric_start(1'b1, addr, wdata);
    fabric_wait(status, unused_rdata);
  endtask

endmodule
