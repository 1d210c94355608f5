// ============================================================================
// hw_pdma_read_fv.sv  DMA read side against a free AXI memory
// ============================================================================

module hw_pdma_read_fv
  import hw_pkg::*;
  import hw_pdma_pkg::*;
#(
    localparam int unsigned Clusters = 2
) (
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic                                         ar_ready_i,
    input axi_r_t                                       r_i,
    input logic                                         r_valid_i,
    input logic   [    Clusters-1:0]                    fetch_req_i,
    input logic   [    Clusters-1:0][DescBaseWidth-1:0] desc_addr_i,
    input logic   [    Clusters-1:0]                    read_req_i,
    input logic   [    Clusters-1:0][   BlockWidth-1:0] read_block_i,
    input logic   [    Clusters-1:0]                    below_target_i,
    input logic   [    Clusters-1:0]                    below_cap_i,
    input logic   [    Clusters-1:0][RefillNeedWidth-1:0] need_i,
    input logic                                         free_any_i,
    input logic   [   SlotWidth-1:0]                    alloc_slot_i,
    input logic   [StagingSlots-1:0]                    discarded_i
);

  `include "hw_assert.svh"

axi_ax_t ar;
  logic ar_valid;
  logic r_ready;
  logic [Clusters-1:0] fetch_grant;
  logic [Clusters-1:0] read_grant;
  logic alloc;
  logic [ClusterWidth-1:0] alloc_cluster;
  logic desc_valid;
  logic [ClusterWidth-1:0] desc_cluster;
  desc_verdict_e desc_verdict;
  job_desc_t desc;
  logic beat_valid;
  logic [AxiDataWidth-1:0] beat_data;
  logic [SlotWidth-1:0] beat_slot;
  logic [BeatIndexWidth-1:0] beat_index;
  logic [Clusters-1:0] data_error;
  logic [ReadCountWidth-1:0] outstanding;
  logic error_resp;

  hw_pdma_read #(
      .Clusters(Clusters)
  ) u_read (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ar_o           (ar),
      .ar_valid_o     (ar_valid),
      .ar_ready_i     (ar_ready_i),
      .r_i            (r_i),
      .r_valid_i      (r_valid_i),
      .r_ready_o      (r_ready),
      .fetch_req_i    (fetch_req_i),
      .desc_addr_i    (desc_addr_i),
      .fetch_grant_o  (fetch_grant),
      .read_req_i     (read_req_i),
      .read_block_i   (read_block_i),
      .read_grant_o   (read_grant),
      .below_target_i (below_target_i),
      .below_cap_i    (below_cap_i),
      .need_i         (need_i),
      .free_any_i     (free_any_i),
      .alloc_slot_i   (alloc_slot_i),
      .alloc_o        (alloc),
      .alloc_cluster_o(alloc_cluster),
      .discarded_i    (discarded_i),
      .desc_valid_o   (desc_valid),
      .desc_cluster_o (desc_cluster),
      .desc_verdict_o (desc_verdict),
      .desc_o         (desc),
      .beat_valid_o   (beat_valid),
      .beat_data_o    (beat_data),
      .beat_slot_o    (beat_slot),
      .beat_index_o   (beat_index),
      .data_error_o   (data_error),
      .outstanding_o  (outstanding),
      .error_resp_o   (error_resp)
  );

  logic unused_outputs;
  assign unused_outputs = ^{fetch_grant, read_grant, alloc, alloc_cluster, desc_valid, desc_cluster,
                            desc_verdict, desc, beat_valid, beat_data, beat_slot, beat_index,
                            data_error, error_resp, r_ready};

`ifdef FORMAL
  `include "hw_fv_reset.svh"

  // ==========================================================================
  // Memory
  // ==========================================================================

  `include "hw_pdma_fv_read_port.svh"

  // ==========================================================================
  // Properties
  // ==========================================================================

  // At most 16 reads in flight, and the count that the DMA reports is theirs
  ReadsWithinLimit_P :
  assert property (@(posedge clk_i) f_first || f_reads_q <= CountWidth'(MaxReadsOutstanding));
  ReadsCounted_P :
  assert property (@(posedge clk_i) f_first || CountWidth'(outstanding) == f_reads_q);

  // One tracker entry for each read in flight and one for the AR register
  TrackCount_L :
  assert property (@(posedge clk_i) f_first || (6'(u_read.track_count)
      == 6'(u_read.outstanding_q) + 6'(u_read.ar_valid_q)
      && u_read.u_track.count_q <= 5'(MaxReadsOutstanding)));
`endif

endmodule
