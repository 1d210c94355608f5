// ============================================================================
// hw_ram_1p.sv  Single-port RAM wrapper, one-cycle read
// ============================================================================

module hw_ram_1p #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 64,
    parameter int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 write_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  `include "hw_assert.svh"

  localparam int unsigned FlopLimitBits = 4096;
  localparam int unsigned MacroDepth = 128;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned WideMacroDepth = 64;
  localparam int unsigned WideMacroWidth = 256;

  if (Width * Depth <= FlopLimitBits) begin : gen_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && write_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !write_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end else if (Depth == MacroDepth && (Width % MacroWidth) == 0) begin : gen_macros
    // 128x64 macros side by side
    for (genvar slice = 0; slice < Width / MacroWidth; slice++) begin : gen_slice
      fakeram7_128x64 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (write_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i[slice*MacroWidth+:MacroWidth]),
          .rd_out (rdata_o[slice*MacroWidth+:MacroWidth])
      );
    end
  end else if (Depth == WideMacroDepth && Width == WideMacroWidth) begin : gen_wide_macro
    // One 64x256 macro
    fakeram7_64x256 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (write_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else begin : gen_unsupported
    $error("hw_ram_1p: no macro mapping for this size");
  end

endmodule
