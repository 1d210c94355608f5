// ============================================================================
// hw_ni_sink.sv  Whole-packet delivery or sinking under fence
// ============================================================================

module hw_ni_sink (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              fenced_i,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  hw_pkg::pkt_flit_t in_flit_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output hw_pkg::pkt_flit_t out_flit_o,
    // Sunk packet tail left
    output logic              sunk_o
);

  `include "hw_assert.svh"

  logic mid_q;
  logic sink_q;
  logic offered_q;
  logic sinking;
  logic take;

  // The choice is made at the head and kept to the tail. A head already offered
  // to the client stays offered, so the handshake is never withdrawn.
  assign sinking     = mid_q ? sink_q : (fenced_i && !offered_q);
  assign out_valid_o = in_valid_i && !sinking;
  assign out_flit_o  = in_flit_i;
  assign in_ready_o  = sinking || out_ready_i;
  assign take        = in_valid_i && in_ready_o;
  assign sunk_o      = take && sinking && in_flit_i.tail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_q     <= 1'b0;
      sink_q    <= 1'b0;
      offered_q <= 1'b0;
    end else begin
      offered_q <= out_valid_o && !out_ready_i;
      if (take) begin
        mid_q <= !in_flit_i.tail;
        if (!mid_q) begin
          sink_q <= sinking;
        end
      end
    end
  end

  `HW_ASSERT(SinkFraming_A, take |-> (in_flit_i.head == !mid_q))
  `HW_ASSERT(SinkFreshHead_A, fenced_i && in_valid_i && !mid_q && !offered_q |-> !out_valid_o)
  `HW_ASSERT(SinkWholeSunk_A, mid_q && sink_q |-> sinking && !out_valid_o)
  `HW_ASSERT(SinkWholeDelivered_A, mid_q && !sink_q |-> !sinking)
  `HW_ASSERT(SinkCreditAtTail_A, sunk_o |-> (mid_q ? sink_q : in_flit_i.head))
  `HW_ASSERT_HANDSHAKE(SinkOutHandshake_A, out_valid_o, out_ready_i, out_flit_o)

endmodule
