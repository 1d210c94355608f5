// ============================================================================
// hw_fifo.sv  Synchronous FIFO with flop storage
// ============================================================================

module hw_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    parameter int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  logic                  in_valid_i,
    output logic                  in_ready_o,
    input  logic [     Width-1:0] in_data_i,
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output logic [     Width-1:0] out_data_o,
    output logic [CountWidth-1:0] count_o
);

  `include "hw_assert.svh"

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic [Width-1:0] mem_q[Depth];
  logic [PtrWidth-1:0] rd_ptr_q, rd_ptr_d;
  logic [PtrWidth-1:0] wr_ptr_q, wr_ptr_d;
  logic [CountWidth-1:0] count_q, count_d;
  logic push, pop;

  assign in_ready_o  = (count_q != CountWidth'(Depth));
  assign out_valid_o = (count_q != '0);

  // The guard matters only for depths that are not a power of two, where some
  // pointer codes never occur.
  if (Depth == (1 << PtrWidth)) begin : gen_read_pow2
    assign out_data_o = mem_q[rd_ptr_q];
  end else begin : gen_read_guarded
    assign out_data_o = (rd_ptr_q < PtrWidth'(Depth)) ? mem_q[rd_ptr_q] : '0;
  end

  assign count_o = count_q;

  assign push    = in_valid_i && in_ready_o;
  assign pop     = out_valid_o && out_ready_i;

  // Pointer increment
  function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_comb begin
    rd_ptr_d = pop ? next_ptr(rd_ptr_q) : rd_ptr_q;
    wr_ptr_d = push ? next_ptr(wr_ptr_q) : wr_ptr_q;
    count_d  = count_q + CountWidth'(push) - CountWidth'(pop);
    if (clear_i) begin
      rd_ptr_d = '0;
      wr_ptr_d = '0;
      count_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      rd_ptr_q <= rd_ptr_d;
      wr_ptr_q <= wr_ptr_d;
      count_q  <= count_d;
    end
  end

  // Data storage, not reset
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  `HW_ASSERT(FifoNoOverflow_A, count_q <= CountWidth'(Depth))
  `HW_ASSERT(FifoPushWhenFull_A, in_valid_i && !in_ready_o |-> !push)
  `HW_ASSERT(FifoCountTracks_A, !$past(clear_i) |-> count_q == $past(count_d))
  `HW_ASSERT_KNOWN(FifoValidKnown_A, out_valid_o)

endmodule
