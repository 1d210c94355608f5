// ============================================================================
// tb_share.sv  Top-level testbench of weighted sharing and fencing
// ============================================================================

`timescale 1ns / 1ps

module tb_share
  import hw_pkg::*;
  import hw_reg_pkg::*;
  import hw_ref_pkg::*;
  import hw_harness_pkg::*;
#(
  parameter int unsigned MeshX       = LargeMeshDim,
  parameter int unsigned MeshY       = LargeMeshDim,
  parameter int unsigned Srams       = LargeSrams,
  parameter int unsigned FuseRecords = LargeRecords
);

  localparam int unsigned Clusters = MeshX * MeshY;
  localparam bit FuseIdle = 1'b0;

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

  localparam int unsigned LinkGapBins = 48;

  link_flit_t cluster_arrival[Clusters];

  for (genvar c = 0; c < Clusters; c++) begin : g_arrival
    assign cluster_arrival[c] = tile_out_flit[c][PORT_LOCAL];
  end

  tb_share_monitor #(
    .MeshX   (MeshX),
    .Clusters(Clusters),
    .GapBins (LinkGapBins)
  ) u_link (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .cycle_i       (cycle),
    .link_i        (ctrl_flit),
    .credit_i      (ctrl_credit),
    .handed_valid_i(hw_harness_pkg::sched_scan_valid),
    .handed_ready_i(hw_harness_pkg::sched_scan_ready),
    .handed_flit_i (hw_harness_pkg::sched_scan_flit),
    .sched_reset_ni(hw_harness_pkg::sched_reset_n),
    .take_valid_i  (hw_harness_pkg::sched_take_valid),
    .take_cluster_i(hw_harness_pkg::sched_take_cluster),
    .arrival_i     (cluster_arrival)
  );

  // Flits to each cluster at a fixed period, with +LINK_TRACE=<cycles>
  initial begin : link_trace
    longint unsigned period;
    string           text;
    if ($value$plusargs("LINK_TRACE=%d", period) && period != 0) begin
      forever begin
        repeat (period) @(negedge clk);
        text = "";
        for (int c = 0; c < Clusters; c++) begin
          text = {text, $sformatf(" %0d:%0d/%0d", c, u_link.flits[c], u_link.data_packets[c])};
        end
        note($sformatf("cycle %0d link busy %0d, flits/packets%s", cycle, u_link.busy_cycles,
                       text));
      end
    end
  end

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

  // Fence level to each cluster, repair chain state and the interrupt pin
  logic            fence_q[Clusters];
  logic            loaded_q[Clusters];
  logic            irq_q;
  int unsigned     fence_rises[Clusters];
  longint unsigned fence_rise[Clusters];
  longint unsigned fence_fall[Clusters];
  int              fence_held[Clusters][VcsPerVnet];
  longint unsigned loaded_rise[Clusters];
  int unsigned     irq_rises;
  longint unsigned irq_rise;

  initial begin
    foreach (fence_q[c]) begin
      fence_q[c]     = 1'b0;
      loaded_q[c]    = 1'b0;
      fence_rises[c] = 0;
      fence_rise[c]  = 0;
      fence_fall[c]  = 0;
      loaded_rise[c] = 0;
      for (int v = 0; v < int'(VcsPerVnet); v++) fence_held[c][v] = -1;
    end
    irq_q     = 1'b0;
    irq_rises = 0;
    irq_rise  = 0;
  end

  always @(posedge clk) begin
    for (int c = 0; c < Clusters; c++) begin
      if (fence[c] === 1'b1 && !fence_q[c]) begin
        fence_rises[c]++;
        fence_rise[c] = cycle;
        for (int v = 0; v < int'(VcsPerVnet); v++) begin
          fence_held[c][v] = u_link.held_cluster[VNET_SCAN*VcsPerVnet+v];
        end
      end
      if (fence[c] !== 1'b1 && fence_q[c]) fence_fall[c] = cycle;
      if (chain_loaded[c] === 1'b1 && !loaded_q[c]) loaded_rise[c] = cycle;
      fence_q[c]  = (fence[c] === 1'b1);
      loaded_q[c] = (chain_loaded[c] === 1'b1);
    end
    if (irq === 1'b1 && !irq_q) begin
      irq_rises++;
      irq_rise = cycle;
    end
    irq_q = (irq === 1'b1);
  end

  // Mailbox heads leaving a tile, reaching the allocator and leaving it, for
  // the repair case
  longint unsigned req_left_cycle[Clusters];
  int unsigned     req_left[Clusters];
  longint unsigned req_head_cycle[Clusters];
  longint unsigned grant_head_cycle[Clusters];
  int unsigned     req_heads[Clusters];
  int unsigned     grant_heads[Clusters];

  initial begin
    foreach (req_heads[c]) begin
      req_left[c]         = 0;
      req_left_cycle[c]   = 0;
      req_heads[c]        = 0;
      grant_heads[c]      = 0;
      req_head_cycle[c]   = 0;
      grant_head_cycle[c] = 0;
    end
  end

  always @(posedge clk) begin
    head_t head;
    int    cluster;
    for (int c = 0; c < Clusters; c++) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (rst_n && tile_out_flit[c][p].valid === 1'b1 &&
            tile_out_flit[c][p].flit.ctrl.ftype[0] === 1'b1 &&
            tile_out_flit[c][p].flit.ctrl.vnet == VNET_REQ) begin
          head = head_t'(tile_out_flit[c][p].flit.payload);
          if (int'(head.src.y) * int'(MeshX) + int'(head.src.x) == c) begin
            req_left[c]++;
            req_left_cycle[c] = cycle;
          end
        end
      end
    end
    if (rst_n && alloc_in_flit.valid === 1'b1 &&
        alloc_in_flit.flit.ctrl.ftype[0] === 1'b1 &&
        alloc_in_flit.flit.ctrl.vnet == VNET_REQ) begin
      head    = head_t'(alloc_in_flit.flit.payload);
      cluster = int'(head.src.y) * int'(MeshX) + int'(head.src.x);
      if (cluster < int'(Clusters)) begin
        req_heads[cluster]++;
        req_head_cycle[cluster] = cycle;
      end
    end
    if (rst_n && alloc_out_flit.valid === 1'b1 &&
        alloc_out_flit.flit.ctrl.ftype[0] === 1'b1 &&
        alloc_out_flit.flit.ctrl.vnet == VNET_RSP) begin
      head    = head_t'(alloc_out_flit.flit.payload);
      cluster = int'(head.dst.y) * int'(MeshX) + int'(head.dst.x);
      if (cluster < int'(Clusters) && head.mtype == MSG_SPARE_GRANT) begin
        grant_heads[cluster]++;
        grant_head_cycle[cluster] = cycle;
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
          fail($sformatf("outputs active in reset: scan %0h sram %0h repair %0h pready %b",
                         scan_req, sram_req, repair_req, pready));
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
          fail($sformatf("cluster %0d outputs active %0d edges after power good fell",
                         c, power_low_edges[c]));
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
    $display("%t tb_share: %s", $realtime, message);
  endtask

  `include "tb_path_host.svh"
  `include "tb_share_jobs.svh"
  `include "tb_share_tests.svh"
  `include "tb_share_fence.svh"
  `include "tb_share_review.svh"
  `include "tb_share_pace.svh"
  `include "tb_share_slots.svh"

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
      "share_fair":      return 1_200_000;
      "share_isolation": return 1_200_000;
      "share_weights":   return 1_000_000;
      "pace_fence_open": return 1_000_000;
      default:           return 600_000;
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
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "share_fair";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) begin
      watchdog_cycles = default_watchdog(test_name);
    end
    hub  = new(MeshX, MeshY, Srams, FuseRecords);
    path = new(MeshX, MeshY);
    host_init();
    jobs_init();
    slot_init();

    // Both resets at power-up, outputs checked idle by the monitor
    u_harness.u_jtag.trst_assert();
    repeat (8) @(posedge clk);
    #(real'(ClkHalfPs) / 1000.0);
    rst_n = 1'b1;
    jtag_trst_release();
    repeat (8) @(posedge clk);
    slot_start();

    // One fork branch per test, which Verilator compiles as a function of
    // its own
    fork
      if (selected("share_fair")) test_share_fair();
      if (selected("share_isolation")) test_share_isolation();
      if (selected("share_weights")) test_share_weights();
      if (selected("fence_power_vc")) test_fence_power_vc();
      if (selected("fence_hung_polled")) test_fence_hung_polled();
      // Read latencies half as long again as the shortest progress timeout,
      // and just above it
      if (selected("fence_slow_axi")) test_fence_slow_axi(MinProgressTimeout * 3 / 2, 1'b1);
      if (selected("fence_slow_axi_1100")) test_fence_slow_axi(1_100, 1'b0);
      if (selected("fence_mbist_long")) test_fence_mbist_long();
      if (selected("fence_release")) test_fence_release();
      if (selected("fence_lrc")) test_fence_lrc();
      if (selected("fence_job_timer")) test_fence_job_timer();
      if (selected("fence_lrc_load")) test_fence_lrc_load();
      if (selected("share_deficit_cap")) test_share_deficit_cap();
      if (selected("pace_fence_open")) test_pace_fence_open();
      if (selected("pace_power_open")) test_pace_power_open();
      if (selected("pace_same_cluster")) test_pace_same_cluster();
      if (selected("pace_slot_rewrite")) test_pace_slot_rewrite();
      if (selected("pace_slot_regs")) test_pace_slot_regs();
      if (selected("pace_lone_cluster")) test_pace_lone_cluster();
      if (selected("pace_ready_phase")) test_pace_ready_phase();
    join
    if (tests_selected == 0) fail($sformatf("unknown test %s", test_name));

    // Every SCAN packet that left the controller reached its cluster NI
    for (int wait_cycles = 0; wait_cycles < 5_000 && u_link.scan_outstanding() != 0;
         wait_cycles += 10) begin
      repeat (10) @(posedge clk);
    end
    check(u_link.scan_outstanding() == 0,
          $sformatf("%0d SCAN packets sent into the mesh never reached their cluster NI",
                    u_link.scan_outstanding()));

    // Whole-run checks
    check(u_harness.model_errors() == "", $sformatf("cluster models:%s", u_harness.model_errors()));
    check(path.unexpected == 0, $sformatf("%0d unexpected completion entries", path.unexpected));
    check(u_link.errors == 0, $sformatf("%0d injection link errors, first: %s", u_link.errors,
                                        u_link.first_error));
    check(u_harness.u_mem.protocol_errors == 0, $sformatf("%0d AXI protocol errors", u_harness.u_mem.protocol_errors));
    check(u_harness.u_fuse.protocol_errors == 0,
          $sformatf("%0d fuse interface protocol errors", u_harness.u_fuse.protocol_errors));
    if (u_harness.u_jtag.protocol_errors != 0 || u_harness.u_apb.timeouts != 0) begin
      fail($sformatf("%0d JTAG protocol errors, %0d APB time-outs", u_harness.u_jtag.protocol_errors,
                     u_harness.u_apb.timeouts));
    end
    if (errors == 0 && checks == 0) fail("no check ran");

    finished = 1'b1;
    note($sformatf("%s ran %0d cycles, %0d checks, %0d completion entries, %0d APB accesses",
                   test_name, cycle, checks, path.entries_checked, accesses[HOST_APB]));
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors, first: %s", test_name, errors, first_error);
    $finish;
  end

endmodule
