// ============================================================================
// hw_access_tck_check_fv.sv  TCK-side crossing assertions in immediate form
// ============================================================================

module hw_access_tck_check_fv
  import hw_access_pkg::*;
#(
    parameter bit Fields   = 1'b1,
    parameter bit CoverCut = 1'b0
) (
    input logic      tck_i,
    input logic      first_i,
    input logic      check_rst_ni,
    input logic      req_i,
    input logic      ack_i,
    input logic      mark_i,
    input host_req_t req_data_i,
    input logic      accept_i,
    input host_req_t cmd_fields_i,
    input logic      abort_seen_i,
    input logic      launch_busy_i,
    input logic      fields_valid_i
);

`ifdef FORMAL
  // ==========================================================================
  // Sampled values
  // ==========================================================================

  // Each _s register holds a value as sampled at the last TCK edge, which is
  // the value in the step before it, and each _p register the value sampled
  // at the edge before. The check reset is taken at the edge itself, as a
  // disable condition is.
  logic            f_edge;
  logic      [1:0] f_edges_q;
  logic            f_check_e_q;
  logic            f_req_s_q;
  logic            f_req_p_q;
  logic            f_ack_s_q;
  logic            f_ack_p_q;
  logic            f_mark_s_q;
  logic            f_mark_p_q;
  host_req_t       f_data_s_q;
  host_req_t       f_data_p_q;
  logic            f_accept_s_q;
  host_req_t       f_fields_s_q;
  logic            f_seen_s_q;
  logic            f_busy_launch_s_q;
  logic            f_busy_launch_p_q;
  logic            f_fields_valid_s_q;

`ifdef FORMAL_MULTICLOCK
  assign f_edge = tck_i;
`else
  assign f_edge = 1'b1;
`endif

  always_ff @(posedge tck_i) begin
    f_edges_q          <= first_i ? 2'd1 : ((f_edges_q == 2'd3) ? 2'd3 : f_edges_q + 2'd1);
    f_req_s_q          <= req_i;
    f_req_p_q          <= f_req_s_q;
    f_ack_s_q          <= ack_i;
    f_ack_p_q          <= f_ack_s_q;
    f_mark_s_q         <= mark_i;
    f_mark_p_q         <= f_mark_s_q;
    f_data_s_q         <= req_data_i;
    f_data_p_q         <= f_data_s_q;
    f_accept_s_q       <= accept_i;
    f_fields_s_q       <= cmd_fields_i;
    f_seen_s_q         <= abort_seen_i;
    f_busy_launch_s_q  <= launch_busy_i;
    f_busy_launch_p_q  <= f_busy_launch_s_q;
    f_fields_valid_s_q <= fields_valid_i;
  end

  // Check reset at the last edge, for properties that span two edges. With
  // one proof step for each TCK cycle that is the step before.
`ifdef FORMAL_MULTICLOCK
  always_ff @(negedge tck_i) begin
    f_check_e_q <= check_rst_ni;
  end
`else
  always_ff @(posedge tck_i) begin
    f_check_e_q <= check_rst_ni;
  end
`endif

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic f_check;
  logic f_req_rose;
  logic f_req_fell;
  logic f_ack_rose;
  logic f_ack_fell;
  logic f_mark_rose;

  assign f_check     = f_edge && !first_i && (f_edges_q >= 2'd2) && check_rst_ni;
  assign f_req_rose  = f_req_s_q && !f_req_p_q;
  assign f_req_fell  = !f_req_s_q && f_req_p_q;
  assign f_ack_rose  = f_ack_s_q && !f_ack_p_q;
  assign f_ack_fell  = !f_ack_s_q && f_ack_p_q;
  assign f_mark_rose = f_mark_s_q && !f_mark_p_q;

  always_comb begin
    if (f_check) begin
      // CdcReqRiseAfterAckLow_A
      if (f_req_rose) begin
        assert (!f_ack_p_q);
      end

      // CdcReqFallAfterAck_A
      if (f_req_fell) begin
        assert (f_ack_p_q || f_mark_rose);
      end

      // CdcMarkHoldsReqLow_A
      if (f_mark_s_q) begin
        assert (!f_req_s_q);
      end

      // CdcAckRiseWithReq_A
      if (f_ack_rose) begin
        assert (f_req_s_q);
      end

      // CdcAckFallWithoutReq_A
      if (f_ack_fell) begin
        assert (!f_req_s_q);
      end

      // CdcReqNotAborted_A
      if (f_req_s_q) begin
        assert (!f_seen_s_q);
      end

      // CdcLaunchNotWhileBusy_A, checked even across a reset between the edges
      if (f_check_e_q && f_busy_launch_p_q) begin
        assert (!f_req_rose);
      end
    end
  end

  // The field rules rest on the TAP loading the command one edge ahead of the
  // launch, so only a harness that drives the TAP checks them.
  if (Fields) begin : g_fields
    always_comb begin
      if (f_check) begin
        // CdcReqFieldsStable_A and CdcReqFieldsBeforeRise_A
        if (f_req_s_q) begin
          assert (f_data_s_q == f_data_p_q);
        end

        // CdcLaunchFieldsLoaded_A
        if (f_accept_s_q && f_fields_valid_s_q) begin
          assert (f_data_s_q == f_fields_s_q);
        end
      end
    end
  end

  // A request cut by a reset pulse that holds no TCK edge
  if (CoverCut) begin : g_cover_cut
    always_comb begin
      if (f_check) begin
        cover (f_req_fell && !f_ack_p_q);
      end
    end
  end
`endif

endmodule
