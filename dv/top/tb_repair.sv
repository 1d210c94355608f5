// ============================================================================
// tb_repair.sv  Top-level testbench of test, repair and reboot
// ============================================================================

`timescale 1ns / 1ps

module tb_repair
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

  hw_ref_hub         hub;
  hw_ref_repair_path path;
  string             test_name;
  int unsigned       errors;
  int unsigned       checks;
  string             first_error;

  logic              clk;
  logic              rst_n;
  logic              rst_n_q;
  longint unsigned   cycle;
  longint unsigned   watchdog_cycles;
  bit                finished;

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
  // Probes of the caches' mailbox streams, for the answer-time monitor
  // ==========================================================================

  logic      [Clusters-1:0] lrc_req_valid;
  logic      [Clusters-1:0] lrc_req_ready;
  pkt_flit_t [Clusters-1:0] lrc_req_flit;
  logic      [Clusters-1:0] lrc_rsp_valid;
  logic      [Clusters-1:0] lrc_rsp_ready;
  pkt_flit_t [Clusters-1:0] lrc_rsp_flit;

  for (genvar c = 0; c < Clusters; c++) begin : g_probe
    assign lrc_req_valid[c] = u_harness.u_dut.gen_row[c/MeshX].gen_col[c%MeshX].u_tile.u_lrc.req_valid_o;
    assign lrc_req_ready[c] = u_harness.u_dut.gen_row[c/MeshX].gen_col[c%MeshX].u_tile.u_lrc.req_ready_i;
    assign lrc_req_flit[c]  = u_harness.u_dut.gen_row[c/MeshX].gen_col[c%MeshX].u_tile.u_lrc.req_flit_o;
    assign lrc_rsp_valid[c] = u_harness.u_dut.gen_row[c/MeshX].gen_col[c%MeshX].u_tile.u_lrc.rsp_valid_i;
    assign lrc_rsp_ready[c] = u_harness.u_dut.gen_row[c/MeshX].gen_col[c%MeshX].u_tile.u_lrc.rsp_ready_o;
    assign lrc_rsp_flit[c]  = u_harness.u_dut.gen_row[c/MeshX].gen_col[c%MeshX].u_tile.u_lrc.rsp_flit_i;
  end

  // The testbench can hold a cache's REQ or RSP handshake, as a network
  // interface that is not ready would, and release every hold in one cycle
  logic [Clusters-1:0] hold_req = '0;
  logic [Clusters-1:0] hold_rsp = '0;
  longint unsigned     lrc_cmd_cycle[Clusters];

  for (genvar c = 0; c < Clusters; c++) begin : g_hold
    always @(hold_req[c]) begin
      if (hold_req[c]) begin
        force u_harness.u_dut.gen_row[c/MeshX].gen_col[c%MeshX].u_tile.u_lrc.req_valid_o = 1'b0;
        force u_harness.u_dut.gen_row[c/MeshX].gen_col[c%MeshX].u_tile.u_lrc.req_ready_i = 1'b0;
      end else begin
        release u_harness.u_dut.gen_row[c/MeshX].gen_col[c%MeshX].u_tile.u_lrc.req_valid_o;
        release u_harness.u_dut.gen_row[c/MeshX].gen_col[c%MeshX].u_tile.u_lrc.req_ready_i;
      end
    end

    always @(hold_rsp[c]) begin
      if (hold_rsp[c]) begin
        force u_harness.u_dut.gen_row[c/MeshX].gen_col[c%MeshX].u_tile.u_lrc.rsp_valid_i = 1'b0;
        force u_harness.u_dut.gen_row[c/MeshX].gen_col[c%MeshX].u_tile.u_lrc.rsp_ready_o = 1'b0;
      end else begin
        release u_harness.u_dut.gen_row[c/MeshX].gen_col[c%MeshX].u_tile.u_lrc.rsp_valid_i;
        release u_harness.u_dut.gen_row[c/MeshX].gen_col[c%MeshX].u_tile.u_lrc.rsp_ready_o;
      end
    end

    // Last command taken by the cache
    initial lrc_cmd_cycle[c] = 0;
    always @(posedge clk) begin
      if (u_harness.u_dut.gen_row[c/MeshX].gen_col[c%MeshX].u_tile.u_lrc.cmd_valid_i === 1'b1 &&
          u_harness.u_dut.gen_row[c/MeshX].gen_col[c%MeshX].u_tile.u_lrc.cmd_ready_o === 1'b1) begin
        lrc_cmd_cycle[c] = cycle;
      end
    end
  end

  tb_repair_latency #(
    .Clusters(Clusters)
  ) u_latency (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .cycle_i    (cycle),
    .req_valid_i(lrc_req_valid),
    .req_ready_i(lrc_req_ready),
    .req_flit_i (lrc_req_flit),
    .rsp_valid_i(lrc_rsp_valid),
    .rsp_ready_i(lrc_rsp_ready),
    .rsp_flit_i (lrc_rsp_flit)
  );

  // ==========================================================================
  // Pin monitors
  // ==========================================================================

  // MBIST runs as seen on each SRAM test bus
  logic            test_en_q[Clusters];
  longint unsigned run_starts[Clusters][$];
  longint unsigned run_ends[Clusters][$];

  // Repair chain activity: shifts of the current load, the cycle of the
  // last shift and update, and the first shift after the fabric reset
  int unsigned     pin_shifts[Clusters];
  longint unsigned last_shift_cycle[Clusters];
  longint unsigned last_update_cycle[Clusters];
  longint unsigned first_shift_cycle[Clusters];
  bit              shift_seen[Clusters];
  longint unsigned reset_release_cycle;

  // Chain shifts and updates while a run is on the SRAM test bus, and the
  // cycles of every update
  int unsigned     shifts_in_run[Clusters];
  longint unsigned update_cycles[Clusters][$];

  initial begin
    foreach (test_en_q[c]) begin
      shifts_in_run[c]     = 0;
      test_en_q[c]         = 1'b0;
      pin_shifts[c]        = 0;
      last_shift_cycle[c]  = 0;
      last_update_cycle[c] = 0;
      first_shift_cycle[c] = 0;
      shift_seen[c]        = 1'b0;
    end
    reset_release_cycle = 0;
  end

  always @(posedge clk) begin
    for (int c = 0; c < Clusters; c++) begin
      if (sram_req[c].test_en === 1'b1 && !test_en_q[c]) run_starts[c].push_back(cycle);
      if (sram_req[c].test_en !== 1'b1 && test_en_q[c]) run_ends[c].push_back(cycle);
      test_en_q[c] <= (sram_req[c].test_en === 1'b1);
      if (repair_req[c].shift === 1'b1) begin
        pin_shifts[c]++;
        last_shift_cycle[c] = cycle;
        if (!shift_seen[c]) first_shift_cycle[c] = cycle;
        shift_seen[c] = 1'b1;
      end
      if (repair_req[c].update === 1'b1) begin
        pin_shifts[c]         = 0;
        last_update_cycle[c]  = cycle;
        update_cycles[c].push_back(cycle);
      end
      if (sram_req[c].test_en === 1'b1 &&
          (repair_req[c].shift === 1'b1 || repair_req[c].update === 1'b1)) begin
        shifts_in_run[c]++;
      end
    end
  end

  // Outputs idle while the fabric is in reset, and cluster outputs idle while
  // its power good is low. Power good reaches the tile through a two-flop
  // synchronizer, so the outputs get three edges to fall idle.
  int unsigned reset_violations;
  int unsigned power_violations;
  int unsigned power_low_edges[Clusters];

  initial begin
    rst_n_q          = 1'b1;
    reset_violations = 0;
    power_violations = 0;
    foreach (power_low_edges[c]) power_low_edges[c] = 0;
  end

  always @(posedge clk) begin
    if (!rst_n && !rst_n_q) begin
      if (scan_req !== '0 || sram_req !== '0 || repair_req !== '0 || pready !== 1'b0 ||
          axi_req.ar_valid !== 1'b0 || axi_req.aw_valid !== 1'b0 ||
          axi_req.w_valid !== 1'b0 || fuse_req.strobe !== 1'b0) begin
        reset_violations++;
        if (reset_violations == 1) begin
          fail($sformatf("outputs active in reset: sram %0h repair %0h pready %b fuse %b",
                         sram_req, repair_req, pready, fuse_req.strobe));
        end
      end
    end
    rst_n_q <= rst_n;
    for (int c = 0; c < Clusters; c++) begin
      power_low_edges[c] = pwr_ok[c] ? 0 : power_low_edges[c] + 1;
      if (power_low_edges[c] > 3 && (scan_req[c] !== '0 || sram_req[c] !== '0 ||
                                     repair_req[c] !== '0)) begin
        power_violations++;
        if (power_violations == 1) begin
          fail($sformatf("cluster %0d outputs active %0d edges after power good fell: sram %0h repair %0h",
                         c, power_low_edges[c], sram_req[c], repair_req[c]));
        end
      end
    end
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
    $display("%t tb_repair: %s", $realtime, message);
  endtask

  `include "tb_path_host.svh"
  `include "tb_repair_host.svh"
  `include "tb_repair_tests.svh"
  `include "tb_repair_cases.svh"
  `include "tb_repair_soft.svh"
  `include "tb_repair_gate.svh"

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
      "boot":    return 3_000_000;
      "latency": return 2_000_000;
      default:   return 1_000_000;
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
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "boot";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) begin
      watchdog_cycles = default_watchdog(test_name);
    end
    hub  = new(MeshX, MeshY, Srams, FuseRecords);
    path = new(MeshX, MeshY);
    host_init();
    repair_init();

    // Both resets at power-up, outputs checked idle by the monitor
    u_harness.u_jtag.trst_assert();
    repeat (8) @(posedge clk);
    #(real'(ClkHalfPs) / 1000.0);
    rst_n = 1'b1;
    reset_release_cycle = cycle;
    jtag_trst_release();

    // One fork branch per test, which Verilator compiles as a function of
    // its own
    fork
      if (selected("boot")) test_boot();
      if (selected("latency")) test_latency();
      if (selected("power_boot")) test_power_boot();
      if (selected("power_request")) test_power_request();
      if (selected("unrepairable")) test_unrepairable();
      if (selected("refuse")) test_refuse();
      if (selected("power_shift")) test_power_shift();
      if (selected("mbist_abort")) test_mbist_abort();
      if (selected("retry_cross")) test_retry_cross();
      if (selected("first_shift")) test_first_shift();
      if (selected("soft_rerun")) test_soft_rerun();
      if (selected("soft_refuse")) test_soft_refuse();
      if (selected("soft_full")) test_soft_full();
      if (selected("boot_mbist")) test_boot_mbist();
      if (selected("service")) test_service();
      if (selected("fuse_regs")) test_fuse_regs();
      if (selected("reload_in_run")) test_reload_in_run();
      if (selected("grant_in_run")) test_grant_in_run();
      if (selected("report_burst")) test_report_burst();
      if (selected("answer_burst")) test_answer_burst();
      if (selected("wait_bound")) test_wait_bound();
    join
    if (tests_selected == 0) fail($sformatf("unknown test %s", test_name));

    // Whole-run checks
    check(u_harness.model_errors() == "", $sformatf("cluster models:%s", u_harness.model_errors()));
    check(path.unexpected == 0, $sformatf("%0d unexpected completion entries", path.unexpected));
    check(u_harness.u_fuse.protocol_errors == 0 && u_harness.u_fuse.timing_errors == 0,
          $sformatf("%0d fuse interface protocol errors, %0d timing violations",
                    u_harness.u_fuse.protocol_errors, u_harness.u_fuse.timing_errors));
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
