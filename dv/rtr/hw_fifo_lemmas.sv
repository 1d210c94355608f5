// ============================================================================
// hw_fifo_lemmas.sv  FIFO pointer invariant, bound into hw_fifo
// ============================================================================

module hw_fifo_lemmas #(
    parameter  int unsigned Depth      = 4,
    parameter  int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned PtrWidth   = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [  PtrWidth-1:0] rd_ptr_i,
    input logic [  PtrWidth-1:0] wr_ptr_i,
    input logic [CountWidth-1:0] count_i
);

  `include "hw_assert.svh"

  localparam int unsigned SumWidth = ((PtrWidth > CountWidth) ? PtrWidth : CountWidth) + 1;

  logic [SumWidth-1:0] sum;
  logic [SumWidth-1:0] wrapped;
  logic                ok;

  // Write pointer is the read pointer advanced by the count, modulo the depth
  assign sum = SumWidth'(rd_ptr_i) + SumWidth'(count_i);
  assign wrapped = (sum >= SumWidth'(Depth)) ? sum - SumWidth'(Depth) : sum;
  assign ok = (SumWidth'(count_i) <= SumWidth'(Depth)) && (SumWidth'(rd_ptr_i) < SumWidth'(Depth))
      && (SumWidth'(wr_ptr_i) == wrapped);

`ifdef FORMAL
  FifoPointers_P :
  assert property (@(posedge clk_i) !rst_ni || ok);
`else
  `HW_ASSERT(FifoPointers_A, ok)
`endif

endmodule

bind hw_fifo hw_fifo_lemmas #(
    .Depth     (Depth),
    .CountWidth(CountWidth)
) u_lemmas (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .rd_ptr_i(rd_ptr_q),
    .wr_ptr_i(wr_ptr_q),
    .count_i (count_q)
);
