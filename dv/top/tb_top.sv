// ============================================================================
// tb_top.sv  Top-level testbench of hw_top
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

  // Fabric clock of 2.78 ns on a 1.39 ns grid of edges
  localparam longint ClkHalfPs = 1390;

  // ==========================================================================
  // Test groups
  // ==========================================================================

  // Each group keeps the stimulus, monitors and whole-run checks of its own
  // tests in a block below, and +GROUP names it, because two groups have
  // tests of the same name
  typedef enum int unsigned {
    GROUP_NONE,
    GROUP_TOP,
    GROUP_PATH,
    GROUP_REPAIR,
    GROUP_JOB,
    GROUP_SHARE
  } group_e;

  group_e group = GROUP_NONE;
  string  group_name;

  function automatic group_e group_of(string name);
    case (name)
      "top":    return GROUP_TOP;
      "path":   return GROUP_PATH;
      "repair": return GROUP_REPAIR;
      "job":    return GROUP_JOB;
      "share":  return GROUP_SHARE;
      default:  return GROUP_NONE;
    endcase
  endfunction

  function automatic longint unsigned default_watchdog(group_e group_id, string name);
    case (group_id)
      GROUP_TOP: return 4_000_000;
      GROUP_PATH:
      case (name)
        "mbist_jtag":         return 1_500_000;
        "reset_tap":          return 1_000_000;
        "lock_break_staging": return 600_000;
        "test_mode_tap_cut":  return 800_000;
        "large_smoke":        return 400_000;
        default:              return 400_000;
      endcase
      GROUP_REPAIR:
      case (name)
        "boot":    return 3_000_000;
        "latency": return 2_000_000;
        default:   return 1_000_000;
      endcase
      GROUP_SHARE:
      case (name)
        "share_fair":       return 1_200_000;
        "share_isolation":  return 1_200_000;
        "share_slow":       return 1_200_000;
        "share_slow_fence": return 1_200_000;
        "share_weights":    return 1_000_000;
        "pace_fence_open":  return 1_000_000;
        default:            return 600_000;
      endcase
      default: return 400_000;
    endcase
  endfunction

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================

  string           test_name;
  int unsigned     errors;
  int unsigned     checks;
  string           first_error;
  bit              verdict_printed;
  // Reset starts high and falls as the run starts, so every asynchronous
  // reset sees an edge even from a random initial state
  logic            clk = 1'b0;
  logic            rst_n = 1'b1;
  // Scan test mode for the whole run, set by +TEST_MODE before the first reset
  logic            test_mode = 1'b0;
  longint          clk_half_ps;
  longint unsigned cycle;
  longint unsigned watchdog_cycles;
  longint unsigned reset_release_cycle;
  bit              finished;

  initial begin
    clk         = 1'b0;
    clk_half_ps = ClkHalfPs;
    forever begin
      #(real'(clk_half_ps) / 1000.0);
      clk = ~clk;
    end
  end

  initial begin
    cycle               = 0;
    finished            = 1'b0;
    reset_release_cycle = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!finished && cycle >= watchdog_cycles) begin
      finished = 1'b1;
      if (!verdict_printed) begin
        $display("FAIL %s: watchdog after %0d cycles%s", test_name, cycle, open_text());
      end
      $fatal(1, "%s: watchdog expired", test_name);
    end
  end

  // What the models still wait for, printed when the watchdog expires
  function automatic string open_text();
    case (group)
      GROUP_JOB: return {", ", g_job.open_jobs_text()};
      GROUP_PATH, GROUP_REPAIR, GROUP_SHARE: return {", open: ", g_mesh.path.open_text()};
      default: return "";
    endcase
  endfunction

  // Both resets at power-up, the fabric's released in mid-cycle
  task automatic release_resets();
    u_harness.u_jtag.trst_assert();
    repeat (8) @(posedge clk);
    #(real'(ClkHalfPs) / 1000.0);
    rst_n               = 1'b1;
    reset_release_cycle = cycle;
    jtag_trst_release();
  endtask

  // ==========================================================================
  // Design under test, hosts and models
  // ==========================================================================

  // The groups of the host access and main path leave the allocator in its
  // boot read, as their tests model the host registers and path alone
  logic fuse_idle = 1'b0;

  `include "tb_harness_pins.svh"
  `include "tb_top_hosts.svh"

  // ==========================================================================
  // Checking
  // ==========================================================================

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

  task automatic note(input string message);
    $display("%t %s: %s", $realtime, group_name, message);
  endtask

  int unsigned tests_selected = 0;

  function automatic bit selected(string name);
    if (name != test_name) return 1'b0;
    tests_selected++;
    return 1'b1;
  endfunction

  // ==========================================================================
  // Monitors of the repair and sharing groups
  // ==========================================================================

  // Instances stay outside the group blocks, because Verilator fails on a
  // task that reads an instance inside a generate block

  // Probes of the caches' mailbox streams, for the answer-time monitor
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

  // Injection link counts, idle outside the sharing group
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
    .enable_i      (group == GROUP_SHARE),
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

  // ==========================================================================
  // Outputs idle in reset and at low power
  // ==========================================================================

  // Every output stays idle while the fabric is in reset, and a cluster's
  // outputs while its power good is low. Power good reaches the tile through
  // a two-flop synchronizer, so the outputs get three edges to fall idle.
  // The host access group checks the outputs in its smoke test, and the job
  // group keeps a reset monitor of its own that also checks the AXI response
  // readies.
  logic        idle_rst_n_q;
  int unsigned reset_violations;
  int unsigned power_violations;
  int unsigned power_low_edges[Clusters];

  initial begin
    idle_rst_n_q     = 1'b1;
    reset_violations = 0;
    power_violations = 0;
    foreach (power_low_edges[c]) power_low_edges[c] = 0;
  end

  always @(posedge clk) begin : idle_checker
    if (group inside {GROUP_PATH, GROUP_REPAIR, GROUP_SHARE}) begin
      if (!rst_n && !idle_rst_n_q) begin
        if (scan_req !== '0 || sram_req !== '0 || repair_req !== '0 || pready !== 1'b0 ||
            axi_req.ar_valid !== 1'b0 || axi_req.aw_valid !== 1'b0 ||
            axi_req.w_valid !== 1'b0 || fuse_req.strobe !== 1'b0) begin
          reset_violations++;
          if (reset_violations == 1) begin
            fail($sformatf("outputs active in reset: scan %0h sram %0h repair %0h pready %b fuse %b",
                           scan_req, sram_req, repair_req, pready, fuse_req.strobe));
          end
        end
      end
      for (int c = 0; c < Clusters; c++) begin
        power_low_edges[c] = pwr_ok[c] ? 0 : power_low_edges[c] + 1;
        if (power_low_edges[c] > 3 && (scan_req[c] !== '0 || sram_req[c] !== '0 ||
                                       repair_req[c] !== '0)) begin
          power_violations++;
          if (power_violations == 1) begin
            fail($sformatf("cluster %0d outputs active %0d edges after power good fell: scan %0h sram %0h repair %0h",
                           c, power_low_edges[c], scan_req[c], sram_req[c], repair_req[c]));
          end
        end
      end
    end
    idle_rst_n_q <= rst_n;
  end

  // ==========================================================================
  // Host access group
  // ==========================================================================

  if (1) begin : g_top

    hw_ref_hub model;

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
    // host's checked accesses run in one process, so that Verilator expands
    // the access tasks once and not at every call.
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

    `include "tb_top_access.svh"
    `include "tb_top_reset.svh"

    task automatic run();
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
    endtask

    function automatic string summary();
      return $sformatf("%s: %0d checks, %0d errors", test_name, checks, errors);
    endfunction

  end

  // ==========================================================================
  // Pattern DMA test job group
  // ==========================================================================

  if (1) begin : g_job

    logic rst_n_q;

    `include "tb_job_monitor.svh"
    `include "tb_job_host.svh"
    `include "tb_job_steps.svh"
    `include "tb_job_tests.svh"
    `include "tb_job_errors.svh"
    `include "tb_job_review.svh"
    `include "tb_job_fence.svh"
    `include "tb_job_regs.svh"
    `include "tb_job_flood.svh"
    `include "tb_job_irq_alloc.svh"
    `include "tb_job_answers.svh"

    task automatic run();
      job_init();
      release_resets();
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
        if (selected("answers_3") || selected("answers_8") || selected("answers_9") ||
            selected("answers_2048")) test_answers(test_name.substr(8, test_name.len() - 1).atoi());
      join
    endtask

    task automatic end_checks();
      check(u_harness.model_errors() == "", $sformatf("cluster models:%s", u_harness.model_errors()));
      check(u_harness.u_mem.protocol_errors == 0,
            $sformatf("%0d AXI protocol errors seen by the memory", u_harness.u_mem.protocol_errors));
      check(axi_errors == 0, $sformatf("%0d AXI use errors, first: %s", axi_errors, axi_first_error));
      check(u_harness.u_fuse.protocol_errors == 0,
            $sformatf("%0d fuse interface protocol errors", u_harness.u_fuse.protocol_errors));
    endtask

    function automatic string summary();
      return $sformatf("%s ran %0d cycles, %0d checks, %0d jobs ended, %0d log records, %0d APB and %0d JTAG accesses",
                       test_name, cycle, checks, jobs_checked, log.records_checked,
                       accesses[HOST_APB], accesses[HOST_JTAG]);
    endfunction

  end

  // ==========================================================================
  // Groups that drive the fabric through the path host
  // ==========================================================================

  if (1) begin : g_mesh

    hw_ref_hub         hub;
    // The repair group's model, for all three groups. It checks every entry
    // but a cache report as the plain path model does, and those reports are
    // refused as unexpected by either model
    hw_ref_repair_path path;

    `include "tb_path_host.svh"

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

    task automatic models_init();
      hub  = new(MeshX, MeshY, Srams, FuseRecords);
      path = new(MeshX, MeshY);
      host_init();
    endtask

    task automatic path_checks();
      check(u_harness.model_errors() == "", $sformatf("cluster models:%s", u_harness.model_errors()));
      check(path.unexpected == 0, $sformatf("%0d unexpected completion entries", path.unexpected));
    endtask

    function automatic string path_summary();
      return $sformatf("%s ran %0d cycles, %0d checks, %0d completion entries, %0d APB and %0d JTAG accesses",
                       test_name, cycle, checks, path.entries_checked, accesses[HOST_APB],
                       accesses[HOST_JTAG]);
    endfunction

    // ========================================================================
    // Main path group
    // ========================================================================

    if (1) begin : g_path

      `include "tb_path_mbist.svh"
      `include "tb_path_scan.svh"
      `include "tb_path_reset.svh"
      `include "tb_path_malformed.svh"

      task automatic run();
        models_init();
        ignore_lrc_reports = 1'b1;
        release_resets();
        repeat (8) @(posedge clk);

        // One fork branch per test, which Verilator compiles as a function of
        // its own
        fork
          if (selected("mbist_jtag")) test_mbist(HOST_JTAG);
          if (selected("mbist_apb")) test_mbist(HOST_APB);
          if (selected("long_mbist")) test_long_mbist();
          if (selected("scan_multi")) test_scan_multi();
          if (selected("scan_jtag")) test_scan_jtag();
          if (selected("all_clusters")) test_all_clusters();
          if (selected("lock_break_staging")) test_lock_break_staging();
          if (selected("commit_refusals")) test_commit_refusals();
          if (selected("reset_fabric")) test_reset_fabric();
          if (selected("reset_tap")) test_reset_tap();
          if (selected("random_init")) test_random_init();
          if (selected("large_smoke")) test_large_smoke();
          if (selected("malformed_mbist")) test_malformed_cmd(HOST_APB, 1'b1, 1'b0);
          if (selected("malformed_lrc")) test_malformed_cmd(HOST_APB, 1'b0, 1'b1);
          if (selected("malformed_cmd")) test_malformed_cmd(HOST_APB, 1'b1, 1'b1);
          if (selected("malformed_jtag")) test_malformed_cmd(HOST_JTAG, 1'b1, 1'b0);
          if (selected("malformed_fenced")) test_malformed_fenced();
          if (selected("test_mode")) test_test_mode();
          if (selected("test_mode_tap_pulse")) test_test_mode_tap_pulse();
          if (selected("test_mode_tap_cut")) test_test_mode_tap_cut();
        join
      endtask

      task automatic end_checks();
        path_checks();
      endtask

    end

    // ========================================================================
    // Test, repair and reboot group
    // ========================================================================

    if (1) begin : g_repair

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

      // Repair chain activity: shifts of the current load, the cycle of the
      // last shift and update, and the first shift after the fabric reset
      int unsigned     pin_shifts[Clusters];
      longint unsigned last_shift_cycle[Clusters];
      longint unsigned last_update_cycle[Clusters];
      longint unsigned first_shift_cycle[Clusters];
      bit              shift_seen[Clusters];

      // Chain shifts and updates while a run is on the SRAM test bus, and the
      // cycles of every update
      int unsigned     shifts_in_run[Clusters];
      longint unsigned update_cycles[Clusters][$];

      initial begin
        foreach (pin_shifts[c]) begin
          shifts_in_run[c]     = 0;
          pin_shifts[c]        = 0;
          last_shift_cycle[c]  = 0;
          last_update_cycle[c] = 0;
          first_shift_cycle[c] = 0;
          shift_seen[c]        = 1'b0;
        end
      end

      always @(posedge clk) begin
        if (group == GROUP_REPAIR) begin
          for (int c = 0; c < Clusters; c++) begin
            if (repair_req[c].shift === 1'b1) begin
              pin_shifts[c]++;
              last_shift_cycle[c] = cycle;
              if (!shift_seen[c]) first_shift_cycle[c] = cycle;
              shift_seen[c] = 1'b1;
            end
            if (repair_req[c].update === 1'b1) begin
              pin_shifts[c]        = 0;
              last_update_cycle[c] = cycle;
              update_cycles[c].push_back(cycle);
            end
            if (sram_req[c].test_en === 1'b1 &&
                (repair_req[c].shift === 1'b1 || repair_req[c].update === 1'b1)) begin
              shifts_in_run[c]++;
            end
          end
        end
      end

      `include "tb_repair_host.svh"
      `include "tb_repair_tests.svh"
      `include "tb_repair_cases.svh"
      `include "tb_repair_soft.svh"
      `include "tb_repair_gate.svh"

      task automatic run();
        models_init();
        repair_init();
        release_resets();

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
      endtask

      task automatic end_checks();
        path_checks();
        check(u_harness.u_fuse.protocol_errors == 0 && u_harness.u_fuse.timing_errors == 0,
              $sformatf("%0d fuse interface protocol errors, %0d timing violations",
                        u_harness.u_fuse.protocol_errors, u_harness.u_fuse.timing_errors));
      endtask

    end

    // ========================================================================
    // Weighted sharing and fencing group
    // ========================================================================

    // Most sharing tests name clusters of the large build and check the
    // build when they start. The refill and answer room tests run in both.
    if (1) begin : g_share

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
        if (group == GROUP_SHARE) begin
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
      end

      // Mailbox heads leaving a tile, reaching the allocator and leaving it,
      // for the repair case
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
        if (group == GROUP_SHARE) begin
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
      end

      `include "tb_share_jobs.svh"
      `include "tb_share_tests.svh"
      `include "tb_share_fence.svh"
      `include "tb_share_review.svh"
      `include "tb_share_pace.svh"
      `include "tb_share_slots.svh"
      `include "tb_share_slow.svh"
      `include "tb_share_refill.svh"
      `include "tb_share_allowance.svh"
      `include "tb_share_exact.svh"
      `include "tb_share_corner.svh"

      task automatic run();
        models_init();
        jobs_init();
        slot_init();
        release_resets();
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
          // Read latencies half as long again as the shortest progress
          // timeout, and just above it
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
          if (selected("share_slow")) test_share_slow();
          if (selected("share_slow_fence")) test_share_slow_fence();
          if (selected("share_refill")) test_share_refill();
          if (selected("share_room")) test_share_room();
          if (selected("share_room_fence")) test_share_room_fence();
          if (selected("share_room_slow")) test_share_room_slow();
          if (selected("share_allow_slot")) test_share_allow_slot();
          if (selected("share_allow_mix")) test_share_allow_mix();
          if (selected("share_allow_wait")) test_share_allow_wait();
          if (selected("share_allow_new_job")) test_share_allow_new_job();
        join
      endtask

      task automatic end_checks();
        // Every SCAN packet that left the controller reached its cluster NI
        for (int wait_cycles = 0; wait_cycles < 5_000 && u_link.scan_outstanding() != 0;
             wait_cycles += 10) begin
          repeat (10) @(posedge clk);
        end
        check(u_link.scan_outstanding() == 0,
              $sformatf("%0d SCAN packets sent into the mesh never reached their cluster NI",
                        u_link.scan_outstanding()));

        path_checks();
        check(u_link.errors == 0, $sformatf("%0d injection link errors, first: %s", u_link.errors,
                                            u_link.first_error));
        check(u_harness.u_mem.protocol_errors == 0, $sformatf("%0d AXI protocol errors", u_harness.u_mem.protocol_errors));
        check(u_harness.u_fuse.protocol_errors == 0,
              $sformatf("%0d fuse interface protocol errors", u_harness.u_fuse.protocol_errors));
      endtask

      function automatic string summary();
        return $sformatf("%s ran %0d cycles, %0d checks, %0d completion entries, %0d APB accesses",
                         test_name, cycle, checks, path.entries_checked, accesses[HOST_APB]);
      endfunction

    end

  end

  // ==========================================================================
  // Test selection
  // ==========================================================================

  function automatic string run_summary();
    case (group)
      GROUP_TOP:   return g_top.summary();
      GROUP_JOB:   return g_job.summary();
      GROUP_SHARE: return g_mesh.g_share.summary();
      default:     return g_mesh.path_summary();
    endcase
  endfunction

  initial begin
    int unsigned seed;
    errors          = 0;
    checks          = 0;
    first_error     = "";
    verdict_printed = 1'b0;
    if (!$value$plusargs("GROUP=%s", group_name)) group_name = "";
    group = group_of(group_name);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) begin
      watchdog_cycles = default_watchdog(group, test_name);
    end
    fuse_idle = (group == GROUP_TOP || group == GROUP_PATH);
    test_mode = $test$plusargs("TEST_MODE");
    if (test_mode) note("scan test mode from power-up");

    // The host access group's reset falls at time zero, the others' after an
    // explicit rise, so the asynchronous reset acts before the first clock edge
    if (group != GROUP_TOP) #0.2;
    rst_n = 1'b0;

    case (group)
      GROUP_TOP:    g_top.run();
      GROUP_PATH:   g_mesh.g_path.run();
      GROUP_REPAIR: g_mesh.g_repair.run();
      GROUP_JOB:    g_job.run();
      GROUP_SHARE:  g_mesh.g_share.run();
      default:      fail($sformatf("unknown group %s", group_name));
    endcase
    if (tests_selected == 0) fail($sformatf("unknown test %s", test_name));

    // Whole-run checks
    case (group)
      GROUP_PATH:   g_mesh.g_path.end_checks();
      GROUP_REPAIR: g_mesh.g_repair.end_checks();
      GROUP_JOB:    g_job.end_checks();
      GROUP_SHARE:  g_mesh.g_share.end_checks();
      default:      ;
    endcase
    if (u_harness.u_jtag.protocol_errors != 0 || u_harness.u_apb.timeouts != 0) begin
      fail($sformatf("%0d JTAG protocol errors, %0d APB time-outs", u_harness.u_jtag.protocol_errors,
                     u_harness.u_apb.timeouts));
    end
    if (errors == 0 && checks == 0) fail("no check ran");

    finished = 1'b1;
    note(run_summary());
    if (errors == 0) $display("PASS %s", test_name);
    else if (!verdict_printed)
      $display("FAIL %s: %0d errors, first: %s", test_name, errors, first_error);
    $finish;
  end

endmodule
