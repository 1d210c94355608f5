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

  localparam int unsigned ParityBit = FuseRecordWidth - 1;

  logic [RecordDataWidth-1:0] data;
  logic [HammingChecks-1:0] check;
  logic [HammingChecks-1:0] syndrome;
  logic parity;
  logic [FuseRecordWidth-1:0] flip;

  assign data   = code_i[RecordDataWidth-1:0];
  assign check  = code_i[ParityBit-1:RecordDataWidth];
  assign parity = ^code_i;

  // Syndrome bits
  for (genvar i = 0; i < HammingChecks; i++) begin : gen_syndrome
    localparam logic [RecordDataWidth-1:0] Coverage = secded_coverage(i);
    assign syndrome[i] = ^(data & Coverage) ^ check[i];
  end

  // Single-error correction
  for (genvar j = 0; j < RecordDataWidth; j++) begin : gen_flip_data
    localparam logic [HammingChecks-1:0] Position = secded_position(j);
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
