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
    input  logic            load_i,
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
  logic fabric_reset_level;
  logic fabric_reset_seen;
  logic ack_sync;
  logic busy;
  logic accept;
  logic answer;
  host_req_t cmd_fields;

  // Start implied by launch
  logic unused_start;
  assign unused_start = cmd_i.start;

  logic reset_mark_q;
  logic [1:0] reset_fresh_q;
  logic req_q, req_d;
  host_req_t req_data_q, req_data_d;
  logic launched_q, launched_d;
  logic answered_q, answered_d;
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

  // In test mode the fabric reset comes straight from rst_ni and can fall and
  // rise between two TCK edges. The mark holds such a pulse until the status
  // side has seen it, and blocks the request meanwhile. The abort level seen
  // in the first two edges after a reset may still be that of an earlier one,
  // so the mark stays for at least those two. In functional mode it clears on
  // the first edge after the release, which the synchronized reset covers.
  always_ff @(posedge tck_i or negedge fabric_rst_n) begin
    if (!fabric_rst_n) begin
      reset_fresh_q <= 2'b11;
      reset_mark_q  <= 1'b1;
    end else begin
      reset_fresh_q <= {reset_fresh_q[0], 1'b0};
      reset_mark_q  <= test_mode_i && reset_mark_q && (reset_fresh_q[1] || !fabric_reset_seen);
    end
  end

  assign fabric_reset_level = !fabric_rst_n || (test_mode_i && reset_mark_q);

  // Fabric reset level for the status
  hw_sync #(
      .Width(1)
  ) u_abort_sync (
      .clk_i (tck_i),
      .rst_ni(trst_ni),
      .d_i   (fabric_reset_level),
      .q_o   (fabric_reset_seen)
  );

  // ==========================================================================
  // Request register
  // ==========================================================================

  // Wait for four-phase end
  assign busy = req_q || ack_sync;
  assign accept = launch_i && !busy && !fabric_reset_seen && !reset_mark_q;
  assign answer = req_q && ack_sync;

  assign cmd_fields = '{write: cmd_i.write, addr: {cmd_i.word_addr, 2'b00}, wdata: cmd_i.wdata};

  // The fields are loaded one edge ahead of the launch, so no edge that can
  // raise the request also loads them. trst_ni clearing the command at the
  // launch edge then leaves the request level as the only flop to decide.
  always_comb begin
    req_d      = req_q;
    req_data_d = req_data_q;
    if (load_i && !req_q) begin
      req_data_d = cmd_fields;
    end
    if (accept) begin
      req_d = 1'b1;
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

  // launched_q marks the TAP's own access in flight, so trst_ni discards the
  // answer to an access launched before it. req_q and ack_sync fall with the
  // fabric reset at any point of the TCK period. Only launched_q and
  // answered_q sample them, one flop for each decision, and the abort is taken
  // from u_abort_sync.
  always_comb begin
    launched_d = launched_q;
    answered_d = launched_q && answer;
    status_d   = status_q;
    rdata_d    = rdata_q;
    if (launch_i) begin
      launched_d = !busy && !fabric_reset_seen;
      answered_d = 1'b0;
      status_d   = fabric_reset_seen ? FABRIC_ABORTED : FABRIC_BUSY;
      rdata_d    = '0;
    end else if (launched_q && fabric_reset_seen) begin
      launched_d = 1'b0;
      answered_d = 1'b0;
      status_d   = FABRIC_ABORTED;
    end else if (launched_q && answered_q) begin
      launched_d = 1'b0;
      answered_d = 1'b0;
      status_d   = ack_data_i.status;
      rdata_d    = ack_data_i.rdata;
    end
  end

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      launched_q <= 1'b0;
      answered_q <= 1'b0;
      status_q   <= FABRIC_OK;
      rdata_q    <= '0;
    end else begin
      launched_q <= launched_d;
      answered_q <= answered_d;
      status_q   <= status_d;
      rdata_q    <= rdata_d;
    end
  end

  always_comb begin
    capture_o        = '0;
    capture_o.status = launched_q ? FABRIC_BUSY : status_q;
    capture_o.rdata  = rdata_q;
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

  logic take_answer;
  assign take_answer = launched_q && answered_q && !fabric_reset_seen && !launch_i;

  // In test mode a fabric reset can fall and rise between two TCK edges, so
  // the next edge compares with values from before it. A request cleared by
  // such a pulse falls without its answer exactly where the mark rises, and
  // the mark holds the request low after that.
  `HW_ASSERT_CLK(CdcReqRiseAfterAckLow_A, $rose(req_q) |-> !$past(ack_sync), tck_i, check_rst_n)
  `HW_ASSERT_CLK(CdcReqFallAfterAck_A, $fell(req_q) |-> $past(ack_sync) || $rose(reset_mark_q),
                 tck_i, check_rst_n)
  `HW_ASSERT_CLK(CdcMarkHoldsReqLow_A, reset_mark_q |-> !req_q, tck_i, check_rst_n)
  `HW_ASSERT_CLK(CdcReqFieldsStable_A, req_q && $past(req_q) |-> $stable(req_data_q), tck_i,
                 check_rst_n)
  `HW_ASSERT_CLK(CdcReqFieldsBeforeRise_A, $rose(req_q) |-> $stable(req_data_q), tck_i, check_rst_n)
  `HW_ASSERT_CLK(CdcLaunchFieldsLoaded_A, accept |-> req_data_q == cmd_fields, tck_i, check_rst_n)
  `HW_ASSERT_CLK(CdcAckRiseWithReq_A, $rose(ack_sync) |-> req_q, tck_i, check_rst_n)
  `HW_ASSERT_CLK(CdcAckFallWithoutReq_A, $fell(ack_sync) |-> !req_q, tck_i, check_rst_n)
  `HW_ASSERT_CLK(CdcLaunchNotWhileBusy_A, launch_i && busy |=> !$rose(req_q), tck_i, check_rst_n)
  `HW_ASSERT_CLK(CdcReqNotAborted_A, req_q |-> !fabric_reset_seen, tck_i, check_rst_n)

  // Status of the TAP, checked through the fabric reset
  `HW_ASSERT_CLK(
      CdcAbortReadsAborted_A,
      launched_q && fabric_reset_seen && !launch_i |=> capture_o.status == FABRIC_ABORTED, tck_i,
      trst_ni)
  `HW_ASSERT_CLK(CdcLaunchInResetAborted_A,
                 launch_i && fabric_reset_seen |=> capture_o.status == FABRIC_ABORTED && !req_q,
                 tck_i, trst_ni)
  `HW_ASSERT_CLK(CdcResultHeld_A, !launched_q && !launch_i |=> $stable(capture_o), tck_i, trst_ni)
  `HW_ASSERT_CLK(CdcAnswerStatus_A, take_answer |=> status_q == $past(ack_data_i.status), tck_i,
                 trst_ni)
  `HW_ASSERT_CLK(CdcAnswerData_A, take_answer |=> rdata_q == $past(ack_data_i.rdata), tck_i,
                 trst_ni)

endmodule
