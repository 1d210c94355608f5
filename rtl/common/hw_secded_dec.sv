// ============================================================================
// hw_secded_dec.sv  SEC-DED decoder of a fuse record
// ============================================================================

module hw_secded_dec
  import hw_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic [FuseRecordWidth-1:0] code_i,
    output logic [FuseRecordWidth-1:0] code_o,
    output logic                       corrected_o,
    output logic                       uncorrectable_o
);

  `include "hw_assert.svh"

  localparam int unsigned HammingChecks = RecordCheckWidth - 1;
  localparam int unsigned ParityBit = FuseRecordWidth - 1;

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

  function automatic logic [RecordDataWidth-1:0] coverage(logic [$clog2(HammingChecks)-1:0] i);
    logic [RecordDataWidth-1:0] mask;
    mask = '0;
    for (int unsigned j = 0; j < RecordDataWidth; j++) begin
      mask[j] = position(j) [i];
    end
    return mask;
  endfunction

  logic [RecordDataWidth-1:0] data;
  logic [HammingChecks-1:0] check;
  logic [HammingChecks-1:0] syndrome;
  logic parity;
  logic [FuseRecordWidth-1:0] flip;

  assign data   = code_i[RecordDataWidth-1:0];
  assign check  = code_i[ParityBit-1:RecordDataWidth];
  assign parity = ^code_i;

  // Syndrome
  for (genvar i = 0; i < HammingChecks; i++) begin : gen_syndrome
    localparam logic [RecordDataWidth-1:0] Coverage = coverage(i);
    assign syndrome[i] = ^(data & Coverage) ^ check[i];
  end

  // Single error: the bit whose position equals the syndrome
  for (genvar j = 0; j < RecordDataWidth; j++) begin : gen_flip_data
    localparam logic [HammingChecks-1:0] Position = position(j);
    assign flip[j] = parity && (syndrome == Position);
  end

  for (genvar i = 0; i < HammingChecks; i++) begin : gen_flip_check
    assign flip[RecordDataWidth+i] = parity && (syndrome == HammingChecks'(1 << i));
  end

  assign flip[ParityBit] = parity && (syndrome == '0);

  assign code_o          = code_i ^ flip;
  assign corrected_o     = parity;
  assign uncorrectable_o = !parity && (syndrome != '0);

  `HW_ASSERT(SecdedOneVerdict_A, !(corrected_o && uncorrectable_o))
  `HW_ASSERT(SecdedOneFlip_A, $onehot0(flip))
  `HW_ASSERT(SecdedCorrectedEven_A, !uncorrectable_o |-> !(^code_o))

endmodule
