// ============================================================================
// hw_secded_enc.sv  SEC-DED encoder of a fuse record
// ============================================================================

module hw_secded_enc
  import hw_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic [RecordDataWidth-1:0] data_i,
    output logic [FuseRecordWidth-1:0] code_o
);

  `include "hw_assert.svh"

  logic [HammingChecks-1:0] check;

  for (genvar i = 0; i < HammingChecks; i++) begin : gen_check
    localparam logic [RecordDataWidth-1:0] Coverage = secded_coverage(i);
    assign check[i] = ^(data_i & Coverage);
  end

  // Overall parity bit
  assign code_o = {^{check, data_i}, check, data_i};

  `HW_ASSERT(SecdedEvenParity_A, !(^code_o))

endmodule
