// ============================================================================
// hw_rst_sync.sv  Reset synchronizer, asynchronous assert
// ============================================================================

module hw_rst_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic test_mode_i,
    output logic rst_no
);

  `include "hw_assert.svh"

  logic [Stages-1:0] chain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q <= '0;
    end else begin
      chain_q <= {chain_q[Stages-2:0], 1'b1};
    end
  end

  // Scan test takes the reset straight from the pin, bypassing the synchronizer.
  assign rst_no = test_mode_i ? rst_ni : chain_q[Stages-1];

  `HW_ASSERT(RstSyncRelease_A, !test_mode_i && $rose(rst_no) |-> $past(chain_q[Stages-2]))

endmodule
