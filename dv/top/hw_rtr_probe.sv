// ============================================================================
// hw_rtr_probe.sv  Router link ports sampled for the testbench
// ============================================================================

module hw_rtr_probe
  import hw_pkg::*;
(
    input logic                          clk_i,
    input logic         [CoordWidth-1:0] x_i,
    input logic         [CoordWidth-1:0] y_i,
    input link_flit_t   [  NumPorts-1:0] in_flit_i,
    input link_credit_t [  NumPorts-1:0] in_credit_i,
    input link_flit_t   [  NumPorts-1:0] out_flit_i,
    input link_credit_t [  NumPorts-1:0] out_credit_i
);

  always @(negedge clk_i) begin
    if (!$isunknown({x_i, y_i}) && x_i < MaxMeshDim && y_i < MaxMeshDim) begin
      for (int p = 0; p < NumPorts; p++) begin
        hw_harness_pkg::rtr_in_flit[y_i][x_i][p]    = in_flit_i[p];
        hw_harness_pkg::rtr_in_credit[y_i][x_i][p]  = in_credit_i[p];
        hw_harness_pkg::rtr_out_flit[y_i][x_i][p]   = out_flit_i[p];
        hw_harness_pkg::rtr_out_credit[y_i][x_i][p] = out_credit_i[p];
      end
    end
  end

endmodule

// Flit and credit ports only, so the probe holds for any router pipeline
bind hw_rtr hw_rtr_probe u_probe (
    .clk_i       (clk_i),
    .x_i         (x_i),
    .y_i         (y_i),
    .in_flit_i   (in_flit_i),
    .in_credit_i (in_credit_o),
    .out_flit_i  (out_flit_o),
    .out_credit_i(out_credit_i)
);
