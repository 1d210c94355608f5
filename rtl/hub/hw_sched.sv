// ============================================================================
// hw_sched.sv  Test scheduler, controller side
// ============================================================================

module hw_sched
  import hw_pkg::*;
  import hw_reg_pkg::*;
  import hw_sched_pkg::*;
#(
    parameter int unsigned MeshX    = 2,
    parameter int unsigned MeshY    = 2,
    parameter int unsigned Clusters = MeshX * MeshY
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  reg_req_t                 reg_req_i,
    output reg_rsp_t                 reg_rsp_o,
    input  host_e                    lock_owner_i,
    // Controller NI, client side
    output logic      [NumVnets-1:0] tx_valid_o,
    input  logic      [NumVnets-1:0] tx_ready_i,
    output pkt_flit_t [NumVnets-1:0] tx_flit_o,
    input  logic      [NumVnets-1:0] rx_valid_i,
    output logic      [NumVnets-1:0] rx_ready_o,
    input  pkt_flit_t [NumVnets-1:0] rx_flit_i,
    // Clusters
    input  logic      [Clusters-1:0] pwr_ok_i,
    input  logic      [Clusters-1:0] chain_loaded_i,
    output logic      [Clusters-1:0] fence_o,
    output logic      [ NumIrqs-1:0] irq_event_o
);

  `include "hw_assert.svh"

  localparam int unsigned ClusterIndexWidth = (Clusters > 1) ? $clog2(Clusters) : 1;

  // Registers
  logic [NumHosts-1:0] data_write;
  logic [WordIndexWidth-1:0] data_index;
  logic [RegDataWidth-1:0] data;
  logic [NumHosts-1:0] commit;
  inj_commit_t commit_data;
  logic [NumHosts-1:0] commit_refused;
  logic [NumHosts-1:0][InjectWords-1:0][RegDataWidth-1:0] staging;
  inj_status_t [NumHosts-1:0] inj_status;
  logic [TimeoutWidth-1:0] progress_timeout;
  logic inj_error;

  // Host class
  pkt_desc_t [NumHosts-1:0] host_desc;
  logic [NumHosts-1:0][MaxPacketFlits-1:0][PayloadWidth-1:0] payload;
  logic [NumHosts-1:0] room_ok;
  logic [NumHosts-1:0] host_chosen;
  logic [NumHosts-1:0] host_sent;
  logic [HostIndexWidth-1:0] host_first_q;

  // Cluster choice
  logic [Clusters-1:0] cand_valid;
  logic [Clusters-1:0][HostIndexWidth-1:0] cand_host;
  logic [Clusters-1:0] cluster_grant;
  logic [Clusters-1:0] arb_grant;
  logic [ClusterIndexWidth-1:0] arb_index;
  logic arb_valid;
  logic grant;
  logic [HostIndexWidth-1:0] grant_host;
  pkt_desc_t grant_desc;

  // Streamer
  logic grant_ready;
  logic sent;
  logic [HostIndexWidth-1:0] sent_host;

  // Completion sink
  rx_msg_t msg;
  logic [Clusters-1:0] cluster_matched;
  logic [Clusters-1:0][ReleaseWidth-1:0] cluster_release;
  logic msg_matched;
  logic [ReleaseWidth-1:0] msg_release;
  cq_entry_t cq_head;
  logic [CqCountWidth-1:0] cq_count;
  logic [CqCountWidth-1:0] cq_free;
  logic cq_pop;
  sched_status_t sched_status;
  cl_status_t [Clusters-1:0] cl_status;

  // ==========================================================================
  // Registers
  // ==========================================================================

  hw_sched_regs #(
      .Clusters(Clusters)
  ) u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .reg_req_i         (reg_req_i),
      .reg_rsp_o         (reg_rsp_o),
      .lock_owner_i      (lock_owner_i),
      .data_write_o      (data_write),
      .data_index_o      (data_index),
      .data_o            (data),
      .commit_o          (commit),
      .commit_data_o     (commit_data),
      .commit_refused_i  (commit_refused),
      .staging_i         (staging),
      .inj_status_i      (inj_status),
      .cq_pop_o          (cq_pop),
      .cq_head_i         (cq_head),
      .cq_count_i        (cq_count),
      .sched_status_i    (sched_status),
      .cl_status_i       (cl_status),
      .progress_timeout_o(progress_timeout),
      .inj_error_o       (inj_error)
  );

  // ==========================================================================
  // Host staging
  // ==========================================================================

  for (genvar h = 0; h < NumHosts; h++) begin : gen_host
    hw_sched_host #(
        .MeshX(MeshX),
        .MeshY(MeshY),
        .Host (host_of_index(HostIndexWidth'(h)))
    ) u_host (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .lock_owner_i    (lock_owner_i),
        .data_write_i    (data_write[h]),
        .data_index_i    (data_index),
        .data_i          (data),
        .commit_i        (commit[h]),
        .commit_data_i   (commit_data),
        .commit_refused_o(commit_refused[h]),
        .chosen_i        (host_chosen[h]),
        .sent_i          (host_sent[h]),
        .desc_o          (host_desc[h]),
        .payload_o       (payload[h]),
        .staging_o       (staging[h]),
        .status_o        (inj_status[h])
    );

    assign room_ok[h]     = (CqCountWidth'(host_desc[h].need) <= cq_free);
    assign host_chosen[h] = grant && (grant_host == HostIndexWidth'(h));
    assign host_sent[h]   = sent && (sent_host == HostIndexWidth'(h));
  end

  // Hosts take turns at a cluster that both want
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_first_q <= '0;
    end else if (grant) begin
      host_first_q <= grant_host + 1'b1;
    end
  end

  // ==========================================================================
  // Per-cluster state and candidates
  // ==========================================================================

  for (genvar c = 0; c < Clusters; c++) begin : gen_cluster
    hw_sched_cluster #(
        .Cluster(c)
    ) u_cluster (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .pwr_ok_i      (pwr_ok_i[c]),
        .chain_loaded_i(chain_loaded_i[c]),
        .host_desc_i   (host_desc),
        .room_ok_i     (room_ok),
        .host_first_i  (host_first_q),
        .cand_valid_o  (cand_valid[c]),
        .cand_host_o   (cand_host[c]),
        .grant_i       (cluster_grant[c]),
        .msg_i         (msg),
        .matched_o     (cluster_matched[c]),
        .release_o     (cluster_release[c]),
        .fence_o       (fence_o[c]),
        .status_o      (cl_status[c])
    );
  end

  // ==========================================================================
  // Cluster choice
  // ==========================================================================

  // One round-robin level over all clusters, so a whole packet is chosen
  // in a single cycle
  hw_rr_arb #(
      .Num(Clusters)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (cand_valid),
      .advance_i(grant),
      .grant_o  (arb_grant),
      .index_o  (arb_index),
      .valid_o  (arb_valid)
  );

  assign grant         = arb_valid && grant_ready;
  assign cluster_grant = grant ? arb_grant : '0;
  assign grant_host    = cand_host[arb_index];
  assign grant_desc    = host_desc[grant_host];

  // ==========================================================================
  // Injection
  // ==========================================================================

  hw_sched_stream u_stream (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .grant_i       (grant),
      .grant_host_i  (grant_host),
      .grant_vnet_i  (grant_desc.vnet),
      .grant_length_i(grant_desc.length),
      .grant_ready_o (grant_ready),
      .payload_i     (payload),
      .tx_valid_o    (tx_valid_o),
      .tx_ready_i    (tx_ready_i),
      .tx_flit_o     (tx_flit_o),
      .sent_o        (sent),
      .sent_host_o   (sent_host)
  );

  // ==========================================================================
  // Completion sink and queue
  // ==========================================================================

  hw_sched_sink #(
      .MeshX(MeshX),
      .MeshY(MeshY)
  ) u_sink (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rx_valid_i(rx_valid_i),
      .rx_ready_o(rx_ready_o),
      .rx_flit_i (rx_flit_i),
      .msg_o     (msg)
  );

  // Only the addressed cluster drives its outputs
  always_comb begin
    msg_matched = 1'b0;
    msg_release = '0;
    for (int unsigned c = 0; c < Clusters; c++) begin
      msg_matched = msg_matched | cluster_matched[c];
      msg_release = msg_release | cluster_release[c];
    end
  end

  hw_sched_cq u_cq (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .msg_i    (msg),
      .matched_i(msg_matched),
      .release_i(msg_release),
      .reserve_i(grant ? grant_desc.need : '0),
      .pop_i    (cq_pop),
      .head_o   (cq_head),
      .count_o  (cq_count),
      .free_o   (cq_free),
      .status_o (sched_status)
  );

  // ==========================================================================
  // Interrupt events
  // ==========================================================================

  always_comb begin
    irq_event_o                  = '0;
    irq_event_o[IRQ_CQ_NONEMPTY] = (cq_count != '0);
    irq_event_o[IRQ_INJ_ERROR]   = inj_error;
  end

  // The progress timeout is held for the fence timers, which are not in
  // this release
  logic unused_timeout;
  assign unused_timeout = ^{progress_timeout, grant_desc.cluster, grant_desc.unit};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT(SchedGrantIsCandidate_A, grant |-> grant_desc.valid)
  `HW_ASSERT(SchedGrantFits_A, grant |-> room_ok[grant_host])
  `HW_ASSERT(SchedOneClusterAnswers_A, $onehot0(cluster_matched))
  `HW_ASSERT(SchedNoFence_A, fence_o == '0)
  `HW_ASSERT(SchedCqLevel_A, irq_event_o[IRQ_CQ_NONEMPTY] == (cq_count != '0))

endmodule
