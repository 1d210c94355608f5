// ============================================================================
// hw_access_cdc_clk.sv  Clock side of the fabric access crossing
// ============================================================================

module hw_access_cdc_clk
  import hw_pkg::*;
  import hw_access_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      req_i,
    input  host_req_t req_data_i,
    output logic      ack_o,
    output host_rsp_t ack_data_o,
    output logic      host_valid_o,
    input  logic      host_ready_i,
    output host_req_t host_req_o,
    input  logic      host_rsp_valid_i,
    input  host_rsp_t host_rsp_i
);

  `include "hw_assert.svh"

  typedef enum logic [1:0] {
    CDC_IDLE,
    CDC_ISSUE,
    CDC_WAIT,
    CDC_ACK
  } cdc_state_e;

  logic req_sync;

  cdc_state_e state_q, state_d;
  logic armed_q, armed_d;
  logic ack_q, ack_d;
  host_rsp_t ack_data_q, ack_data_d;
  host_req_t host_req_q, host_req_d;

  hw_sync #(
      .Width(1)
  ) u_req_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (req_i),
      .q_o   (req_sync)
  );

  // ==========================================================================
  // Handshake
  // ==========================================================================

  // A request seen high before it was first seen low after reset was raised
  // before the fabric reset. It is stale and is answered ABORTED.
  always_comb begin
    state_d    = state_q;
    armed_d    = armed_q || !req_sync;
    ack_d      = ack_q;
    ack_data_d = ack_data_q;
    host_req_d = host_req_q;
    unique case (state_q)
      CDC_IDLE: begin
        if (req_sync && !armed_q) begin
          state_d           = CDC_ACK;
          ack_d             = 1'b1;
          ack_data_d.status = FABRIC_ABORTED;
          ack_data_d.rdata  = '0;
        end else if (req_sync) begin
          state_d    = CDC_ISSUE;
          host_req_d = req_data_i;
        end
      end
      CDC_ISSUE, CDC_WAIT: begin
        if (host_ready_i) begin
          state_d = CDC_WAIT;
        end
        if (host_rsp_valid_i) begin
          state_d    = CDC_ACK;
          ack_d      = 1'b1;
          ack_data_d = host_rsp_i;
        end
      end
      CDC_ACK: begin
        if (!req_sync) begin
          state_d = CDC_IDLE;
          ack_d   = 1'b0;
        end
      end
      default: state_d = CDC_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= CDC_IDLE;
      armed_q    <= 1'b0;
      ack_q      <= 1'b0;
      host_req_q <= '0;
    end else begin
      state_q    <= state_d;
      armed_q    <= armed_d;
      ack_q      <= ack_d;
      host_req_q <= host_req_d;
    end
  end

  // The answer has no reset. The TCK side may be taking it when rst_ni falls,
  // and a cleared answer would read back as OK with zero data.
  always_ff @(posedge clk_i) begin
    ack_data_q <= ack_data_d;
  end

  assign ack_o        = ack_q;
  assign ack_data_o   = ack_data_q;
  assign host_valid_o = (state_q == CDC_ISSUE);
  assign host_req_o   = host_req_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT(CdcAckRiseWithReq_A, $rose(ack_q) |-> $past(req_sync))
  `HW_ASSERT(CdcAckFallAfterReqLow_A, $fell(ack_q) |-> !$past(req_sync))
  `HW_ASSERT(CdcReqHeldUntilAck_A, $fell(req_sync) |-> $past(ack_q))
  `HW_ASSERT(CdcAckDataStable_A, ack_q && $past(ack_q) |-> $stable(ack_data_q))
  `HW_ASSERT(CdcReqDataStable_A, state_q inside {CDC_ISSUE, CDC_WAIT} |-> $stable(req_data_i))
  `HW_ASSERT_HANDSHAKE(CdcHostHandshake_A, host_valid_o, host_ready_i, host_req_o)
  `HW_ASSERT(CdcRspOnlyWhenIssued_A, host_rsp_valid_i |-> state_q inside {CDC_ISSUE, CDC_WAIT})

endmodule
