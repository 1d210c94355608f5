// ============================================================================
// tb_gate.sv  Small build from unknown state: boot, repair, reboot
// ============================================================================

`timescale 1ns / 1ps

module tb_gate;
  import hw_pkg::*;
  import hw_reg_pkg::*;
  import hw_ref_pkg::*;

  localparam int unsigned Clusters    = SmallMeshDim * SmallMeshDim;
  localparam int unsigned Srams       = SmallSrams;
  localparam int unsigned FuseRecords = SmallRecords;

  localparam real         ClkPeriodNs   = 2.78;
  localparam int unsigned ResetCycles   = 16;
  localparam int unsigned WatchFromEdge = 4;
  localparam int unsigned BootCycles    = 20_000;
  localparam int unsigned WaitCycles    = 50_000;
  localparam int unsigned PollGap       = 20;
  localparam int unsigned WatchdogNs    = 2_000_000;

  // SRAM under test and its one defect, a stuck-at-0 cell
  localparam int unsigned TestCluster = 1;
  localparam int unsigned TestSram    = 1;
  localparam int unsigned RowBits     = 4;
  localparam int unsigned ColBits     = 1;
  localparam int unsigned DefectRow   = 5;
  localparam int unsigned DefectCol   = 1;
  localparam int unsigned DefectBit   = 9;

  // Every cluster's setting: one record of quota, no shared pool
  localparam int unsigned Quota       = 1;
  localparam int unsigned Cap         = 0;

  // CL_STATUS bit of the cluster's loaded repair chain
  localparam int unsigned ClChainLoadedBit = 12;

  // ==========================================================================
  // Clock, reset and pins
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #(ClkPeriodNs / 2) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic                                          tck;
  logic                                          trst_n;
  logic                                          tms;
  logic                                          tdi;
  logic                                          tdo;
  logic                                          tdo_oe;
  logic                                          psel;
  logic                                          penable;
  logic                                          pwrite;
  logic        [        11:0]                    paddr;
  logic        [        31:0]                    pwdata;
  logic        [         3:0]                    pstrb;
  logic        [         2:0]                    pprot;
  logic        [        31:0]                    prdata;
  logic                                          pready;
  logic                                          pslverr;
  axi_req_t                                      axi_req;
  axi_rsp_t                                      axi_rsp;
  logic                                          irq;
  fuse_req_t                                     fuse_req;
  fuse_rsp_t                                     fuse_rsp;
  logic        [Clusters-1:0]                    pwr_ok;
  scan_req_t   [Clusters-1:0]                    scan_req;
  scan_rsp_t   [Clusters-1:0]                    scan_rsp;
  sram_req_t   [Clusters-1:0]                    sram_req;
  logic        [Clusters-1:0][SramDataWidth-1:0] sram_rdata;
  repair_req_t [Clusters-1:0]                    repair_req;
  logic        [Clusters-1:0]                    repair_data;

  // ==========================================================================
  // Design, the synthesized netlist or the RTL at its default (small) size
  // ==========================================================================

  hw_top u_dut (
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
  // Hosts and models
  // ==========================================================================

  // The models are clocked from the third edge inside reset, because the
  // design's outputs stay unknown until its first clock edge with reset low
  logic model_clk;
  logic model_clk_en = 1'b0;

  initial begin
    repeat (2) @(posedge clk);
    @(negedge clk);
    model_clk_en = 1'b1;
  end

  assign model_clk = clk & model_clk_en;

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

  // Blank at power-up and kept across fabric resets
  hw_fuse_model #(
      .Records(FuseRecords)
  ) u_fuse (
      .clk_i      (model_clk),
      .host_rst_ni(rst_n),
      .fuse_req_i (fuse_req),
      .fuse_rsp_o (fuse_rsp)
  );

  repair_word_t repair_words[Clusters][Srams];
  int unsigned  chain_loads[Clusters];
  int unsigned  chain_last_ones[Clusters];
  int unsigned  model_errors[Clusters];

  for (genvar c = 0; c < Clusters; c++) begin : g_cluster
    hw_power_switch u_switch (
        .on_i    (1'b1),
        .pwr_ok_o(pwr_ok[c])
    );

    hw_cluster_model #(
        .Srams(Srams)
    ) u_model (
        .clk_i          (model_clk),
        .pwr_i          (pwr_ok[c]),
        .scan_req_i     (scan_req[c]),
        .scan_rsp_o     (scan_rsp[c]),
        .sram_req_i     (sram_req[c]),
        .sram_rdata_o   (sram_rdata[c]),
        .repair_req_i   (repair_req[c]),
        .repair_data_o  (repair_data[c]),
        .repair_active_o(repair_words[c])
    );

    // A fabric reset ends a chain load without power loss
    always @(negedge rst_n) u_model.forget_partial();

    always @(negedge clk) begin
      chain_loads[c]     = u_model.loads;
      chain_last_ones[c] = u_model.last_ones;
      model_errors[c]    = u_model.bus_errors + u_model.chain_errors;
    end
  end

  // ==========================================================================
  // Control outputs
  // ==========================================================================

  // Every output bit that is not data: handshakes, strobes and enables
  function automatic logic controls_known();
    logic known;
    known = !$isunknown({tdo_oe, pready, pslverr, irq});
    known &= !$isunknown({axi_req.aw_valid, axi_req.w_valid, axi_req.b_ready,
                          axi_req.ar_valid, axi_req.r_ready});
    known &= !$isunknown({fuse_req.strobe, fuse_req.write});
    for (int c = 0; c < Clusters; c++) begin
      known &= !$isunknown({scan_req[c].shift, scan_req[c].capture});
      known &= !$isunknown({sram_req[c].test_en, sram_req[c].req, sram_req[c].write});
      known &= !$isunknown({repair_req[c].shift, repair_req[c].update});
    end
    return known;
  endfunction

  int unsigned errors = 0;
  int unsigned checks = 0;

  task automatic check(input logic condition, input string text);
    checks++;
    if (condition !== 1'b1) begin
      errors++;
      $error("%s", text);
    end
  endtask

  // Sampled at every falling edge from inside the first reset to the end
  bit              watch_controls = 1'b0;
  int unsigned     unknown_cycles = 0;
  longint unsigned watched_cycles = 0;

  always @(negedge clk) begin
    if (watch_controls) begin
      watched_cycles++;
      if (!controls_known()) begin
        if (unknown_cycles == 0) begin
          errors++;
          $error("a control output is unknown at cycle %0d, %s reset", cycle,
                 rst_n ? "out of" : "inside");
        end
        unknown_cycles++;
      end
    end
  end

  // A failed step ends the test, so that a broken netlist does not run on
  // into the watchdog
  task automatic step_done(input string step);
    $display("step %s done at cycle %0d", step, cycle);
    if (errors != 0) $fatal(1, "FAIL gate: %0d errors by the end of step %s", errors, step);
  endtask

  // ==========================================================================
  // Reference models
  // ==========================================================================

  hw_ref_repair_path path;
  hw_ref_alloc       alloc;
  hw_ref_fuse_image  image;
  hw_ref_lrc         lrc        [Clusters];
  hw_ref_bira_rules  rules;
  hw_ref_bira        solver;
  hw_ref_march       march;

  logic [TagWidth-1:0] next_tag   [Clusters];
  cq_entry_t           cq_seen    [$];
  int unsigned         loads_at_reset[Clusters];
  longint unsigned     reset_release_cycle;

  function automatic void models_init();
    path   = new(SmallMeshDim, SmallMeshDim);
    alloc  = new(SmallMeshDim, SmallMeshDim, Srams, FuseRecords);
    image  = new(FuseRecords);
    rules  = new();
    solver = new();
    march  = new();
    march.forget_contents();
    march.set_repair('0);
    for (int c = 0; c < Clusters; c++) begin
      lrc[c]            = new(c, Srams);
      next_tag[c]       = 8'h10;
      loads_at_reset[c] = 0;
    end
    expect_boot();
  endfunction

  // Boot read and distribution as the model sees the fuse image
  function automatic void expect_boot();
    logic [31:0] raw[];
    raw = new[FuseRecords];
    foreach (raw[r]) raw[r] = image.read(r);
    alloc.boot(raw);
    foreach (alloc.boot_msgs[i]) begin
      spare_grant_fields_t fields;
      if (alloc.boot_msgs[i].mtype != MSG_BOOT_RECORD) continue;
      fields = spare_grant_fields_t'(alloc.boot_msgs[i].fields);
      lrc[alloc.boot_msgs[i].cluster].boot_record(fields.repair);
    end
  endfunction

  function automatic logic [TagWidth-1:0] new_tag(int unsigned cluster);
    next_tag[cluster] = (next_tag[cluster] == 8'hFF) ? 8'h10 : next_tag[cluster] + 1;
    return next_tag[cluster];
  endfunction

  function automatic logic [RegAddrWidth-1:0] lrc_reg(logic [7:0] offset);
    return {4'(UNIT_LRC), offset};
  endfunction

  // ==========================================================================
  // Register access
  // ==========================================================================

  function automatic string host_name(host_e host);
    return (host == HOST_JTAG) ? "JTAG" : "APB";
  endfunction

  task automatic do_access(input host_e host, input bit write, input logic [11:0] addr,
                           input logic [31:0] wdata, output logic [31:0] rdata);
    if (host == HOST_APB) begin
      logic error;
      if (write) u_apb.write(addr, wdata, error);
      else u_apb.read(addr, rdata, error);
      check(error === 1'b0, $sformatf("APB %s %03h answered with PSLVERR %b",
                                      write ? "write" : "read", addr, error));
    end else begin
      jtag_status_e status;
      if (write) u_jtag.fabric_write(addr, wdata, status);
      else u_jtag.fabric_read(addr, rdata, status);
      check(status == JTAG_OK, $sformatf("JTAG %s %03h answered %s", write ? "write" : "read",
                                         addr, status.name()));
    end
  endtask

  // Accesses and packets run in processes of their own, which the steps
  // call through short tasks, so that Verilator expands the host tasks once
  // and not at every call
  host_e       access_host;
  bit          access_write;
  logic [11:0] access_addr;
  logic [31:0] access_wdata;
  logic [31:0] access_rdata;
  int unsigned access_calls = 0;
  int unsigned access_returns = 0;

  initial begin : access_process
    forever begin
      wait (access_calls != access_returns);
      do_access(access_host, access_write, access_addr, access_wdata, access_rdata);
      access_returns++;
    end
  end

  task automatic host_access(input host_e host, input bit write, input logic [11:0] addr,
                             input logic [31:0] wdata, output logic [31:0] rdata);
    int unsigned ticket;
    while (access_returns != access_calls) wait (access_returns == access_calls);
    access_host  = host;
    access_write = write;
    access_addr  = addr;
    access_wdata = wdata;
    ticket       = ++access_calls;
    wait (access_returns >= ticket);
    rdata = access_rdata;
  endtask

  task automatic host_read(input host_e host, input logic [11:0] addr, output logic [31:0] value);
    host_access(host, 1'b0, addr, '0, value);
  endtask

  task automatic host_write(input host_e host, input logic [11:0] addr, input logic [31:0] value);
    logic [31:0] unused;
    host_access(host, 1'b1, addr, value, unused);
  endtask

  task automatic expect_reg(input host_e host, input logic [11:0] addr,
                            input logic [31:0] expected, input string what);
    logic [31:0] value;
    host_read(host, addr, value);
    check(value === expected, $sformatf("%s %08h, expected %08h", what, value, expected));
  endtask

  task automatic lock(input host_e host, input lock_op_e op);
    lock_wr_t word;
    word    = '0;
    word.op = op;
    host_write(host, REG_LOCK, 32'(word));
    if (op == LOCK_OP_CLAIM) expect_reg(host, REG_LOCK, 32'(host), "LOCK after the claim");
  endtask

  // ==========================================================================
  // Injection and the completion queue
  // ==========================================================================

  task automatic drain(input host_e host, output int unsigned count);
    logic [31:0] status;
    host_read(host, REG_CQ_STATUS, status);
    count = status[5:0];
    for (int i = 0; i < int'(count); i++) begin
      logic [31:0] info;
      logic [31:0] fields;
      logic [31:0] data;
      cq_entry_t   entry;
      string       problem;
      host_read(host, REG_CQ_INFO, info);
      host_read(host, REG_CQ_FIELDS, fields);
      data = '0;
      if (hw_ref_path::two_flit_answer(msg_type_e'(info[4:0]))) host_read(host, REG_CQ_DATA, data);
      host_write(host, REG_CQ_POP, '0);
      entry = path.decode_cq(info, fields, data);
      cq_seen.push_back(entry);
      problem = path.check_entry(entry, cycle);
      check(problem == "", problem);
    end
  endtask

  task automatic wait_injected(input host_e host);
    logic [31:0]     value;
    int unsigned     count;
    longint unsigned start;
    start = cycle;
    forever begin
      host_read(host, REG_INJ_STATUS, value);
      check(path.check_inj_status(host, value, 1'b0) == "",
            $sformatf("%s INJ_STATUS %08h: %s", host_name(host), value,
                      path.check_inj_status(host, value, 1'b0)));
      if (!value[0]) begin
        path.injected(host, cycle);
        return;
      end
      if (cycle - start > WaitCycles) begin
        check(1'b0, $sformatf("%s packet still pending", host_name(host)));
        return;
      end
      drain(host, count);
      if (count == 0) repeat (PollGap) @(posedge clk);
    end
  endtask

  task automatic do_send(input host_e host, input hw_path_packet packet);
    logic [31:0] words[$];
    wait_injected(host);
    path.staging_words(packet, words);
    foreach (words[i]) host_write(host, REG_INJ_DATA + 12'(4 * i), words[i]);
    host_write(host, REG_INJ_COMMIT, path.commit_word(packet));
    path.commit(host, packet, cycle);
  endtask

  // Every committed packet answered in full
  task automatic do_finish(input host_e host);
    int unsigned     count;
    longint unsigned start;
    start = cycle;
    wait_injected(host);
    while (!path.idle()) begin
      drain(host, count);
      if (cycle - start > WaitCycles) begin
        check(1'b0, $sformatf("answers missing: %s", path.open_text()));
        return;
      end
      if (count == 0) repeat (PollGap) @(posedge clk);
    end
  endtask

  host_e         packet_host;
  hw_path_packet packet_item;
  int unsigned   packet_calls = 0;
  int unsigned   packet_returns = 0;

  initial begin : packet_process
    forever begin
      wait (packet_calls != packet_returns);
      do_send(packet_host, packet_item);
      do_finish(packet_host);
      packet_returns++;
    end
  end

  // One packet injected and every answer read
  task automatic transact(input host_e host, input hw_path_packet packet);
    int unsigned ticket;
    while (packet_returns != packet_calls) wait (packet_returns == packet_calls);
    packet_host = host;
    packet_item = packet;
    ticket      = ++packet_calls;
    wait (packet_returns >= ticket);
  endtask

  // One cluster register through REG_RD and its RD_DATA
  task automatic cluster_read(input host_e host, input int unsigned cluster,
                              input logic [RegAddrWidth-1:0] addr, output logic [31:0] value);
    hw_path_packet packet;
    packet = path.reg_rd(cluster, addr, new_tag(cluster), '0, '0);
    transact(host, packet);
    value = 'x;
    for (int i = int'(cq_seen.size()) - 1; i >= 0; i--) begin
      if (cq_seen[i].cluster == cluster && cq_seen[i].tag == packet.tag &&
          cq_seen[i].mtype == MSG_RD_DATA) begin
        value = cq_seen[i].fields;
        break;
      end
    end
  endtask

  task automatic expect_cluster_reg(input host_e host, input int unsigned cluster,
                                    input logic [RegAddrWidth-1:0] addr,
                                    input logic [31:0] expected, input string what);
    logic [31:0] value;
    cluster_read(host, cluster, addr, value);
    check(value === expected, $sformatf("cluster %0d %s %08h, expected %08h", cluster, what,
                                        value, expected));
  endtask

  // ==========================================================================
  // Allocator and fuse macro
  // ==========================================================================

  task automatic wait_alloc_boot();
    logic [31:0]     value;
    longint unsigned start;
    bit              in_order;
    start = cycle;
    do begin
      host_read(HOST_APB, REG_ALLOC_STATUS, value);
      if (!value[0]) repeat (50) @(posedge clk);
    end while (!value[0] && cycle - start < BootCycles);
    check(value[0], $sformatf("allocator boot not done, ALLOC_STATUS %08h", value));
    alloc.boot_done = 1'b1;
    $display("allocator boot done by cycle %0d, %0d cycles after reset", cycle,
             cycle - reset_release_cycle);

    // One read of every record, in record order
    in_order = (u_fuse.ops.size() == FuseRecords);
    foreach (u_fuse.ops[i]) begin
      if (u_fuse.ops[i].write || u_fuse.ops[i].record != RecordWidth'(i)) in_order = 1'b0;
    end
    check(in_order, $sformatf("boot read of %0d records: %0d fuse operations, not one read of each in order",
                              FuseRecords, u_fuse.ops.size()));
    u_fuse.clear_log();
  endtask

  task automatic check_alloc(input host_e host, input string where);
    logic [31:0] value;
    expect_reg(host, REG_ALLOC_STATUS, alloc.status_word(), {where, ": ALLOC_STATUS"});
    expect_reg(host, REG_ALLOC_COUNTS, alloc.counts_word(), {where, ": ALLOC_COUNTS"});
    expect_reg(host, REG_ALLOC_FUSE, alloc.fuse_word(), {where, ": ALLOC_FUSE"});
    for (int c = 0; c < Clusters; c++) begin
      expect_reg(host, REG_ALLOC_ACTIVE + 12'(4 * c), alloc.active_word(c),
                 $sformatf("%s: ALLOC_ACTIVE[%0d]", where, c));
    end
    for (int k = 0; k < (FuseRecords + 15) / 16; k++) begin
      expect_reg(host, REG_ALLOC_STATE + 12'(4 * k), alloc.state_word(k),
                 $sformatf("%s: ALLOC_STATE[%0d]", where, k));
    end
    for (int r = 0; r < FuseRecords; r++) begin
      if (alloc.state[r] == RECORD_FREE) continue;
      host_read(host, REG_ALLOC_SHADOW + 12'(4 * r), value);
      check(((value ^ alloc.shadow[r]) & alloc.shadow_mask[r]) == 0,
            $sformatf("%s: ALLOC_SHADOW[%0d] %08h, expected %08h", where, r, value,
                      alloc.shadow[r]));
    end
  endtask

  // Program on grant at the macro's minimum times, then the settings
  task automatic commit_settings(input host_e host);
    logic [31:0]        value;
    longint unsigned    start;
    alloc_ctrl_t        ctrl;
    alloc_fuse_ctrl_t   fuse_ctrl;
    alloc_fuse_timing_t timing;
    alloc_setting_t     setting;

    timing               = '0;
    timing.read_strobe   = FuseStrobeWidth'(FuseReadStrobeMin);
    timing.program_pulse = FusePulseWidth'(FusePulseMin);
    timing.recovery      = FuseRecoveryWidth'(FuseRecoveryMin);
    host_write(host, REG_ALLOC_FUSE_TIMING, 32'(timing));
    check(alloc.write_timing(32'(timing)), "the model refuses the fuse timing");
    fuse_ctrl                  = '0;
    fuse_ctrl.program_on_grant = 1'b1;
    host_write(host, REG_ALLOC_FUSE_CTRL, 32'(fuse_ctrl));
    alloc.write_fuse_ctrl(32'(fuse_ctrl));

    setting       = '0;
    setting.quota = OwnedWidth'(Quota);
    setting.cap   = OwnedWidth'(Cap);
    for (int c = 0; c < Clusters; c++) begin
      host_write(host, REG_ALLOC_SETTING + 12'(4 * c), 32'(setting));
      alloc.write_setting(c, 32'(setting));
    end
    ctrl        = '0;
    ctrl.commit = 1'b1;
    host_write(host, REG_ALLOC_CTRL, 32'(ctrl));
    check(alloc.commit(), "the model rejects the settings");
    start = cycle;
    do host_read(host, REG_ALLOC_STATUS, value); while (value[6] && cycle - start < WaitCycles);
    check_alloc(host, "after the settings");
  endtask

  // Programming ends, then its operations and the fuse contents are compared
  task automatic wait_fuse(input host_e host);
    logic [31:0]     value;
    logic [31:0]     counts;
    longint unsigned start;
    alloc_fuse_op_t  expected[$];
    bit              same;
    start = cycle;
    do begin
      host_read(host, REG_ALLOC_STATUS, value);
      host_read(host, REG_ALLOC_COUNTS, counts);
      if (value[5] || counts[31:24] != 0) repeat (200) @(posedge clk);
    end while ((value[5] || counts[31:24] != 0) && cycle - start < WaitCycles);
    check(!value[5] && counts[31:24] == 0,
          $sformatf("fuse programming not done: ALLOC_STATUS %08h ALLOC_COUNTS %08h", value,
                    counts));

    alloc.program_all(image, expected);
    same = (expected.size() == u_fuse.ops.size());
    foreach (expected[i]) begin
      if (i >= u_fuse.ops.size()) break;
      if (expected[i].write != u_fuse.ops[i].write || expected[i].record != u_fuse.ops[i].record ||
          (expected[i].write && expected[i].bit_index != u_fuse.ops[i].bit_index)) begin
        same = 1'b0;
      end
    end
    check(same, $sformatf("fuse programming: %0d operations, the model expects %0d in its order",
                          u_fuse.ops.size(), expected.size()));
    for (int r = 0; r < FuseRecords; r++) begin
      check(u_fuse.contents(r) == image.read(r),
            $sformatf("fuse record %0d holds %08h, expected %08h", r, u_fuse.contents(r),
                      image.read(r)));
    end
    $display("fuse programming done by cycle %0d: %0d operations, %0d records programmed",
             cycle, u_fuse.ops.size(), alloc.programmed);
    u_fuse.clear_log();

    // Fuse-done interrupt, cleared by a write of one
    host_read(host, REG_IRQ_STATUS, value);
    check(value[IRQ_FUSE_DONE] && !value[IRQ_ALLOC_ERROR],
          $sformatf("IRQ_STATUS %08h, expected fuse done and no allocator error", value));
    host_write(host, REG_IRQ_STATUS, 32'(1) << IRQ_FUSE_DONE);
    host_read(host, REG_IRQ_STATUS, value);
    check(!value[IRQ_FUSE_DONE], $sformatf("IRQ_STATUS %08h after the clear", value));
  endtask

  // ==========================================================================
  // Clusters
  // ==========================================================================

  task automatic wait_chains(input host_e host);
    logic [31:0]     value;
    longint unsigned start;
    for (int c = 0; c < Clusters; c++) begin
      start = cycle;
      do begin
        host_read(host, REG_CL_STATUS + 12'(4 * c), value);
        if (!value[ClChainLoadedBit]) repeat (50) @(posedge clk);
      end while (!value[ClChainLoadedBit] && cycle - start < BootCycles);
      check(value[ClChainLoadedBit] === 1'b1,
            $sformatf("cluster %0d: chain not loaded after boot (CL_STATUS %08h)", c, value));
    end
    $display("every chain loaded by cycle %0d, %0d cycles after reset", cycle,
             cycle - reset_release_cycle);
  endtask

  // Cache registers and every wrapper of a cluster against the cache model
  task automatic check_cluster(input host_e host, input int unsigned cluster, input string where);
    logic [31:0] value;
    int unsigned loads;
    int unsigned wrong;
    expect_cluster_reg(host, cluster, lrc_reg(CREG_LRC_STATUS), lrc[cluster].quiet_status(),
                       {where, ": LRC_STATUS"});
    expect_cluster_reg(host, cluster, lrc_reg(CREG_LRC_LAST), lrc[cluster].last_word(),
                       {where, ": LRC_LAST"});
    expect_cluster_reg(host, cluster, lrc_reg(CREG_LRC_UNREPAIRED),
                       lrc[cluster].unrepaired[31:0], {where, ": LRC_UNREPAIRED0"});
    for (int i = 0; i < int'(lrc[cluster].entries_used()); i++) begin
      expect_cluster_reg(host, cluster, lrc_reg(CREG_LRC_ENTRY + 8'(4 * i)),
                         lrc[cluster].entry_word(i), $sformatf("%s: LRC_ENTRY[%0d]", where, i));
    end
    cluster_read(host, cluster, lrc_reg(CREG_LRC_CHAIN), value);
    loads = chain_loads[cluster] - loads_at_reset[cluster];
    check(value[15:0] == 16'(loads) && value[31:16] == 16'(chain_last_ones[cluster]),
          $sformatf("%s: cluster %0d LRC_CHAIN %08h, the wrappers saw %0d loads, %0d ones in the last",
                    where, cluster, value, loads, chain_last_ones[cluster]));
    wrong = 0;
    for (int s = 0; s < Srams; s++) begin
      if (repair_words[cluster][s] != lrc[cluster].chain_word(s)) wrong++;
    end
    check(wrong == 0, $sformatf("%s: cluster %0d: %0d wrapper repair registers differ from the cache model, SRAM %0d holds %010h, expected %010h",
                                where, cluster, wrong, TestSram,
                                repair_words[cluster][TestSram],
                                lrc[cluster].chain_word(TestSram)));
  endtask

  // MBIST run of the SRAM under test with everything that follows it
  // predicted: failing words, analysis, requests and the allocator's answers
  task automatic mbist_run(input host_e host, input status_e expected, input string where);
    march_program_t      none;
    march_result_t       result;
    mbist_run_fields_t   fields;
    bira_result_t        analysis;
    bira_verdict_e       verdict;
    string               reason;
    logic [3:0]          used;
    hw_path_packet       packet;
    logic [7:0]          seq_before;
    longint unsigned     start;

    foreach (none[i]) none[i] = '0;
    march.set_repair(lrc[TestCluster].chain_word(TestSram));
    march.configure(TestSram, RowBits, ColBits);
    march.run(MARCH_C_MINUS, none, result);
    check(result.status == expected, $sformatf("%s: the model predicts %s, the test plans %s",
                                               where, result.status.name(), expected.name()));

    used     = lrc[TestCluster].spare_used(TestSram);
    analysis = rules.predict(TestSram, result.fails, used);
    solver.clear(used);
    foreach (result.fails[i]) solver.add_word(result.fails[i]);
    verdict = solver.check(analysis, TestSram, reason);
    check(verdict inside {BIRA_NO_FAIL_OK, BIRA_REPAIRED},
          $sformatf("%s: predicted analysis judged %s by the solver: %s", where, verdict.name(),
                    reason));
    seq_before = lrc[TestCluster].seq;
    lrc[TestCluster].take_result(analysis);
    forever begin
      repair_t    value;
      logic [7:0] number;
      alloc_msg_t answer;
      if (!lrc[TestCluster].next_request(value, number)) break;
      void'(alloc.request(alloc.req_payload(TestCluster, number, value), 1, answer));
      if (answer.mtype == MSG_SPARE_GRANT) begin
        lrc[TestCluster].granted();
      end else begin
        spare_refuse_fields_t refusal;
        refusal = spare_refuse_fields_t'(answer.fields);
        lrc[TestCluster].refused(refusal.reason);
      end
    end
    while (lrc[TestCluster].reports.size() != 0) begin
      path.expect_report(TestCluster, lrc[TestCluster].reports.pop_front());
    end

    fields = hw_ref_path::mbist_fields(TestSram, RowBits, ColBits, MARCH_C_MINUS, 1);
    packet = path.mbist_run(TestCluster, new_tag(TestCluster), fields, result);
    start  = cycle;
    transact(host, packet);
    $display("%s: MBIST run over %s %s with %0d failing words, %0d requests, %0d cycles to its COMPL",
             where, host_name(host), result.status.name(), result.count,
             lrc[TestCluster].seq - seq_before, cycle - start);
  endtask

  // Every answer read, nothing reserved or queued, no report left
  task automatic check_quiet(input host_e host, input string where);
    logic [31:0] value;
    check(path.idle() && path.reports_open() == 0,
          $sformatf("%s: answers or reports missing: %s, %0d reports", where, path.open_text(),
                    path.reports_open()));
    expect_reg(host, REG_CQ_STATUS, '0, {where, ": CQ_STATUS"});
    host_read(host, REG_SCHED_STATUS, value);
    check(value == '0, $sformatf("%s: SCHED_STATUS %08h, expected nothing reserved or dropped",
                                 where, value));
  endtask

  // Fabric reset alone. The fuse macro and the cluster SRAMs and wrappers
  // keep their contents.
  task automatic fabric_reset();
    @(posedge clk);
    #0.4;
    rst_n = 1'b0;
    $display("fabric reset at cycle %0d", cycle);
    path.reset();
    alloc.reset();
    foreach (lrc[c]) lrc[c].reset();
    repeat (ResetCycles) @(posedge clk);
    foreach (loads_at_reset[c]) loads_at_reset[c] = chain_loads[c];
    u_fuse.clear_log();
    expect_boot();
    #(ClkPeriodNs / 2);
    rst_n = 1'b1;
    reset_release_cycle = cycle;
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin : watchdog
    #(WatchdogNs * 1.0);
    $error("watchdog: the test did not end within %0d ns", WatchdogNs);
    $fatal(1, "FAIL gate");
  end

  initial begin : test
    logic [31:0] idcode;

    models_init();

    // Reset from unknown register contents, with the outputs watched from
    // the fourth edge inside it
    u_jtag.trst_assert();
    repeat (WatchFromEdge) @(posedge clk);
    @(negedge clk);
    watch_controls = 1'b1;
    repeat (ResetCycles - WatchFromEdge) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    reset_release_cycle = cycle;
    u_jtag.trst_release();

    // IDCODE over JTAG
    u_jtag.read_idcode(idcode);
    check(idcode === JtagIdcode, $sformatf("IDCODE %08h, expected %08h", idcode, JtagIdcode));

    // Boot from blank fuses: every cache boots empty and loads its chain
    wait_alloc_boot();
    wait_chains(HOST_APB);
    foreach (lrc[c]) lrc[c].finish_boot();
    check_alloc(HOST_APB, "after the first boot");
    step_done("boot");

    // One stuck cell, found by MBIST and repaired through the mailbox, with
    // its record programmed as it is granted
    lock(HOST_APB, LOCK_OP_CLAIM);
    commit_settings(HOST_APB);
    @(negedge clk);
    march.add_defect(make_cell_defect(DEFECT_SA0, DefectRow, DefectCol, DefectBit));
    g_cluster[TestCluster].u_model.add_defect(TestSram, make_cell_defect(DEFECT_SA0, DefectRow,
                                                                          DefectCol, DefectBit));
    g_cluster[TestCluster].u_model.set_geometry(TestSram, RowBits, ColBits);
    g_cluster[TestCluster].u_model.set_latency(1);
    mbist_run(HOST_APB, STATUS_FAIL, "test");
    check(alloc.grants == 1, $sformatf("the model granted %0d records, the test plans 1",
                                       alloc.grants));
    wait_fuse(HOST_APB);
    check_alloc(HOST_APB, "after the repair");
    check_cluster(HOST_APB, TestCluster, "after the repair");
    step_done("repair");

    // The same SRAM passes with its repair and asks for nothing more
    mbist_run(HOST_APB, STATUS_OK, "rerun");
    check_cluster(HOST_APB, TestCluster, "after the rerun");
    check_quiet(HOST_APB, "after the rerun");
    step_done("rerun");

    // Reboot with the fuses kept: the record returns to its cache
    fabric_reset();
    wait_alloc_boot();
    wait_chains(HOST_APB);
    foreach (lrc[c]) lrc[c].finish_boot();
    check_alloc(HOST_APB, "after the reboot");
    lock(HOST_APB, LOCK_OP_CLAIM);
    for (int c = 0; c < Clusters; c++) check_cluster(HOST_APB, c, "after the reboot");
    lock(HOST_APB, LOCK_OP_RELEASE);
    step_done("reboot");

    // Rerun from JTAG with the settings back at zero: no request
    lock(HOST_JTAG, LOCK_OP_CLAIM);
    mbist_run(HOST_JTAG, STATUS_OK, "rerun after the reboot");
    lock(HOST_JTAG, LOCK_OP_RELEASE);
    lock(HOST_APB, LOCK_OP_CLAIM);
    check_cluster(HOST_APB, TestCluster, "after the rerun of the reboot");
    check_alloc(HOST_APB, "after the rerun of the reboot");
    check_quiet(HOST_APB, "at the end");

    // Models and hosts saw no protocol fault
    foreach (model_errors[c]) begin
      check(model_errors[c] == 0, $sformatf("cluster %0d model counted %0d bus or chain errors",
                                            c, model_errors[c]));
    end
    check(u_fuse.protocol_errors == 0 && u_fuse.timing_errors == 0,
          $sformatf("fuse macro: %0d protocol errors, %0d timing errors", u_fuse.protocol_errors,
                    u_fuse.timing_errors));
    check(u_jtag.protocol_errors == 0,
          $sformatf("JTAG host: %0d protocol errors", u_jtag.protocol_errors));
    check(unknown_cycles == 0,
          $sformatf("control outputs unknown in %0d of %0d cycles", unknown_cycles,
                    watched_cycles));

    $display("IDCODE %08h, %0d checks, controls known in all %0d cycles, end at cycle %0d (%0t)",
             idcode, checks, watched_cycles, cycle, $time);
    if (errors == 0) begin
      $display("PASS gate");
      $finish;
    end else begin
      $fatal(1, "FAIL gate: %0d errors", errors);
    end
  end

endmodule
