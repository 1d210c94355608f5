// ============================================================================
// hw_credit_cnt.sv  Credit counter for one downstream buffer
// ============================================================================

module hw_credit_cnt #(
    parameter int unsigned Credits = 4,
    parameter int unsigned CountWidth = $clog2(Credits + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Flit sent downstream
    input  logic                  take_i,
    // Credit returned from downstream
    input  logic                  give_i,
    output logic                  available_o,
    output logic                  full_o,
    output logic [CountWidth-1:0] count_o
);

  `include "hw_assert.svh"

  logic [CountWidth-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= CountWidth'(Credits);
    end else if (take_i != give_i) begin
      count_q <= take_i ? count_q - 1'b1 : count_q + 1'b1;
    end
  end

  // Same-cycle credit bypass
  assign available_o = (count_q != '0) || give_i;
  assign full_o      = (count_q == CountWidth'(Credits));
  assign count_o     = count_q;

  `HW_ASSERT(CreditNoUnderflow_A, take_i |-> available_o)
  `HW_ASSERT(CreditNoOverflow_A, give_i |-> !full_o || take_i)
  `HW_ASSERT(CreditInRange_A, count_q <= CountWidth'(Credits))

endmodule
