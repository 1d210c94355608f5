// ============================================================================
// tb_gate.sv  Small build from unknown state: reset, IDCODE and boot
// ============================================================================

`timescale 1ns / 1ps

module tb_gate;
  import hw_pkg::*;
  import hw_reg_pkg::*;
  import hw_ref_pkg::*;

  localparam int unsigned Clusters    = SmallMeshDim * SmallMeshDim;
  localparam int unsigned Srams       = SmallSrams;
  localparam int unsigned FuseRecords = SmallRecords;

  localparam real         ClkPeriodNs  = 2.78;
  localparam int unsigned ResetCycles  = 16;
  localparam int unsigned KnownCycles  = 200;
  localparam int unsigned BootCycles   = 200_000;
  localparam int unsigned WatchdogNs   = 2_000_000;

  // CL_STATUS bit of the cluster's loaded repair chain
  localparam int unsigned ClChainLoadedBit = 12;

  // ==========================================================================
  // Clock, reset and pins
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(ClkPeriodNs / 2) clk = ~clk;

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

  // Blank fuses boot every cache empty
  hw_fuse_model #(
      .Records(FuseRecords)
  ) u_fuse (
      .clk_i      (model_clk),
      .host_rst_ni(rst_n),
      .fuse_req_i (fuse_req),
      .fuse_rsp_o (fuse_rsp)
  );

  for (genvar c = 0; c < Clusters; c++) begin : g_cluster
    repair_word_t repair_words[Srams];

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
        .repair_active_o(repair_words)
    );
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

  task automatic check(input logic condition, input string text);
    if (!condition) begin
      errors++;
      $error("%s", text);
    end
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
    logic        [31:0] idcode;
    logic        [31:0] rdata;
    logic               error;
    int unsigned        waited;

    // Reset from unknown register contents
    u_jtag.trst_assert();
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    check(controls_known(), "a control output is unknown inside reset");
    rst_n = 1'b1;
    u_jtag.trst_release();

    for (int cycle = 0; cycle < KnownCycles; cycle++) begin
      @(negedge clk);
      if (!controls_known()) begin
        check(1'b0, $sformatf("a control output is unknown %0d cycles after reset", cycle));
        break;
      end
    end

    // IDCODE over JTAG
    u_jtag.read_idcode(idcode);
    check(idcode === JtagIdcode,
          $sformatf("IDCODE %08h, expected %08h", idcode, JtagIdcode));

    // Boot read of the blank fuses, distribution through the mesh and the
    // first chain load of every cluster
    waited = 0;
    do begin
      u_apb.read(REG_ALLOC_STATUS, rdata, error);
      waited += 50;
      repeat (50) @(posedge clk);
    end while (!rdata[0] && waited < BootCycles);
    check(rdata[0] === 1'b1, "boot not done");
    $display("boot done within %0d cycles of the first poll", waited);

    for (int c = 0; c < Clusters; c++) begin
      waited = 0;
      do begin
        u_apb.read(REG_CL_STATUS + 12'(4 * c), rdata, error);
        waited += 50;
        repeat (50) @(posedge clk);
      end while (!rdata[ClChainLoadedBit] && waited < BootCycles);
      check(!error && rdata[ClChainLoadedBit] === 1'b1,
            $sformatf("cluster %0d: chain not loaded after boot (CL_STATUS %08h)", c, rdata));
    end

    check(controls_known(), "a control output is unknown at the end");
    $display("IDCODE %08h, every chain loaded, end at %0t", idcode, $time);
    if (errors == 0) begin
      $display("PASS gate");
      $finish;
    end
    $fatal(1, "FAIL gate: %0d errors", errors);
  end

endmodule
