// ============================================================================
// hw_access.sv  Host access unit, TAP and APB
// ============================================================================

module hw_access
  import hw_pkg::*;
  import hw_access_pkg::*;
#(
    parameter int unsigned MeshX = 2,
    parameter int unsigned MeshY = 2,
    parameter int unsigned Srams = 16,
    parameter int unsigned FuseRecords = 32
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       test_mode_i,
    input  logic                                       tck_i,
    input  logic                                       trst_ni,
    input  logic                                       tms_i,
    input  logic                                       tdi_i,
    output logic                                       tdo_o,
    output logic                                       tdo_oe_o,
    input  logic                                       psel_i,
    input  logic                                       penable_i,
    input  logic                                       pwrite_i,
    input  logic             [                   11:0] paddr_i,
    input  logic             [                   31:0] pwdata_i,
    input  logic             [                    3:0] pstrb_i,
    input  logic             [                    2:0] pprot_i,
    output logic             [                   31:0] prdata_o,
    output logic                                       pready_o,
    output logic                                       pslverr_o,
    output hw_pkg::reg_req_t [                    3:0] unit_req_o,
    input  hw_pkg::reg_rsp_t [                    3:0] unit_rsp_i,
    output hw_pkg::host_e                              lock_owner_o,
    input  logic             [hw_reg_pkg::NumIrqs-1:0] irq_event_i,
    output logic                                       irq_o
);

  `include "hw_assert.svh"

  // TAP to crossing
  logic tap_load;
  logic tap_launch;
  fabric_cmd_t tap_cmd;
  fabric_capture_t tap_capture;

  // Crossing handshake
  logic cdc_req;
  host_req_t cdc_req_data;
  logic cdc_ack;
  host_rsp_t cdc_ack_data;

  // Hosts to register file
  logic apb_valid;
  logic apb_ready;
  host_req_t apb_req;
  logic apb_rsp_valid;
  host_rsp_t apb_rsp;
  logic jtag_valid;
  logic jtag_ready;
  host_req_t jtag_req;
  logic jtag_rsp_valid;
  host_rsp_t jtag_rsp;

  // Unused APB protection
  logic unused_pprot;
  assign unused_pprot = ^pprot_i;

  // ==========================================================================
  // TCK domain
  // ==========================================================================

  hw_access_tap u_tap (
      .tck_i    (tck_i),
      .trst_ni  (trst_ni),
      .tms_i    (tms_i),
      .tdi_i    (tdi_i),
      .tdo_o    (tdo_o),
      .tdo_oe_o (tdo_oe_o),
      .load_o   (tap_load),
      .launch_o (tap_launch),
      .cmd_o    (tap_cmd),
      .capture_i(tap_capture)
  );

  hw_access_cdc_tck u_cdc_tck (
      .tck_i      (tck_i),
      .trst_ni    (trst_ni),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .load_i     (tap_load),
      .launch_i   (tap_launch),
      .cmd_i      (tap_cmd),
      .capture_o  (tap_capture),
      .req_o      (cdc_req),
      .req_data_o (cdc_req_data),
      .ack_i      (cdc_ack),
      .ack_data_i (cdc_ack_data)
  );

  // ==========================================================================
  // Clock domain
  // ==========================================================================

  hw_access_cdc_clk u_cdc_clk (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_i           (cdc_req),
      .req_data_i      (cdc_req_data),
      .ack_o           (cdc_ack),
      .ack_data_o      (cdc_ack_data),
      .host_valid_o    (jtag_valid),
      .host_ready_i    (jtag_ready),
      .host_req_o      (jtag_req),
      .host_rsp_valid_i(jtag_rsp_valid),
      .host_rsp_i      (jtag_rsp)
  );

  hw_access_apb u_apb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .host_valid_o    (apb_valid),
      .host_ready_i    (apb_ready),
      .host_req_o      (apb_req),
      .host_rsp_valid_i(apb_rsp_valid),
      .host_rsp_i      (apb_rsp)
  );

  hw_access_regs #(
      .MeshX      (MeshX),
      .MeshY      (MeshY),
      .Srams      (Srams),
      .FuseRecords(FuseRecords)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .apb_valid_i     (apb_valid),
      .apb_ready_o     (apb_ready),
      .apb_req_i       (apb_req),
      .apb_rsp_valid_o (apb_rsp_valid),
      .apb_rsp_o       (apb_rsp),
      .jtag_valid_i    (jtag_valid),
      .jtag_ready_o    (jtag_ready),
      .jtag_req_i      (jtag_req),
      .jtag_rsp_valid_o(jtag_rsp_valid),
      .jtag_rsp_o      (jtag_rsp),
      .unit_req_o      (unit_req_o),
      .unit_rsp_i      (unit_rsp_i),
      .lock_owner_o    (lock_owner_o),
      .irq_event_i     (irq_event_i),
      .irq_o           (irq_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Checked from the second cycle of reset, because a two-state start may miss
  // the falling edge of rst_ni and reset the flops only at the first edge.
  `HW_ASSERT_CLK(AccessNoReadyInReset_A, !rst_ni [* 2] |-> !pready_o, clk_i, 1'b1)
  `HW_ASSERT_KNOWN(AccessOwnerKnown_A, lock_owner_o)
  `HW_ASSERT_KNOWN(AccessIrqKnown_A, irq_o)

endmodule
