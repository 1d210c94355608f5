// ============================================================================
// tb_path.sv  Top-level testbench of the host-to-cluster test path
// ============================================================================

`timescale 1ns / 1ps

module tb_path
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

  // The allocator is left in its boot read, so no cache acts on a failing
  // MBIST run and the completion queue holds only the answers of this path
  localparam bit FuseIdle = 1'b1;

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
  // Design under test, hosts and models
  // ==========================================================================

  `include "tb_harness_pins.svh"
  `include "tb_top_hosts.svh"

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
    u_harness.u_jtag.trst_assert();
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
    check(u_harness.model_errors() == "", $sformatf("cluster models:%s", u_harness.model_errors()));
    check(path.unexpected == 0, $sformatf("%0d unexpected completion entries", path.unexpected));
    if (u_harness.u_jtag.protocol_errors != 0 || u_harness.u_apb.timeouts != 0) begin
      fail($sformatf("%0d JTAG protocol errors, %0d APB time-outs", u_harness.u_jtag.protocol_errors,
                     u_harness.u_apb.timeouts));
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
