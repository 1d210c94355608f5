// ============================================================================
// tb_top.sv  Top-level testbench of the host access path
// ============================================================================

`timescale 1ns / 1ps

module tb_top
  import hw_pkg::*;
  import hw_reg_pkg::*;
  import hw_ref_pkg::*;
  import hw_harness_pkg::*;
#(
    parameter int unsigned MeshX       = 2,
    parameter int unsigned MeshY       = 2,
    parameter int unsigned Srams       = 16,
    parameter int unsigned FuseRecords = 32
);

  localparam int unsigned Clusters = MeshX * MeshY;

  // The allocator is left in its boot read, as these tests model the host
  // registers alone
  localparam bit FuseIdle = 1'b1;

  // Fabric clock of 2.78 ns on a 1.39 ns grid of edges
  localparam longint ClkHalfPs = 1390;

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================

  string           test_name;
  int unsigned     errors;
  int unsigned     checks;
  string           first_error;
  bit              verdict_printed;
  // Reset starts high and falls at time zero, so every asynchronous reset
  // sees an edge even from a random initial state
  logic            clk = 1'b0;
  logic            rst_n = 1'b1;
  longint          clk_half_ps;
  longint unsigned cycle;
  longint unsigned watchdog_cycles;

  initial begin
    clk         = 1'b0;
    clk_half_ps = ClkHalfPs;
    forever begin
      #(real'(clk_half_ps) / 1000.0);
      clk = ~clk;
    end
  end

  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog_cycles) begin
      if (!verdict_printed) $display("FAIL %s: watchdog after %0d cycles", test_name, cycle);
      $fatal(1, "watchdog expired");
    end
  end

  // ==========================================================================
  // Design under test, hosts and models
  // ==========================================================================

  `include "tb_harness_pins.svh"
  `include "tb_top_hosts.svh"

  // ==========================================================================
  // Checking
  // ==========================================================================

  hw_ref_hub model;

  // The verdict goes ahead of the first $error under Verilator, which stops
  // there by default
  task automatic fail(input string message);
    errors++;
    if (errors == 1) begin
      first_error = message;
`ifdef VERILATOR
      $display("FAIL %s: %s", test_name, message);
      verdict_printed = 1'b1;
