// ============================================================================
// tb_path.sv  Top-level testbench of the host-to-cluster test path
// ============================================================================

`timescale 1ns / 1ps

module tb_path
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

  // The cluster models hold the first SRAMs only, which keeps the model small
  // in both builds. An access to any other SRAM is reported by the model.
  localparam int unsigned ModelSrams = (Srams < 10) ? Srams : 10;

  // Fabric clock of 2.78 ns on a 1.39 ns grid of edges
  localparam longint ClkHalfPs = 1390;

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================

  hw_ref_hub       hub;
  hw_ref_path      path;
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
      $display("FAIL %s: watchdog after %0d cycles, open: %s", test_name, cycle,
               path.open_text());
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

  // Memory, fuse macro and repair chains are not part of this path
  assign axi_rsp  = '0;
  assign fuse_rsp = '0;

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
  // Hosts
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

  // ==========================================================================
  // Clusters
  // ==========================================================================

  typedef enum int unsigned {
    CL_OP_LATENCY,
    CL_OP_GEOMETRY,
    CL_OP_DEFECT,
    CL_OP_CLEAR_DEFECTS,
    CL_OP_SCAN_LENGTH,
    CL_OP_SCAN_READY,
    CL_OP_SCAN_HOLD,
    CL_OP_SCAN_FAULT,
    CL_OP_SCAN_CLEAR
  } cluster_op_e;

  typedef struct {
    cluster_op_e  kind;
    int unsigned  first;
    int unsigned  second;
    int unsigned  third;
    sram_defect_t defect;
  } cluster_op_t;

  // Settings for each cluster model, applied at the next falling edge
  cluster_op_t cluster_ops[Clusters][$];
  int unsigned cluster_bus_errors[Clusters];
  int unsigned cluster_captures[Clusters];

  initial pwr_ok = '1;

  // The models are clocked from the third edge inside the power-up reset.
  // From random start values a reset net that starts low gives no falling
  // edge in simulation, so outputs may keep those values until the first edge.
  logic model_clk;
  logic model_clk_en;

  initial begin
    model_clk_en = 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    model_clk_en = 1'b1;
  end

  assign model_clk = clk & model_clk_en;

  for (genvar c = 0; c < Clusters; c++) begin : g_cluster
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
          CL_OP_LATENCY:       u_model.set_latency(op.first);
          CL_OP_GEOMETRY:      u_model.set_geometry(op.first, op.second, op.third);
          CL_OP_DEFECT:        u_model.add_defect(op.first, op.defect);
          CL_OP_CLEAR_DEFECTS: u_model.clear_defects();
          CL_OP_SCAN_LENGTH: begin
            u_model.u_chains.set_length(op.first);
            u_model.u_chains.clear_faults();
          end
          CL_OP_SCAN_READY:    u_model.u_chains.set_ready(op.first);
          CL_OP_SCAN_HOLD:     u_model.u_chains.hold_ready_low(op.first != 0);
          CL_OP_SCAN_FAULT:    u_model.u_chains.add_fault(op.first, op.second, op.third);
          default:             u_model.u_chains.clear_faults();
        endcase
      end
      cluster_bus_errors[c] = u_model.bus_errors;
      cluster_captures[c]   = u_model.u_chains.captures;
    end
  end

  // ==========================================================================
  // Monitors
  // ==========================================================================

  // MBIST runs as seen on each SRAM test bus
  logic            test_en_q[Clusters];
  longint unsigned run_starts[Clusters][$];
  longint unsigned run_ends[Clusters][$];

  initial foreach (test_en_q[c]) test_en_q[c] = 1'b0;

  always @(posedge clk) begin
    for (int c = 0; c < Clusters; c++) begin
      if (sram_req[c].test_en === 1'b1 && !test_en_q[c]) run_starts[c].push_back(cycle);
      if (sram_req[c].test_en !== 1'b1 && test_en_q[c]) run_ends[c].push_back(cycle);
      test_en_q[c] <= (sram_req[c].test_en === 1'b1);
    end
  end

  // Outputs idle while the fabric is in reset
  int unsigned reset_violations;

  initial begin
    rst_n_q          = 1'b1;
    reset_violations = 0;
  end

  always @(posedge clk) begin
    if (!rst_n && !rst_n_q) begin
      if (scan_req !== '0 || sram_req !== '0 || repair_req !== '0 || pready !== 1'b0 ||
          axi_req.ar_valid !== 1'b0 || axi_req.aw_valid !== 1'b0 ||
          axi_req.w_valid !== 1'b0 || fuse_req.strobe !== 1'b0) begin
        reset_violations++;
        if (reset_violations == 1) begin
          fail($sformatf("outputs active in reset: scan %0h sram %0h repair %0h pready %b",
                         scan_req, sram_req, repair_req, pready));
        end
      end
    end
    rst_n_q <= rst_n;
  end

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
    $display("%t tb_path: %s", $realtime, message);
  endtask

  `include "tb_path_host.svh"
  `include "tb_path_mbist.svh"
  `include "tb_path_scan.svh"
  `include "tb_path_reset.svh"

  // ==========================================================================
  // Test selection
  // ==========================================================================

  int unsigned tests_selected = 0;

  function automatic bit selected(string name);
    if (name != test_name) return 1'b0;
    tests_selected++;
    return 1'b1;
  endfunction

  function automatic longint unsigned default_watchdog(string name);
    case (name)
      "mbist_jtag":         return 1_500_000;
      "reset_tap":          return 1_000_000;
      "lock_break_staging": return 600_000;
      "large_smoke":        return 400_000;
      default:              return 400_000;
    endcase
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
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "mbist_apb";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) begin
      watchdog_cycles = default_watchdog(test_name);
    end
    hub  = new(MeshX, MeshY, Srams, FuseRecords);
    path = new(MeshX, MeshY);
    host_init();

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
      if (selected("mbist_jtag")) test_mbist(HOST_JTAG);
      if (selected("mbist_apb")) test_mbist(HOST_APB);
      if (selected("long_mbist")) test_long_mbist();
      if (selected("scan_multi")) test_scan_multi();
      if (selected("all_clusters")) test_all_clusters();
      if (selected("lock_break_staging")) test_lock_break_staging();
      if (selected("commit_refusals")) test_commit_refusals();
      if (selected("reset_fabric")) test_reset_fabric();
      if (selected("reset_tap")) test_reset_tap();
      if (selected("random_init")) test_random_init();
      if (selected("large_smoke")) test_large_smoke();
    join
    if (tests_selected == 0) fail($sformatf("unknown test %s", test_name));

    // Whole-run checks
    for (int c = 0; c < Clusters; c++) begin
      check(cluster_bus_errors[c] == 0,
            $sformatf("cluster %0d: %0d SRAM bus errors", c, cluster_bus_errors[c]));
    end
    check(path.unexpected == 0, $sformatf("%0d unexpected completion entries", path.unexpected));
    if (u_jtag.protocol_errors != 0 || u_apb.timeouts != 0) begin
      fail($sformatf("%0d JTAG protocol errors, %0d APB time-outs", u_jtag.protocol_errors,
                     u_apb.timeouts));
    end
    if (errors == 0 && checks == 0) fail("no check ran");

    finished = 1'b1;
    note($sformatf("%s ran %0d cycles, %0d checks, %0d completion entries, %0d APB and %0d JTAG accesses",
                   test_name, cycle, checks, path.entries_checked, accesses[HOST_APB],
                   accesses[HOST_JTAG]));
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors, first: %s", test_name, errors, first_error);
    $finish;
  end

endmodule
