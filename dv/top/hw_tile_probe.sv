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

`ifndef HW_TILE_BLOCK

  always @(negedge clk_i) begin
    if (!$isunknown(cluster_i) && cluster_i < MaxClusters) begin
      hw_harness_pkg::tile_fence[cluster_i]  = fence_i;
      hw_harness_pkg::tile_loaded[cluster_i] = chain_loaded_i;
    end
  end

`else

  import hw_harness_pkg::*;

  // The testbench cannot reach into the tile block, so the probe also
  // samples the cache's mailbox streams and applies the testbench's holds of
  // their handshakes. A hold read at a falling edge takes effect at the next
  // rising edge, and the sample is taken after it, as the rising edge sees it.
  probe_value_t hold;
  logic         hold_req_q = 1'b0;
  logic         hold_rsp_q = 1'b0;
  lrc_sample_t  sample;

  always @(negedge clk_i) begin
    if (!$isunknown(cluster_i) && cluster_i < MaxClusters) begin
      hw_probe_get(probe_slot(PROBE_HOLD, cluster_i), hold);

      // REQ and RSP holds
      if (hold[0] != hold_req_q) begin
        if (hold[0]) begin
          force u_lrc.req_valid_o = 1'b0;
          force u_lrc.req_ready_i = 1'b0;
        end else begin
          release u_lrc.req_valid_o;
          release u_lrc.req_ready_i;
        end
        hold_req_q = hold[0];
      end
      if (hold[1] != hold_rsp_q) begin
        if (hold[1]) begin
          force u_lrc.rsp_valid_i = 1'b0;
          force u_lrc.rsp_ready_o = 1'b0;
        end else begin
          release u_lrc.rsp_valid_i;
          release u_lrc.rsp_ready_o;
        end
        hold_rsp_q = hold[1];
      end

      // Fence, chain and mailbox samples
      sample.req_valid = u_lrc.req_valid_o;
      sample.req_ready = u_lrc.req_ready_i;
      sample.req_flit  = u_lrc.req_flit_o;
      sample.rsp_valid = u_lrc.rsp_valid_i;
      sample.rsp_ready = u_lrc.rsp_ready_o;
      sample.rsp_flit  = u_lrc.rsp_flit_i;
      sample.cmd_taken = u_lrc.cmd_valid_i === 1'b1 && u_lrc.cmd_ready_o === 1'b1;
      hw_probe_put(probe_slot(PROBE_TILE, cluster_i), probe_value_t'({chain_loaded_i, fence_i}));
      hw_probe_put(probe_slot(PROBE_LRC, cluster_i), probe_value_t'(sample));
    end
  end

`endif

endmodule

bind hw_tile hw_tile_probe u_probe (
    .clk_i         (clk_i),
    .cluster_i     (cluster_i),
    .fence_i       (fence_i),
    .chain_loaded_i(chain_loaded_o)
);