`endif
    end
    $error("%s: %s", test_name, message);
  endtask

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) fail(message);
  endtask

  // Fabric reset of n cycles, asserted at once and released mid-cycle
  task automatic fabric_reset(input int unsigned cycles = 8);
    rst_n = 1'b0;
    model.reset();
    repeat (cycles) @(posedge clk);
    #(real'(clk_half_ps) / 1000.0);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
  endtask

  // Register access from one host, checked against the model in order. Each
  // host's checked accesses run in one process, for the reason given in
  // tb_top_hosts.svh.
  typedef struct {
    logic        write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [ 3:0] strb;
    logic [31:0] rdata;
  } access_call_t;

  access_call_t apb_access_call;
  access_call_t jtag_access_call;
  int unsigned  apb_access_calls = 0;
  int unsigned  apb_access_returns = 0;
  int unsigned  jtag_access_calls = 0;
  int unsigned  jtag_access_returns = 0;

  initial begin : apb_access_process
    logic        error;
    hub_result_t expected;
    string       mismatch;
    forever begin
      wait (apb_access_calls != apb_access_returns);
      apb_transfer(apb_access_call.write, apb_access_call.addr,
                   apb_access_call.write ? apb_access_call.wdata : '0,
                   apb_access_call.write ? apb_access_call.strb : 4'h0, apb_access_call.rdata,
                   error);
      expected = model.access(HOST_APB, apb_access_call.write, apb_access_call.addr,
                              apb_access_call.wdata, apb_access_call.strb);
      mismatch = model.check_apb(expected, apb_access_call.rdata, error);
      check(mismatch == "", $sformatf("APB %s %03h: %s", apb_access_call.write ? "write" : "read",
                                      apb_access_call.addr, mismatch));
      apb_access_returns++;
    end
  end

  initial begin : jtag_access_process
    jtag_status_e status;
    hub_result_t  expected;
    string        mismatch;
    forever begin
      wait (jtag_access_calls != jtag_access_returns);
      jtag_fabric_start(jtag_access_call.write, jtag_access_call.addr, jtag_access_call.wdata);
      jtag_fabric_wait(status, jtag_access_call.rdata);
      expected = model.access(HOST_JTAG, jtag_access_call.write, jtag_access_call.addr,
                              jtag_access_call.wdata);
      mismatch = model.check_jtag(expected, jtag_access_call.rdata, status);
      check(mismatch == "", $sformatf("JTAG %s %03h: %s", jtag_access_call.write ? "write" : "read",
                                      jtag_access_call.addr, mismatch));
      jtag_access_returns++;
    end
  end

  task automatic apb_access(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, input logic [3:0] strb = 4'hF);
    int unsigned ticket;
    while (apb_access_returns != apb_access_calls) begin
      wait (apb_access_returns == apb_access_calls);
    end
    apb_access_call.write = write;
    apb_access_call.addr  = addr;
    apb_access_call.wdata = wdata;
    apb_access_call.strb  = strb;
    ticket                = ++apb_access_calls;
    wait (apb_access_returns >= ticket);
    rdata = apb_access_call.rdata;
  endtask

  task automatic jtag_access(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                             output logic [31:0] rdata);
    int unsigned ticket;
    while (jtag_access_returns != jtag_access_calls) begin
      wait (jtag_access_returns == jtag_access_calls);
    end
    jtag_access_call.write = write;
    jtag_access_call.addr  = addr;
    jtag_access_call.wdata = wdata;
    ticket                 = ++jtag_access_calls;
    wait (jtag_access_returns >= ticket);
    rdata = jtag_access_call.rdata;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] wdata,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] unused_rdata;
    apb_access(1'b1, addr, wdata, unused_rdata, strb);
  endtask

  task automatic apb_read(input logic [11:0] addr);
    logic [31:0] unused_rdata;
    apb_access(1'b0, addr, '0, unused_rdata);
  endtask

  task automatic jtag_write(input logic [11:0] addr, input logic [31:0] wdata);
    logic [31:0] unused_rdata;
    jtag_access(1'b1, addr, wdata, unused_rdata);
  endtask

  task automatic jtag_read(input logic [11:0] addr);
    logic [31:0] unused_rdata;
    jtag_access(1'b0, addr, '0, unused_rdata);
  endtask

  function automatic logic [31:0] lock_word(lock_op_e op, logic [15:0] key = 16'h0000);
    return {key, 14'b0, op};
  endfunction

  // irq_o against the model, once the write has had time to reach it
  task automatic check_irq(input string where);
    repeat (3) @(posedge clk);
    if (model.irq_known())
      check(irq === model.irq_expected(), $sformatf(
            "%s: irq_o %b, expected %b", where, irq, model.irq_expected()));
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  `include "tb_top_access.svh"
  `include "tb_top_reset.svh"

  int unsigned tests_selected = 0;

  function automatic bit selected(string name);
    if (name != test_name) return 1'b0;
    tests_selected++;
    return 1'b1;
  endfunction

  initial begin
    int unsigned seed;
    errors          = 0;
    checks          = 0;
    first_error     = "";
    verdict_printed = 1'b0;
    rst_n           = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "regs";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = 4_000_000;
    model = new(MeshX, MeshY, Srams, FuseRecords);

    // Both resets at power-up
    u_harness.u_jtag.trst_assert();
    repeat (8) @(posedge clk);
    fabric_reset();
    jtag_trst_release();

    // One fork branch per test, which Verilator compiles as a function of
    // its own
    fork
      if (selected("idcode")) test_idcode();
      if (selected("ir_walk")) test_ir_walk();
      if (selected("regs")) test_regs();
      if (selected("lock")) test_lock();
      if (selected("race")) test_race();
      if (selected("staging")) test_staging();
      if (selected("irq")) test_irq();
      if (selected("random")) test_random();
      if (selected("fabric_reset")) test_fabric_reset();
      if (selected("tap_reset")) test_tap_reset();
      if (selected("first_cycle")) test_first_cycle();
      if (selected("smoke")) test_smoke();
    join
    if (tests_selected == 0) fail($sformatf("unknown test %s", test_name));

    if (u_harness.u_jtag.protocol_errors != 0 || u_harness.u_apb.timeouts != 0)
      fail($sformatf(
           "%0d JTAG protocol errors, %0d APB time-outs", u_harness.u_jtag.protocol_errors, u_harness.u_apb.timeouts));
    if (errors == 0 && checks == 0) fail("no check ran");
    $display("%s: %0d checks, %0d errors", test_name, checks, errors);
    if (errors == 0) $display("PASS %s", test_name);
    else if (!verdict_printed)
      $display("FAIL %s: %0d errors, first: %s", test_name, errors, first_error);
    $finish;
  end

endmodule
