// ============================================================================
// hw_pdma_probe.sv  DMA packet offers at each take, for the testbench
// ============================================================================

module hw_pdma_probe
  import hw_pkg::*;
#(
    parameter int unsigned Clusters = 4
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic      [Clusters-1:0] pkt_valid_i,
    input pdma_pkt_t [Clusters-1:0] pkt_info_i,
    input logic                     take_valid_i,
    input logic      [         3:0] take_cluster_i
);

  logic      [Clusters-1:0] offered_q;
  pdma_pkt_t [Clusters-1:0] info_q;

  // A take may name the offer of the cycle before it, which the DMA can
  // withdraw in the cycle of the take after a data or log error
  always @(negedge clk_i) begin
    hw_harness_pkg::pdma_take_valid   = rst_ni && take_valid_i;
    hw_harness_pkg::pdma_take_cluster = take_cluster_i;
    if (32'(take_cluster_i) >= Clusters) begin
      hw_harness_pkg::pdma_take_offered = 1'b0;
      hw_harness_pkg::pdma_take_info    = '0;
    end else if (pkt_valid_i[take_cluster_i]) begin
      hw_harness_pkg::pdma_take_offered = 1'b1;
      hw_harness_pkg::pdma_take_info    = pkt_info_i[take_cluster_i];
    end else begin
      hw_harness_pkg::pdma_take_offered = offered_q[take_cluster_i];
      hw_harness_pkg::pdma_take_info    = info_q[take_cluster_i];
    end
    offered_q = rst_ni ? pkt_valid_i : '0;
    info_q    = pkt_info_i;
  end

endmodule

// Offer and take ports only, so the probe holds for any DMA body
bind hw_pdma hw_pdma_probe #(
    .Clusters(Clusters)
) u_probe (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .pkt_valid_i   (pkt_valid_o),
    .pkt_info_i    (pkt_info_o),
    .take_valid_i  (take_valid_i),
    .take_cluster_i(take_cluster_i)
);
