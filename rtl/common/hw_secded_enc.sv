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

  localparam int unsigned HammingChecks = RecordCheckWidth - 1;

  // Position of data bit j in the 31-bit Hamming word: the numbers from 3
  // up that are not powers of two
  function automatic logic [HammingChecks-1:0] position(int unsigned j);
    int unsigned seen;
    seen = 0;
    for (int unsigned pos = 3; pos < (1 << HammingChecks); pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        if (seen == j) begin
          return HammingChecks'(pos);
        end
        seen++;
      end
    end
    return '0;
  endfunction

  // Data bits covered by check bit i
  function automatic logic [RecordDataWidth-1:0] coverage(logic [$clog2(HammingChecks)-1:0] i);
    logic [RecordDataWidth-1:0] mask;
    mask = '0;
    for (int unsigned j = 0; j < RecordDataWidth; j++) begin
      mask[j] = position(j) [i];
    end
    return mask;
  endfunction

  logic [HammingChecks-1:0] check;

  for (genvar i = 0; i < HammingChecks; i++) begin : gen_check
    localparam logic [RecordDataWidth-1:0] Coverage = coverage(i);
    assign check[i] = ^(data_i & Coverage);
  end

  // Bit 31 makes the parity of the whole record even
  assign code_o = {^{check, data_i}, check, data_i};

  `HW_ASSERT(SecdedEvenParity_A, !(^code_o))

endmodule
