// ============================================================================
// fakeram7_64x256.sv  Simulation model of the kit's 64x256 RAM macro
// ============================================================================

module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] mem_q[64];
  logic [255:0] rdata_q;

  // Read data follows the read's clock edge and holds until the next read
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rdata_q <= mem_q[addr_in];
    end
  end

  assign rd_out = rdata_q;

endmodule
