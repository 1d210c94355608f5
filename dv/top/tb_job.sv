// ============================================================================
// tb_job.sv  Top-level testbench of pattern DMA test jobs
// ============================================================================

`timescale 1ns / 1ps

module tb_job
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
  localparam bit FuseIdle = 1'b0;

  // Fabric clock of 2.78 ns on a 1.39 ns grid of edges
  localparam longint ClkHalfPs = 1390;

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================

  string           test_name;
  int unsigned     errors;
  int unsigned     checks;
  string           first_error;

  logic            clk;
  logic            rst_n;
  logic            rst_n_q;
  longint unsigned cycle;
  longint unsigned watchdog_cycles;
  bit              finished;

  initial begin
    clk = 1'b0;
    forever begin
      #(real'(ClkHalfPs) / 1000.0);
      clk = ~clk;
    end
  end

  initial begin
    cycle    = 0;
    finished = 1'b0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!finished && cycle >= watchdog_cycles) begin
      finished = 1'b1;
      $error("%s: watchdog after %0d cycles", test_name, cycle);
      $display("FAIL %s: watchdog after %0d cycles, %s", test_name, cycle, open_jobs_text());
      $finish;
    end
  end

  // ==========================================================================
  // Design under test, hosts and models
  // ==========================================================================

  `include "tb_harness_pins.svh"
  `include "tb_top_hosts.svh"

  // ==========================================================================
  // Pin monitors
  // ==========================================================================

  `include "tb_job_monitor.svh"

  // ==========================================================================
  // Checking
  // ==========================================================================

  task automatic fail(input string message);
    errors++;
    if (errors == 1) first_error = message;
    $error("%s: %s", test_name, message);
  endtask

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) fail(message);
  endtask

  task automatic note(input string message);
    $display("%t tb_job: %s", $realtime, message);
  endtask

  `include "tb_job_host.svh"
  `include "tb_job_steps.svh"
  `include "tb_job_tests.svh"
  `include "tb_job_errors.svh"
  `include "tb_job_review.svh"
  `include "tb_job_fence.svh"
  `include "tb_job_regs.svh"
  `include "tb_job_flood.svh"
  `include "tb_job_irq_alloc.svh"

  // ==========================================================================
  // Test selection
  // ==========================================================================

  int unsigned tests_selected = 0;

  function automatic bit selected(string name);
    if (name != test_name) return 1'b0;
    tests_selected++;
    return 1'b1;
  endfunction

  initial begin
    int unsigned seed;
    errors      = 0;
    checks      = 0;
    first_error = "";

    // An explicit falling edge, so the asynchronous reset acts before the first clock edge
    rst_n = 1'b1;
    #0.2;
    rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "one";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = 400_000;
    job_init();

    // Both resets at power-up, outputs checked idle by the monitor
    u_harness.u_jtag.trst_assert();
    repeat (8) @(posedge clk);
    #(real'(ClkHalfPs) / 1000.0);
    rst_n = 1'b1;
    jtag_trst_release();
    repeat (8) @(posedge clk);

    // One fork branch per test, which Verilator compiles as a function of
    // its own
    fork
      if (selected("regs")) test_regs();
      if (selected("one")) test_one();
      if (selected("all")) test_all();
      if (selected("random")) test_random();
      if (selected("ring_isolation")) test_ring_isolation();
      if (selected("budget")) test_budget();
      if (selected("budget_lower")) test_budget_lower();
      if (selected("fenced")) test_fenced();
      if (selected("log_overflow")) test_log_overflow();
      if (selected("malformed")) test_malformed();
      if (selected("axi_err_desc")) test_axi_err_desc();
      if (selected("axi_err_data")) test_axi_err_data();
      if (selected("axi_err_log")) test_axi_err_log();
      if (selected("axi_err_status")) test_axi_err_status();
      if (selected("reset")) test_reset();
      if (selected("slots_full")) test_slots_full();
      if (selected("late_log")) test_late_log();
      if (selected("off_at_reset")) test_off_at_reset();
      if (selected("fence_ending")) test_fence_ending();
      if (selected("fence_power")) test_fence_power();
      if (selected("reg_table")) test_reg_table();
      if (selected("cluster_regs")) test_cluster_regs();
      if (selected("irq_sources")) test_irq_sources();
      if (selected("report_flood")) test_report_flood();
      if (selected("irq_alloc") || selected("irq_alloc_short")) test_irq_alloc(test_name != "irq_alloc");
    join
    if (tests_selected == 0) fail($sformatf("unknown test %s", test_name));

    // Whole-run checks
    check(u_harness.model_errors() == "", $sformatf("cluster models:%s", u_harness.model_errors()));
    check(u_harness.u_mem.protocol_errors == 0,
          $sformatf("%0d AXI protocol errors seen by the memory", u_harness.u_mem.protocol_errors));
    check(axi_errors == 0, $sformatf("%0d AXI use errors, first: %s", axi_errors, axi_first_error));
    check(u_harness.u_fuse.protocol_errors == 0,
          $sformatf("%0d fuse interface protocol errors", u_harness.u_fuse.protocol_errors));
    if (u_harness.u_jtag.protocol_errors != 0 || u_harness.u_apb.timeouts != 0) begin
      fail($sformatf("%0d JTAG protocol errors, %0d APB time-outs", u_harness.u_jtag.protocol_errors,
                     u_harness.u_apb.timeouts));
    end
    if (errors == 0 && checks == 0) fail("no check ran");

    finished = 1'b1;
    note($sformatf("%s ran %0d cycles, %0d checks, %0d jobs ended, %0d log records, %0d APB and %0d JTAG accesses",
                   test_name, cycle, checks, jobs_checked, log.records_checked,
                   accesses[HOST_APB], accesses[HOST_JTAG]));
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors, first: %s", test_name, errors, first_error);
    $finish;
  end

endmodule
