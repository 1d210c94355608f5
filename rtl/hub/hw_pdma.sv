// ============================================================================
// hw_pdma.sv  Pattern DMA
// ============================================================================

module hw_pdma
  import hw_pkg::*;
  import hw_reg_pkg::*;
  import hw_pdma_pkg::*;
#(
    parameter int unsigned MeshX    = 2,
    parameter int unsigned MeshY    = 2,
    parameter int unsigned Clusters = MeshX * MeshY
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // Register window
    input  reg_req_t                                        reg_req_i,
    output reg_rsp_t                                        reg_rsp_o,
    input  host_e                                           lock_owner_i,
    // AXI4 master
    output axi_req_t                                        axi_req_o,
    input  axi_rsp_t                                        axi_rsp_i,
    // Job offers
    output logic       [    Clusters-1:0]                   job_valid_o,
    output logic       [    Clusters-1:0][JobCostWidth-1:0] job_cost_o,
    input  logic       [    Clusters-1:0]                   job_admit_i,
    output logic       [    Clusters-1:0]                   job_stop_o,
    // Packet stream
    output logic       [    Clusters-1:0]                   pkt_valid_o,
    output pdma_pkt_t  [    Clusters-1:0]                   pkt_info_o,
    input  logic                                            take_valid_i,
    input  logic       [ClusterWidth-1:0]                   take_cluster_i,
    output logic                                            flit_valid_o,
    input  logic                                            flit_ready_i,
    output pkt_flit_t                                       flit_o,
    // Job events
    input  logic                                            event_valid_i,
    output logic                                            event_ready_o,
    input  job_event_t                                      event_i,
    output logic       [     NumIrqs-1:0]                   irq_event_o,
    // Cluster weights
    input  logic       [    Clusters-1:0][ WeightWidth-1:0] cl_weight_i
);

  `include "hw_assert.svh"

  localparam int unsigned ClusterIndexWidth = (Clusters > 1) ? $clog2(Clusters) : 1;

  // Ring registers
  logic [Clusters-1:0] base_write;
  logic [Clusters-1:0] size_write;
  logic [Clusters-1:0] tail_write;
  logic [Clusters-1:0] ctrl_write;
  logic [RegDataWidth-1:0] wdata;
  logic [Clusters-1:0][DescBaseWidth-1:0] ring_base;
  logic [Clusters-1:0][RingSizeWidth-1:0] ring_size;
  logic [Clusters-1:0][RingIndexWidth-1:0] ring_tail;
  logic [Clusters-1:0][RingIndexWidth-1:0] ring_head;
  logic [Clusters-1:0][DescBaseWidth-1:0] desc_addr;
  logic [Clusters-1:0] ring_enabled;
  logic [Clusters-1:0] ring_busy;
  ring_ctrl_rd_t [Clusters-1:0] ring_ctrl;

  // Read requests
  logic [Clusters-1:0] fetch_req;
  logic [Clusters-1:0] fetch_grant;
  logic [Clusters-1:0] read_req;
  logic [Clusters-1:0][BlockWidth-1:0] read_block;
  logic [Clusters-1:0] read_grant;
  logic [Clusters-1:0] data_error;
  logic desc_valid;
  logic [ClusterWidth-1:0] desc_cluster;
  desc_verdict_e desc_verdict;
  job_desc_t desc;
  logic [ReadCountWidth-1:0] reads_outstanding;
  logic read_error_resp;

  // Staging slots and buffer
  logic alloc;
  logic [ClusterWidth-1:0] alloc_cluster;
  logic free_any;
  logic [SlotWidth-1:0] alloc_slot;
  logic [Clusters-1:0] below_target;
  logic [Clusters-1:0] below_cap;
  logic [Clusters-1:0][RefillNeedWidth-1:0] refill_need;
  logic [Clusters-1:0] packet_ready;
  logic [StagingSlots-1:0] discarded;
  logic [SlotCountWidth-1:0] slots_used;
  logic beat_valid;
  logic [AxiDataWidth-1:0] beat_data;
  logic [SlotWidth-1:0] beat_slot;
  logic [BeatIndexWidth-1:0] beat_index;
  logic complete;
  logic [SlotWidth-1:0] complete_slot;
  logic release_slot;
  logic [SlotWidth-1:0] released_slot;
  logic [ClusterIndexWidth-1:0] take_index;
  logic [Clusters-1:0] take;
  logic take_data;
  logic [SlotWidth-1:0] take_slot;
  logic [Clusters-1:0] setup_next;
  stream_pkt_t [Clusters-1:0] next_pkt;

  // Jobs and events
  logic [Clusters-1:0] answer;
  logic [Clusters-1:0] result;
  logic [Clusters-1:0] fail;
  logic [Clusters-1:0] compl_error;
  logic [Clusters-1:0] job_end;
  logic [Clusters-1:0] end_held;
  status_e end_status;
  job_cause_e end_cause;
  logic [Clusters-1:0] log_idle;
  logic [Clusters-1:0] log_error;
  logic [Clusters-1:0] discard;
  logic [Clusters-1:0] running;
  logic [Clusters-1:0][BlockWidth-1:0] job_block;

  // Log ring and writes
  logic [LogBaseWidth-1:0] log_base;
  logic [LogIndexWidth-1:0] log_size;
  logic [LogIndexWidth-1:0] log_head;
  logic [LogIndexWidth-1:0] log_tail;
  logic [LogIndexWidth-1:0] log_dropped;
  logic log_reset;
  logic log_full;
  logic clear;
  logic log_valid;
  logic log_ready;
  log_write_t log_write;
  logic log_done;
  logic [ClusterWidth-1:0] log_done_cluster;
  logic log_done_error;
  logic [Clusters-1:0] status_req;
  logic [Clusters-1:0][2*RegDataWidth-1:0] status_word;
  logic [Clusters-1:0] status_grant;
  logic [Clusters-1:0] status_done;
  logic status_error;
  logic write_error_resp;
  logic [Clusters-1:0] finish;
  logic [Clusters-1:0] finish_error;
  logic [Clusters-1:0] finish_irq;

  // ==========================================================================
  // Registers
  // ==========================================================================

  hw_pdma_regs #(
      .Clusters(Clusters)
  ) u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .reg_req_i     (reg_req_i),
      .reg_rsp_o     (reg_rsp_o),
      .lock_owner_i  (lock_owner_i),
      .log_base_o    (log_base),
      .log_size_o    (log_size),
      .log_head_o    (log_head),
      .log_reset_o   (log_reset),
      .clear_o       (clear),
      .log_tail_i    (log_tail),
      .log_full_i    (log_full),
      .log_dropped_i (log_dropped),
      .base_write_o  (base_write),
      .size_write_o  (size_write),
      .tail_write_o  (tail_write),
      .ctrl_write_o  (ctrl_write),
      .wdata_o       (wdata),
      .base_i        (ring_base),
      .size_i        (ring_size),
      .tail_i        (ring_tail),
      .ctrl_i        (ring_ctrl),
      .enabled_i     (ring_enabled),
      .busy_i        (ring_busy),
      .reads_i       (reads_outstanding),
      .slots_i       (slots_used),
      .read_error_i  (read_error_resp),
      .write_error_i (write_error_resp),
      .malformed_i   (desc_valid && (desc_verdict == DESC_MALFORMED)),
      .finish_i      (finish),
      .finish_error_i(finish_error),
      .finish_irq_i  (finish_irq),
      .irq_event_o   (irq_event_o)
  );

  // ==========================================================================
  // Rings
  // ==========================================================================

  assign take_index = ClusterIndexWidth'(take_cluster_i);
  assign take_data  = take_valid_i && !setup_next[take_index];

  for (genvar c = 0; c < Clusters; c++) begin : gen_ring
    assign take[c] = take_valid_i && (take_cluster_i == ClusterWidth'(c));

    hw_pdma_ring #(
        .Cluster(c),
        .MeshX  (MeshX)
    ) u_ring (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .base_write_i  (base_write[c]),
        .size_write_i  (size_write[c]),
        .tail_write_i  (tail_write[c]),
        .ctrl_write_i  (ctrl_write[c]),
        .wdata_i       (wdata),
        .base_o        (ring_base[c]),
        .size_o        (ring_size[c]),
        .tail_o        (ring_tail[c]),
        .head_o        (ring_head[c]),
        .desc_addr_o   (desc_addr[c]),
        .enabled_o     (ring_enabled[c]),
        .busy_o        (ring_busy[c]),
        .ctrl_o        (ring_ctrl[c]),
        .fetch_req_o   (fetch_req[c]),
        .fetch_grant_i (fetch_grant[c]),
        .desc_valid_i  (desc_valid && (desc_cluster == ClusterWidth'(c))),
        .desc_verdict_i(desc_verdict),
        .desc_i        (desc),
        .read_req_o    (read_req[c]),
        .read_block_o  (read_block[c]),
        .read_grant_i  (read_grant[c]),
        .data_error_i  (data_error[c]),
        .job_valid_o   (job_valid_o[c]),
        .job_cost_o    (job_cost_o[c]),
        .job_admit_i   (job_admit_i[c]),
        .job_stop_o    (job_stop_o[c]),
        .pkt_valid_o   (pkt_valid_o[c]),
        .pkt_info_o    (pkt_info_o[c]),
        .packet_ready_i(packet_ready[c]),
        .take_i        (take[c]),
        .setup_next_o  (setup_next[c]),
        .next_pkt_o    (next_pkt[c]),
        .answer_i      (answer[c]),
        .result_i      (result[c]),
        .fail_i        (fail[c]),
        .compl_error_i (compl_error[c]),
        .end_held_i    (end_held[c]),
        .end_i         (job_end[c]),
        .end_status_i  (end_status),
        .end_cause_i   (end_cause),
        .log_error_i   (log_error[c]),
        .log_idle_i    (log_idle[c]),
        .discard_o     (discard[c]),
        .job_block_o   (job_block[c]),
        .status_req_o  (status_req[c]),
        .status_word_o (status_word[c]),
        .status_grant_i(status_grant[c]),
        .status_done_i (status_done[c]),
        .status_error_i(status_error),
        .finish_o      (finish[c]),
        .finish_error_o(finish_error[c]),
        .finish_irq_o  (finish_irq[c]),
        .running_o     (running[c])
    );
  end

  // ==========================================================================
  // Reads
  // ==========================================================================

  hw_pdma_read #(
      .Clusters(Clusters)
  ) u_read (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ar_o           (axi_req_o.ar),
      .ar_valid_o     (axi_req_o.ar_valid),
      .ar_ready_i     (axi_rsp_i.ar_ready),
      .r_i            (axi_rsp_i.r),
      .r_valid_i      (axi_rsp_i.r_valid),
      .r_ready_o      (axi_req_o.r_ready),
      .fetch_req_i    (fetch_req),
      .desc_addr_i    (desc_addr),
      .fetch_grant_o  (fetch_grant),
      .read_req_i     (read_req),
      .read_block_i   (read_block),
      .read_grant_o   (read_grant),
      .below_target_i (below_target),
      .below_cap_i    (below_cap),
      .need_i         (refill_need),
      .free_any_i     (free_any),
      .alloc_slot_i   (alloc_slot),
      .alloc_o        (alloc),
      .alloc_cluster_o(alloc_cluster),
      .discarded_i    (discarded),
      .desc_valid_o   (desc_valid),
      .desc_cluster_o (desc_cluster),
      .desc_verdict_o (desc_verdict),
      .desc_o         (desc),
      .beat_valid_o   (beat_valid),
      .beat_data_o    (beat_data),
      .beat_slot_o    (beat_slot),
      .beat_index_o   (beat_index),
      .data_error_o   (data_error),
      .outstanding_o  (reads_outstanding),
      .error_resp_o   (read_error_resp)
  );

  // ==========================================================================
  // Staging slots and buffer
  // ==========================================================================

  hw_pdma_slots #(
      .Clusters(Clusters)
  ) u_slots (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_i        (alloc),
      .alloc_cluster_i(alloc_cluster),
      .free_any_o     (free_any),
      .alloc_slot_o   (alloc_slot),
      .complete_i     (complete),
      .complete_slot_i(complete_slot),
      .take_i         (take_data),
      .take_cluster_i (take_cluster_i),
      .take_slot_o    (take_slot),
      .release_i      (release_slot),
      .release_slot_i (released_slot),
      .discard_i      (discard),
      .weight_i       (cl_weight_i),
      .below_target_o (below_target),
      .below_cap_o    (below_cap),
      .need_o         (refill_need),
      .ready_o        (packet_ready),
      .discarded_o    (discarded),
      .used_o         (slots_used)
  );

  hw_pdma_stage #(
      .Clusters(Clusters)
  ) u_stage (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .beat_valid_i   (beat_valid),
      .beat_data_i    (beat_data),
      .beat_slot_i    (beat_slot),
      .beat_index_i   (beat_index),
      .complete_o     (complete),
      .complete_slot_o(complete_slot),
      .take_valid_i   (take_valid_i),
      .take_cluster_i (take_cluster_i),
      .setup_next_i   (setup_next),
      .next_pkt_i     (next_pkt),
      .take_slot_i    (take_slot),
      .release_o      (release_slot),
      .release_slot_o (released_slot),
      .flit_valid_o   (flit_valid_o),
      .flit_ready_i   (flit_ready_i),
      .flit_o         (flit_o)
  );

  // ==========================================================================
  // Job events and log
  // ==========================================================================

  hw_pdma_log #(
      .Clusters(Clusters)
  ) u_log (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .event_valid_i     (event_valid_i),
      .event_ready_o     (event_ready_o),
      .event_i           (event_i),
      .answer_o          (answer),
      .result_o          (result),
      .fail_o            (fail),
      .compl_error_o     (compl_error),
      .end_o             (job_end),
      .end_held_o        (end_held),
      .end_status_o      (end_status),
      .end_cause_o       (end_cause),
      .running_i         (running),
      .job_block_i       (job_block),
      .job_index_i       (ring_head),
      .log_base_i        (log_base),
      .log_size_i        (log_size),
      .log_head_i        (log_head),
      .log_reset_i       (log_reset),
      .clear_i           (clear),
      .log_tail_o        (log_tail),
      .log_full_o        (log_full),
      .log_dropped_o     (log_dropped),
      .log_valid_o       (log_valid),
      .log_ready_i       (log_ready),
      .log_o             (log_write),
      .log_done_i        (log_done),
      .log_done_cluster_i(log_done_cluster),
      .log_done_error_i  (log_done_error),
      .log_idle_o        (log_idle),
      .log_error_o       (log_error)
  );

  // ==========================================================================
  // Writes
  // ==========================================================================

  hw_pdma_write #(
      .Clusters(Clusters)
  ) u_write (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .aw_o              (axi_req_o.aw),
      .aw_valid_o        (axi_req_o.aw_valid),
      .aw_ready_i        (axi_rsp_i.aw_ready),
      .w_o               (axi_req_o.w),
      .w_valid_o         (axi_req_o.w_valid),
      .w_ready_i         (axi_rsp_i.w_ready),
      .b_i               (axi_rsp_i.b),
      .b_valid_i         (axi_rsp_i.b_valid),
      .b_ready_o         (axi_req_o.b_ready),
      .log_valid_i       (log_valid),
      .log_ready_o       (log_ready),
      .log_i             (log_write),
      .log_done_o        (log_done),
      .log_done_cluster_o(log_done_cluster),
      .log_done_error_o  (log_done_error),
      .status_req_i      (status_req),
      .status_word_i     (status_word),
      .desc_addr_i       (desc_addr),
      .status_grant_o    (status_grant),
      .status_done_o     (status_done),
      .status_error_o    (status_error),
      .error_resp_o      (write_error_resp)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Packets awaiting tail, and the offers and take of the cycle before
  logic [1:0] taken_q;
  logic tail_taken;
  logic [Clusters-1:0] offered_q;
  logic [Clusters-1:0] took_q;

  assign tail_taken = flit_valid_o && flit_ready_i && flit_o.tail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q   <= '0;
      offered_q <= '0;
      took_q    <= '0;
    end else begin
      taken_q   <= taken_q + 2'(take_valid_i) - 2'(tail_taken);
      offered_q <= pkt_valid_o;
      took_q    <= take;
    end
  end

  `HW_ASSERT(PdmaTakeWhenValid_A, take_valid_i |-> offered_q[take_index])
  `HW_ASSERT(PdmaTakesApart_A, (take & took_q) == '0)
  `HW_ASSERT(PdmaTakeCluster_A, take_valid_i |-> 32'(take_cluster_i) < Clusters)
  `HW_ASSERT(PdmaTwoTaken_A, taken_q <= 2'd2)
  `HW_ASSERT(PdmaAdmitOffered_A, (job_admit_i & ~job_valid_o) == '0)
  `HW_ASSERT_KNOWN(PdmaAxiKnown_A, {axi_req_o.ar_valid, axi_req_o.aw_valid, axi_req_o.w_valid,
                                    axi_req_o.r_ready, axi_req_o.b_ready})
  `HW_ASSERT_KNOWN(PdmaSchedKnown_A, {job_valid_o, job_stop_o, pkt_valid_o, flit_valid_o,
                                      event_ready_o})

endmodule
