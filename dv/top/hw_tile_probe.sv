// ============================================================================
// hw_tile_probe.sv  Tile fence and chain status for the testbench
// ============================================================================

module hw_tile_probe
  import hw_pkg::*;
(
    input logic                    clk_i,
    input logic [ClusterWidth-1:0] cluster_i,
    input logic                    fence_i,
    input logic                    chain_loaded_i
);

  always @(negedge clk_i) begin
    if (!$isunknown(cluster_i) && cluster_i < MaxClusters) begin
      hw_harness_pkg::tile_fence[cluster_i]  = fence_i;
      hw_harness_pkg::tile_loaded[cluster_i] = chain_loaded_i;
    end
  end

endmodule

bind hw_tile hw_tile_probe u_probe (
    .clk_i         (clk_i),
    .cluster_i     (cluster_i),
    .fence_i       (fence_i),
    .chain_loaded_i(chain_loaded_o)
);
