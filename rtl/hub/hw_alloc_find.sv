// ============================================================================
// hw_alloc_find.sv  Find-first set bit, lowest index first
// ============================================================================

module hw_alloc_find #(
    parameter  int unsigned Width      = 128,
    localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [     Width-1:0] vector_i,
    output logic                  found_o,
    output logic [     Width-1:0] onehot_o,
    output logic [IndexWidth-1:0] index_o
);

  `include "hw_assert.svh"

  localparam int unsigned Levels = IndexWidth;

  // Log-depth prefix OR
  logic [Levels:0][Width-1:0] scan;
  logic [Width-1:0] below;

  if (Width > 1) begin : gen_shift
    assign scan[0] = {vector_i[Width-2:0], 1'b0};
  end else begin : gen_single
    assign scan[0] = '0;
  end

  for (genvar level = 0; level < Levels; level++) begin : gen_level
    for (genvar i = 0; i < Width; i++) begin : gen_bit
      if (i >= (1 << level)) begin : gen_or
        assign scan[level+1][i] = scan[level][i] | scan[level][i-(1<<level)];
      end else begin : gen_pass
        assign scan[level+1][i] = scan[level][i];
      end
    end
  end

  assign below    = scan[Levels];
  assign onehot_o = vector_i & ~below;
  assign found_o  = |vector_i;

  // Index bit encode
  for (genvar b = 0; b < IndexWidth; b++) begin : gen_index
    logic [Width-1:0] positions;
    for (genvar i = 0; i < Width; i++) begin : gen_position
      assign positions[i] = ((i >> b) & 1) != 0;
    end
    assign index_o[b] = |(onehot_o & positions);
  end

  `HW_ASSERT(FindOneHot_A, $onehot0(onehot_o))
  `HW_ASSERT(FindFoundMatches_A, found_o == (onehot_o != '0))
  `HW_ASSERT(FindInVector_A, (onehot_o & ~vector_i) == '0)
  `HW_ASSERT(FindIndexMatches_A, found_o |-> onehot_o[index_o])

endmodule
