// ============================================================================
// hw_access_ack_fv.sv  Clock-side answer handshake seen from TCK
// ============================================================================

module hw_access_ack_fv
  import hw_access_pkg::*;
(
    input  logic      tck_i,
    input  logic      rst_ni,
    input  logic      first_i,
    input  logic      req_i,
    input  logic      ack_i,
    input  host_rsp_t ack_data_i,
    output logic      req_q_o,
    output logic      ack_q_o
);

  // The answer level rises only for a request seen high and falls only after
  // the request fell, or at once in fabric reset. The answer changes only as
  // its level rises.
  logic      f_req_q;
  logic      f_ack_q;
  host_rsp_t f_ack_data_q;

  // The clock side shares rst_ni, so a reset pulse between two TCK edges
  // also clears its view of both levels.
  always_ff @(posedge tck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_req_q <= 1'b0;
      f_ack_q <= 1'b0;
    end else begin
      f_req_q <= req_i;
      f_ack_q <= ack_i;
    end
  end

  always_ff @(posedge tck_i) begin
    f_ack_data_q <= ack_data_i;
  end

  // With proof steps finer than TCK the rules compare with the last edge of
  // either polarity, so no level changes twice unseen between two edges.
  logic      f_last_req;
  logic      f_last_ack;
  host_rsp_t f_last_ack_data;

`ifdef FORMAL_MULTICLOCK
  logic      f_fall_req_q;
  logic      f_fall_ack_q;
  host_rsp_t f_fall_ack_data_q;

  always_ff @(negedge tck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_fall_req_q <= 1'b0;
      f_fall_ack_q <= 1'b0;
    end else begin
      f_fall_req_q <= req_i;
      f_fall_ack_q <= ack_i;
    end
  end

  always_ff @(negedge tck_i) begin
    f_fall_ack_data_q <= ack_data_i;
  end

  assign f_last_req      = tck_i ? f_req_q : f_fall_req_q;
  assign f_last_ack      = tck_i ? f_ack_q : f_fall_ack_q;
  assign f_last_ack_data = tck_i ? f_ack_data_q : f_fall_ack_data_q;
`else
  assign f_last_req      = f_req_q;
  assign f_last_ack      = f_ack_q;
  assign f_last_ack_data = f_ack_data_q;
`endif

  always_comb begin
    if (!rst_ni || first_i) begin
      assume (!ack_i);
    end
    if (!first_i) begin
      if (ack_i && !f_last_ack) begin
        assume (f_last_req);
      end
      if (!ack_i && f_last_ack && rst_ni) begin
        assume (!f_last_req);
      end
      if (ack_data_i != f_last_ack_data) begin
        assume (ack_i && !f_last_ack);
      end
    end
  end

  assign req_q_o = f_req_q;
  assign ack_q_o = f_ack_q;

endmodule
