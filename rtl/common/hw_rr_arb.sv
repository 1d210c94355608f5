// ============================================================================
// hw_rr_arb.sv  Round-robin arbiter with one-hot grant
// ============================================================================

module hw_rr_arb #(
    parameter int unsigned Num = 4,
    parameter int unsigned IndexWidth = (Num > 1) ? $clog2(Num) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [       Num-1:0] req_i,
    // Rotate past winner
    input  logic                  advance_i,
    output logic [       Num-1:0] grant_o,
    output logic [IndexWidth-1:0] index_o,
    output logic                  valid_o
);

  `include "hw_assert.svh"

  // Priority mask
  logic [Num-1:0] mask_q, mask_d;
  logic [Num-1:0] masked_req;
  logic [Num-1:0] masked_grant, plain_grant;

  assign masked_req = req_i & mask_q;

  function automatic logic [Num-1:0] lowest_one(logic [Num-1:0] vector);
    return vector & (~vector + 1'b1);
  endfunction

  assign masked_grant = lowest_one(masked_req);
  assign plain_grant  = lowest_one(req_i);
  assign grant_o      = (masked_req != '0) ? masked_grant : plain_grant;
  assign valid_o      = (req_i != '0);

  always_comb begin
    index_o = '0;
    for (int unsigned i = 0; i < Num; i++) begin
      if (grant_o[i]) begin
        index_o = IndexWidth'(i);
      end
    end
  end

  // Mask above the winner
  always_comb begin
    mask_d = mask_q;
    if (advance_i && valid_o) begin
      mask_d = ~(grant_o | (grant_o - 1'b1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else begin
      mask_q <= mask_d;
    end
  end

  `HW_ASSERT(ArbOneHot_A, $onehot0(grant_o))
  `HW_ASSERT(ArbGrantsRequester_A, (grant_o & ~req_i) == '0)
  `HW_ASSERT(ArbWorkConserving_A, (req_i != '0) |-> (grant_o != '0))

endmodule
