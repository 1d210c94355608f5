// ============================================================================
// tb_job.sv  Top-level testbench of pattern DMA test jobs
// ============================================================================

`timescale 1ns / 1ps

module tb_job
  import hw_pkg::*;
  import hw_reg_pkg::*;
  import hw_ref_pkg::*;
#(
  parameter int unsigned MeshX       = 2,
  parameter int unsigned MeshY       = 2,
  parameter int unsigned Srams       = 16,
  parameter int unsigned FuseRecords = 32
);

  localparam int unsigned Clusters = MeshX * MeshY;

  // Jobs use the scan chains only, so each cluster model holds two SRAMs
  localparam int unsigned ModelSrams = 2;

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
  // Design under test
  // ==========================================================================

  logic                              tck;
  logic                              trst_n;
  logic                              tms;
  logic                              tdi;
  logic                              tdo;
  logic                              tdo_oe;
  logic                              psel;
  logic                              penable;
  logic                              pwrite;
  logic        [              11:0]  paddr;
  logic        [              31:0]  pwdata;
  logic        [               3:0]  pstrb;
  logic        [               2:0]  pprot;
  logic        [              31:0]  prdata;
  logic                              pready;
  logic                              pslverr;
  axi_req_t                          axi_req;
  axi_rsp_t                          axi_rsp;
  logic                              irq;
  fuse_req_t                         fuse_req;
  fuse_rsp_t                         fuse_rsp;
  logic        [  Clusters-1:0]      pwr_ok;
  scan_req_t   [  Clusters-1:0]      scan_req;
  scan_rsp_t   [  Clusters-1:0]      scan_rsp;
  sram_req_t   [  Clusters-1:0]      sram_req;
  logic        [  Clusters-1:0][31:0] sram_rdata;
  repair_req_t [  Clusters-1:0]      repair_req;
  logic        [  Clusters-1:0]      repair_data;

  hw_top #(
    .MeshX      (MeshX),
    .MeshY      (MeshY),
    .Srams      (Srams),
    .FuseRecords(FuseRecords)
  ) u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .test_mode_i  (1'b0),
    .tck_i        (tck),
    .trst_ni      (trst_n),
    .tms_i        (tms),
    .tdi_i        (tdi),
    .tdo_o        (tdo),
    .tdo_oe_o     (tdo_oe),
    .psel_i       (psel),
    .penable_i    (penable),
    .pwrite_i     (pwrite),
    .paddr_i      (paddr),
    .pwdata_i     (pwdata),
    .pstrb_i      (pstrb),
    .pprot_i      (pprot),
    .prdata_o     (prdata),
    .pready_o     (pready),
    .pslverr_o    (pslverr),
    .axi_req_o    (axi_req),
    .axi_rsp_i    (axi_rsp),
    .irq_o        (irq),
    .fuse_req_o   (fuse_req),
    .fuse_rsp_i   (fuse_rsp),
    .pwr_ok_i     (pwr_ok),
    .scan_req_o   (scan_req),
    .scan_rsp_i   (scan_rsp),
    .sram_req_o   (sram_req),
    .sram_rdata_i (sram_rdata),
    .repair_req_o (repair_req),
    .repair_data_i(repair_data)
  );

  // ==========================================================================
  // Hosts, memory and fuse macro
  // ==========================================================================

  hw_jtag_host u_jtag (
    .tck_o   (tck),
    .trst_no (trst_n),
    .tms_o   (tms),
    .tdi_o   (tdi),
    .tdo_i   (tdo),
    .tdo_oe_i(tdo_oe)
  );

  hw_apb_host u_apb (
    .clk_i    (clk),
    .psel_o   (psel),
    .penable_o(penable),
    .pwrite_o (pwrite),
    .paddr_o  (paddr),
    .pwdata_o (pwdata),
    .pstrb_o  (pstrb),
    .pprot_o  (pprot),
    .prdata_i (prdata),
    .pready_i (pready),
    .pslverr_i(pslverr)
  );

  `include "tb_top_hosts.svh"

  // The models are clocked from the third edge inside the power-up reset,
  // as in the other top-level testbenches
  logic model_clk;
  logic model_clk_en;

  initial begin
    model_clk_en = 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    model_clk_en = 1'b1;
  end

  assign model_clk = clk & model_clk_en;

  // The memory is reset with the fabric, as AXI's ARESETn. It is clocked
  // with the cluster models, from the third edge inside the power-up reset,
  // because from random start values the design's outputs are reset only at
  // the first edge.
  hw_axi_mem #(
    .ReadLatency (100),
    .WriteLatency(20),
    .Seed        (7)
  ) u_mem (
    .clk_i    (model_clk),
    .rst_ni   (rst_n),
    .axi_req_i(axi_req),
    .axi_rsp_o(axi_rsp)
  );

  hw_fuse_model #(
    .Records(FuseRecords)
  ) u_fuse (
    .clk_i      (clk),
    .host_rst_ni(rst_n),
    .fuse_req_i (fuse_req),
    .fuse_rsp_o (fuse_rsp)
  );

  // ==========================================================================
  // Clusters and their power switches
  // ==========================================================================

  typedef enum int unsigned {
    CL_OP_SCAN_LENGTH,
    CL_OP_SCAN_READY,
    CL_OP_SCAN_HOLD,
    CL_OP_SCAN_FAULT,
    CL_OP_SNAPSHOT
  } cluster_op_e;

  typedef struct {
    cluster_op_e kind;
    int unsigned first;
    int unsigned second;
    int unsigned third;
  } cluster_op_t;

  // Settings for each cluster model, applied at the next falling edge
  cluster_op_t         cluster_ops[Clusters][$];
  int unsigned         cluster_bus_errors[Clusters];
  scan_column_t        chain_cells[Clusters][MaxChainLength];
  int unsigned         chain_captures[Clusters];
  logic [Clusters-1:0] power_on;

  initial power_on = '1;

  for (genvar c = 0; c < Clusters; c++) begin : g_cluster
    hw_power_switch u_switch (
      .on_i    (power_on[c]),
      .pwr_ok_o(pwr_ok[c])
    );

    hw_cluster_model #(
      .Srams(ModelSrams)
    ) u_model (
      .clk_i        (model_clk),
      .pwr_i        (pwr_ok[c]),
      .scan_req_i   (scan_req[c]),
      .scan_rsp_o   (scan_rsp[c]),
      .sram_req_i   (sram_req[c]),
      .sram_rdata_o (sram_rdata[c]),
      .repair_req_i (repair_req[c]),
      .repair_data_o(repair_data[c])
    );

    always @(negedge clk) begin
      cluster_op_t op;
      while (cluster_ops[c].size() != 0) begin
        op = cluster_ops[c].pop_front();
        case (op.kind)
          CL_OP_SCAN_LENGTH: begin
            u_model.u_chains.set_length(op.first);
            u_model.u_chains.clear_faults();
          end
          CL_OP_SCAN_READY: u_model.u_chains.set_ready(op.first);
          CL_OP_SCAN_HOLD:  u_model.u_chains.hold_ready_low(op.first != 0);
          CL_OP_SCAN_FAULT: u_model.u_chains.add_fault(op.first, op.second, op.third);
          default: begin
            for (int i = 0; i < int'(op.first); i++) chain_cells[c][i] = u_model.u_chains.peek(i);
          end
        endcase
      end
      cluster_bus_errors[c] = u_model.bus_errors;
      chain_captures[c]     = u_model.u_chains.captures;
    end
  end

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
    u_jtag.trst_assert();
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
    join
    if (tests_selected == 0) fail($sformatf("unknown test %s", test_name));

    // Whole-run checks
    for (int c = 0; c < Clusters; c++) begin
      check(cluster_bus_errors[c] == 0,
            $sformatf("cluster %0d: %0d SRAM bus errors", c, cluster_bus_errors[c]));
    end
    check(u_mem.protocol_errors == 0,
          $sformatf("%0d AXI protocol errors seen by the memory", u_mem.protocol_errors));
    check(axi_errors == 0, $sformatf("%0d AXI use errors, first: %s", axi_errors, axi_first_error));
    check(u_fuse.protocol_errors == 0,
          $sformatf("%0d fuse interface protocol errors", u_fuse.protocol_errors));
    if (u_jtag.protocol_errors != 0 || u_apb.timeouts != 0) begin
      fail($sformatf("%0d JTAG protocol errors, %0d APB time-outs", u_jtag.protocol_errors,
                     u_apb.timeouts));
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
