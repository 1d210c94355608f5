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

  always_ff @(posedge tck_i) begin
    f_req_q      <= req_i;
    f_ack_q      <= ack_i;
    f_ack_data_q <= ack_data_i;
  end

  always_comb begin
    if (!rst_ni || first_i) begin
      assume (!ack_i);
    end
    if (!first_i) begin
      if (ack_i && !f_ack_q) begin
        assume (f_req_q);
      end
      if (!ack_i && f_ack_q && rst_ni) begin
        assume (!f_req_q);
      end
      if (ack_data_i != f_ack_data_q) begin
        assume (ack_i && !f_ack_q);
      end
    end
  end

  assign req_q_o = f_req_q;
  assign ack_q_o = f_ack_q;

endmodule
