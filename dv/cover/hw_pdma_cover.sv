// ============================================================================
// hw_pdma_cover.sv  Pattern DMA cover points on the AXI port
// ============================================================================

module hw_pdma_cover
  import hw_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input axi_req_t axi_req_o,
    input axi_rsp_t axi_rsp_i
);

  localparam int unsigned CountWidth = 6;

  logic read_issued;
  logic read_done;
  logic [CountWidth-1:0] reads_q;

  assign read_issued = axi_req_o.ar_valid && axi_rsp_i.ar_ready;
  assign read_done   = axi_rsp_i.r_valid && axi_req_o.r_ready && axi_rsp_i.r.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q <= '0;
    end else begin
      reads_q <= reads_q + CountWidth'(read_issued) - CountWidth'(read_done);
    end
  end

  // Error answer on the read data channel
  PdmaReadError_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rsp_i.r_valid && axi_req_o.r_ready && axi_rsp_i.r.resp[1]);

  // Error answer on the write response channel
  PdmaWriteError_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rsp_i.b_valid && axi_req_o.b_ready && axi_rsp_i.b.resp[1]);

  // Every read of the AXI port outstanding
  PdmaReadsFull_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      reads_q == CountWidth'(MaxReadsOutstanding));

  // Read address held back by the slave
  PdmaReadStalled_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) axi_req_o.ar_valid && !axi_rsp_i.ar_ready);

endmodule

bind hw_pdma hw_pdma_cover u_pdma_cover (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .axi_req_o(axi_req_o),
    .axi_rsp_i(axi_rsp_i)
);
