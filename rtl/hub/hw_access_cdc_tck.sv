// ============================================================================
// hw_access_cdc_tck.sv  TCK side of the fabric access crossing
// ============================================================================

module hw_access_cdc_tck
  import hw_pkg::*;
  import hw_access_pkg::*;
(
    input  logic            tck_i,
    input  logic            trst_ni,
    input  logic            rst_ni,
    input  logic            test_mode_i,
    input  logic            launch_i,
    input  fabric_cmd_t     cmd_i,
    output fabric_capture_t capture_o,
    output logic            req_o,
    output host_req_t       req_data_o,
    input  logic            ack_i,
    input  host_rsp_t       ack_data_i
);

  `include "hw_assert.svh"

  logic fabric_rst_n;
  logic ack_sync;
  logic busy;
  logic accept;
  logic answer;

  // Start implied by launch
  logic unused_start;
  assign unused_start = cmd_i.start;

  logic req_q, req_d;
  host_req_t req_data_q, req_data_d;
  logic launched_q, launched_d;
  fabric_status_e status_q, status_d;
  logic [RegDataWidth-1:0] rdata_q, rdata_d;

  // ==========================================================================
  // Fabric reset and answer level in TCK
  // ==========================================================================

  hw_rst_sync u_rst_sync (
      .clk_i      (tck_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (fabric_rst_n)
  );

  hw_sync #(
      .Width(1)
  ) u_ack_sync (
      .clk_i (tck_i),
      .rst_ni(fabric_rst_n),
      .d_i   (ack_i),
      .q_o   (ack_sync)
  );

  // ==========================================================================
  // Request register
  // ==========================================================================

  // Wait for four-phase end
  assign busy   = req_q || ack_sync;
  assign accept = launch_i && !busy;
  assign answer = req_q && ack_sync;

  always_comb begin
    req_d      = req_q;
    req_data_d = req_data_q;
    if (accept) begin
      req_d            = 1'b1;
      req_data_d.write = cmd_i.write;
      req_data_d.addr  = {cmd_i.word_addr, 2'b00};
      req_data_d.wdata = cmd_i.wdata;
    end else if (answer) begin
      req_d = 1'b0;
    end
  end

  // Cleared by the handshake or a fabric reset, never by trst_ni.
  always_ff @(posedge tck_i or negedge fabric_rst_n) begin
    if (!fabric_rst_n) begin
      req_q      <= 1'b0;
      req_data_q <= '0;
    end else begin
      req_q      <= req_d;
      req_data_q <= req_data_d;
    end
  end

  assign req_o      = req_q;
  assign req_data_o = req_data_q;

  // ==========================================================================
  // Status seen by the TAP
  // ==========================================================================

  // launched_q marks the TAP's own access in flight. After trst_ni it is low,
  // so the answer to an access launched before the reset is discarded. A launch
  // while held in fabric reset sets launched_q with req_q still low, which
  // reads back ABORTED like an access cleared by that reset.
  always_comb begin
    launched_d = launched_q;
    status_d   = status_q;
    rdata_d    = rdata_q;
    if (launch_i) begin
      launched_d = !busy;
      status_d   = FABRIC_BUSY;
      rdata_d    = '0;
    end else if (launched_q && answer) begin
      launched_d = 1'b0;
      status_d   = ack_data_i.status;
      rdata_d    = ack_data_i.rdata;
    end else if (launched_q && !req_q) begin
      launched_d = 1'b0;
      status_d   = FABRIC_ABORTED;
    end
  end

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      launched_q <= 1'b0;
      status_q   <= FABRIC_OK;
      rdata_q    <= '0;
    end else begin
      launched_q <= launched_d;
      status_q   <= status_d;
      rdata_q    <= rdata_d;
    end
  end

  always_comb begin
    capture_o       = '0;
    capture_o.rdata = rdata_q;
    if (!launched_q) begin
      capture_o.status = status_q;
    end else if (req_q) begin
      capture_o.status = FABRIC_BUSY;
    end else begin
      capture_o.status = FABRIC_ABORTED;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Checked only while rst_ni is high as well. A two-state start with rst_ni
  // low from time zero has no falling edge, so the synchronizer keeps its
  // random start until the first TCK edge and fabric_rst_n can read high inside
  // reset.
  logic check_rst_n;
  assign check_rst_n = fabric_rst_n && rst_ni;

  `HW_ASSERT_CLK(CdcReqRiseAfterAckLow_A, $rose(req_q) |-> !$past(ack_sync), tck_i, check_rst_n)
  `HW_ASSERT_CLK(CdcReqFallAfterAck_A, $fell(req_q) |-> $past(ack_sync), tck_i, check_rst_n)
  `HW_ASSERT_CLK(CdcReqFieldsStable_A, req_q && $past(req_q) |-> $stable(req_data_q), tck_i,
                 check_rst_n)
  `HW_ASSERT_CLK(CdcAckRiseWithReq_A, $rose(ack_sync) |-> req_q, tck_i, check_rst_n)
  `HW_ASSERT_CLK(CdcAckFallWithoutReq_A, $fell(ack_sync) |-> !req_q, tck_i, check_rst_n)
  `HW_ASSERT_CLK(CdcLaunchNotWhileBusy_A, launch_i && busy |=> !$rose(req_q), tck_i, check_rst_n)

endmodule
