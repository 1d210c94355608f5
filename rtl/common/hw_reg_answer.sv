// ============================================================================
// hw_reg_answer.sv  Register window answer and write permission
// ============================================================================

module hw_reg_answer
  import hw_pkg::*;
#(
    parameter int unsigned DataWidth = 32
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     valid_i,
    input  logic                     write_i,
    input  host_e                    host_i,
    input  host_e                    lock_owner_i,
    // Address is mapped
    input  logic                     mapped_i,
    // Written value refused
    input  logic                     refused_i,
    // Addressed register value
    input  logic     [DataWidth-1:0] rdata_i,
    output logic                     owner_write_o,
    output reg_rsp_t                 reg_rsp_o
);

  `include "hw_assert.svh"

  logic     owner;
  reg_rsp_t rsp_d;
  reg_rsp_t rsp_q;

  // Writes need the lock. An unmapped address or a refused value is answered
  // with an error and changes nothing.
  assign owner         = (host_i == lock_owner_i);
  assign owner_write_o = valid_i && write_i && mapped_i && owner;

  always_comb begin
    rsp_d       = '0;
    rsp_d.error = valid_i && (!mapped_i || (write_i && (!owner || refused_i)));
    if (valid_i && !write_i && mapped_i) begin
      rsp_d.rdata = rdata_i;
    end
  end

  // Registered answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= rsp_d;
    end
  end

  assign reg_rsp_o = rsp_q;

  `HW_ASSERT(RegAnswerWriteOwner_A, owner_write_o |-> host_i == lock_owner_i)
  `HW_ASSERT_KNOWN(RegAnswerKnown_A, reg_rsp_o)

endmodule
