// ============================================================================
// tb_openocd.sv  TAP of hw_top driven over remote_bitbang
// ============================================================================

`timescale 1ns / 1ps

module tb_openocd
  import hw_pkg::*;
#(
    parameter int unsigned MeshX       = 2,
    parameter int unsigned MeshY       = 2,
    parameter int unsigned Srams       = 16,
    parameter int unsigned FuseRecords = 32
);

  localparam int unsigned Clusters = MeshX * MeshY;

  import "DPI-C" function int hw_bitbang_open(input int port);
  import "DPI-C" function int hw_bitbang_step(
    input  int tdo,
    output int tck,
    output int tms,
    output int tdi,
    output int trst_n,
    output int srst_n
  );

  logic                       clk;
  logic                       rst_n;
  logic                       tck;
  logic                       trst_n;
  logic                       tms;
  logic                       tdi;
  logic                       tdo;
  logic                       tdo_oe;
  logic        [        31:0] prdata;
  logic                       pready;
  logic                       pslverr;
  axi_req_t                   axi_req;
  logic                       irq;
  fuse_req_t                  fuse_req;
  scan_req_t   [Clusters-1:0] scan_req;
  sram_req_t   [Clusters-1:0] sram_req;
  repair_req_t [Clusters-1:0] repair_req;

  initial begin
    clk = 1'b0;
    forever #1.39 clk = ~clk;
  end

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
      .psel_i       (1'b0),
      .penable_i    (1'b0),
      .pwrite_i     (1'b0),
      .paddr_i      ('0),
      .pwdata_i     ('0),
      .pstrb_i      ('0),
      .pprot_i      ('0),
      .prdata_o     (prdata),
      .pready_o     (pready),
      .pslverr_o    (pslverr),
      .axi_req_o    (axi_req),
      .axi_rsp_i    ('0),
      .irq_o        (irq),
      .fuse_req_o   (fuse_req),
      .fuse_rsp_i   ('0),
      .pwr_ok_i     ('1),
      .scan_req_o   (scan_req),
      .scan_rsp_i   ('0),
      .sram_req_o   (sram_req),
      .sram_rdata_i ('0),
      .repair_req_o (repair_req),
      .repair_data_i('0)
  );

  // ==========================================================================
  // Pins from the client
  // ==========================================================================

  // Each pin change lasts 10 ns, so TCK never runs above 50 MHz
  initial begin
    int              port;
    int              next_tck;
    int              next_tms;
    int              next_tdi;
    int              next_trst_n;
    int              next_srst_n;
    longint unsigned steps;

    tck    = 1'b0;
    tms    = 1'b1;
    tdi    = 1'b0;
    trst_n = 1'b0;
    rst_n  = 1'b0;
    #50;
    trst_n = 1'b1;
    rst_n  = 1'b1;
    #50;

    if (!$value$plusargs("PORT=%d", port)) port = 44_853;
    if (hw_bitbang_open(port) != 0) begin
      $display("FAIL tb_openocd: no remote_bitbang client");
      $fatal(1, "no client");
    end

    steps = 0;
    while (hw_bitbang_step(
        int'(tdo), next_tck, next_tms, next_tdi, next_trst_n, next_srst_n
    ) > 0) begin
      tck    = next_tck[0];
      tms    = next_tms[0];
      tdi    = next_tdi[0];
      trst_n = next_trst_n[0];
      rst_n  = next_srst_n[0];
      steps++;
      #10;
    end
    $display("tb_openocd: session ended after %0d pin changes", steps);
    $finish;
  end

endmodule
