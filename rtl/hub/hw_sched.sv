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
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  reg_req_t                                        reg_req_i,
    output reg_rsp_t                                        reg_rsp_o,
    input  host_e                                           lock_owner_i,
    // Controller NI client side
    output logic       [    NumVnets-1:0]                   tx_valid_o,
    input  logic       [    NumVnets-1:0]                   tx_ready_i,
    output pkt_flit_t  [    NumVnets-1:0]                   tx_flit_o,
    input  logic       [    NumVnets-1:0]                   rx_valid_i,
    output logic       [    NumVnets-1:0]                   rx_ready_o,
    input  pkt_flit_t  [    NumVnets-1:0]                   rx_flit_i,
    // Cluster status
    input  logic       [    Clusters-1:0]                   pwr_ok_i,
    input  logic       [    Clusters-1:0]                   chain_loaded_i,
    output logic       [    Clusters-1:0]                   fence_o,
    output logic       [    Clusters-1:0]                   report_credit_o,
    // Jobs from DMA
    input  logic       [    Clusters-1:0]                   job_valid_i,
    input  logic       [    Clusters-1:0][JobCostWidth-1:0] job_cost_i,
    output logic       [    Clusters-1:0]                   job_admit_o,
    input  logic       [    Clusters-1:0]                   job_stop_i,
    // Job packets
    input  logic       [    Clusters-1:0]                   pkt_valid_i,
    input  pdma_pkt_t  [    Clusters-1:0]                   pkt_info_i,
    output logic                                            take_valid_o,
    output logic       [ClusterWidth-1:0]                   take_cluster_o,
    input  logic                                            dma_valid_i,
    output logic                                            dma_ready_o,
    input  pkt_flit_t                                       dma_flit_i,
    // Job events
    output logic                                            event_valid_o,
    input  logic                                            event_ready_i,
    output job_event_t                                      event_o,
    output logic       [     NumIrqs-1:0]                   irq_event_o,
    // Weights to the DMA refill
    output logic       [    Clusters-1:0][ WeightWidth-1:0] cl_weight_o
);

  `include "hw_assert.svh"

  localparam int unsigned Classes = Clusters + 1;
  localparam int unsigned ClassIndexWidth = $clog2(Classes);
  localparam int unsigned HostClassIndex = Clusters;

  // Register interface
  logic [NumHosts-1:0] data_write;
  logic [WordIndexWidth-1:0] data_index;
  logic [RegDataWidth-1:0] data;
  logic [NumHosts-1:0] commit;
  inj_commit_t commit_data;
  logic [NumHosts-1:0] commit_refused;
  logic [NumHosts-1:0][InjectWords-1:0][RegDataWidth-1:0] staging;
  inj_status_t [NumHosts-1:0] inj_status;
  logic [TimeoutWidth-1:0] progress_timeout;
  logic [JobCostWidth-1:0] budget;
  logic [JobTimeoutWidth-1:0] job_timeout;
  logic [WeightWidth-1:0] host_weight;
  logic [Clusters-1:0][WeightWidth-1:0] cl_weight;
  logic [Clusters-1:0] host_fence;
  logic [Clusters-1:0] host_release;
  logic [SlotWidth-1:0] slot_length;
  logic slot_write;
  slot_status_t slot_status;
  logic [SlipWidth-1:0] slot_held;
  logic inj_error;

  // Host class
  pkt_desc_t [NumHosts-1:0] host_desc;
  logic [NumHosts-1:0][MaxPacketFlits-1:0][PayloadWidth-1:0] payload;
  logic [NumHosts-1:0] room_ok;
  logic [Clusters-1:0][NumHosts-1:0] host_ok;
  logic [Clusters-1:0][NumHosts-1:0] host_held;
  logic [NumHosts-1:0] host_eligible;
  logic [NumHosts-1:0] host_waiting;
  logic [NumHosts-1:0] host_offered;
  logic [NumHosts-1:0] host_chosen;
  logic [NumHosts-1:0] host_sent;
  logic [HostIndexWidth-1:0] host_first_q;
  logic [HostIndexWidth-1:0] offer_host;
  logic [HostIndexWidth-1:0] grant_host;
  pkt_desc_t grant_desc;
  logic host_backlog;
  logic grant;
  logic grant_q;

  // Registered host offer
  logic offer_eligible_q;
  logic offer_held_q;
  logic [HostIndexWidth-1:0] offer_host_q;
  pkt_desc_t offer_desc_q;
  logic [Clusters-1:0] offer_cluster_q;
  logic [Clusters-1:0] offer_cluster;
  logic [Clusters-1:0] draining;
  logic [Clusters-1:0] job_busy;
  logic offer_blocked;
  logic host_room;
  logic [Clusters-1:0] cluster_grant;

  // Job state
  job_state_e [Clusters-1:0] job_state;
  logic [Clusters-1:0] job_admitted;
  logic [Clusters-1:0] job_eligible;
  logic [Clusters-1:0] job_held;
  logic [Clusters-1:0] held_slot;
  logic [Clusters-1:0] job_open;
  logic [Clusters-1:0] job_grant;
  pdma_pkt_t take_info;
  logic end_valid;
  logic end_ready;
  job_event_t end_event;
  logic [Clusters-1:0] end_taken;
  job_status_t job_status;
  logic [Clusters-1:0][JqCountWidth-1:0] jq_free;
  logic [Clusters-1:0][NeedWidth-1:0] cluster_need;
  logic [Clusters-1:0][NeedWidth-1:0] jq_reserve;

  // Cluster fences
  fence_state_e [Clusters-1:0] fence_state;
  logic [Clusters-1:0] active;
  logic [Clusters-1:0] fenced_now;
  logic fence_irq_q;
  cl_status_t [Clusters-1:0] cl_status;
  cl_ctrl_t [Clusters-1:0] cl_ctrl;

  // Weighted sharing
  logic [Classes-1:0] class_eligible;
  logic [Classes-1:0] class_held;
  logic [Classes-1:0] class_backlog;
  logic [Classes-1:0] class_idle;
  logic [Classes-1:0][LengthWidth-1:0] class_length;
  logic [Classes-1:0][WeightWidth-1:0] class_weight;
  logic [Classes-1:0] class_room;
  logic serve;
  logic serve_idle;
  logic serve_held;
  logic [Classes-1:0] serve_class;
  logic [ClassIndexWidth-1:0] serve_index;
  logic [WeightWidth-1:0] idle_weight;
  logic host_serve;
  logic job_take;
  logic take_valid_q;
  logic [ClusterWidth-1:0] take_cluster_q;
  logic [Clusters-1:0] take_hold;

  // Streamer and slot timer
  logic scan_free;
  logic scan_empty;
  logic ctrl_free;
  logic choice_push;
  choice_t choice;
  logic slot_first;
  logic slot_near_job;
  logic slot_near_host;
  logic head_loaded;
  logic [Classes-1:0] class_near;
  logic held_waits_q;
  logic head_offer;
  logic head_handed;

  // Completion sink
  rx_msg_t msg;
  logic [Clusters-1:0] cluster_matched;
  logic [Clusters-1:0] cluster_job_matched;
  logic [Clusters-1:0][ReleaseWidth-1:0] cluster_release;
  logic [Clusters-1:0][ReleaseWidth-1:0] cluster_job_release;
  logic msg_matched;
  logic msg_job_matched;
  logic [ReleaseWidth-1:0] msg_release;
  cq_entry_t cq_head;
  logic [CqCountWidth-1:0] cq_count;
  logic [CqCountWidth-1:0] cq_free;
  logic cq_pop;
  sched_status_t sched_status;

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
      .cl_ctrl_i         (cl_ctrl),
      .host_fence_o      (host_fence),
      .host_release_o    (host_release),
      .cl_weight_o       (cl_weight),
      .host_weight_o     (host_weight),
      .progress_timeout_o(progress_timeout),
      .slot_length_o     (slot_length),
      .slot_write_o      (slot_write),
      .slot_status_i     (slot_status),
      .slot_held_i       (slot_held),
      .budget_o          (budget),
      .job_timeout_o     (job_timeout),
      .job_status_i      (job_status),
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
  end

  // Host packet eligibility
  always_comb begin
    host_eligible = '0;
    host_waiting  = '0;
    for (int unsigned c = 0; c < Clusters; c++) begin
      host_eligible = host_eligible | host_ok[c];
      host_waiting  = host_waiting | host_held[c];
    end
  end

  // Hosts alternate, eligible packets before held ones
  assign host_offered = (host_eligible != '0) ? host_eligible : host_waiting;
  assign offer_host   = host_offered[host_first_q] ? host_first_q : host_first_q + 1'b1;
  assign host_backlog = (host_desc[0].valid || host_desc[1].valid);

  always_comb begin
    for (int unsigned c = 0; c < Clusters; c++) begin
      offer_cluster[c] = (host_desc[offer_host].cluster == ClusterWidth'(c));
    end
  end

  // The offer is registered to keep the pending descriptors out of the deficit
  // update. Credits, free entries and free units fall only by a host choice,
  // except that an unreserved answer takes an entry while more than 9 are free,
  // so the cycle after a choice gives the host class no room. Fence and job
  // state can change without a choice and are checked again where it is used.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_first_q     <= '0;
      grant_q          <= 1'b0;
      offer_eligible_q <= 1'b0;
      offer_held_q     <= 1'b0;
      offer_host_q     <= '0;
      offer_desc_q     <= '0;
      offer_cluster_q  <= '0;
    end else begin
      if (grant) begin
        host_first_q <= grant_host + 1'b1;
      end
      grant_q          <= grant;
      offer_eligible_q <= (host_eligible != '0);
      offer_held_q     <= (host_eligible == '0) && (host_waiting != '0);
      offer_host_q     <= offer_host;
      offer_desc_q     <= host_desc[offer_host];
      offer_cluster_q  <= offer_cluster;
    end
  end

  assign offer_blocked = ((offer_cluster_q & draining) != '0) ||
                         ((offer_desc_q.vnet == VNET_SCAN) && ((offer_cluster_q & job_busy) != '0));
  assign grant_host = offer_host_q;
  assign grant_desc = offer_desc_q;
  assign host_room = !grant_q && ((grant_desc.vnet == VNET_CTRL) ? ctrl_free : scan_free);

  // ==========================================================================
  // Per-cluster state and candidates
  // ==========================================================================

  for (genvar c = 0; c < Clusters; c++) begin : gen_cluster
    hw_sched_cluster #(
        .Cluster(c)
    ) u_cluster (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .pwr_ok_i          (pwr_ok_i[c]),
        .chain_loaded_i    (chain_loaded_i[c]),
        .progress_timeout_i(progress_timeout),
        .job_timeout_i     (job_timeout),
        .host_fence_i      (host_fence[c]),
        .host_release_i    (host_release[c]),
        .slot_length_i     (slot_length),
        .host_desc_i       (host_desc),
        .room_ok_i         (room_ok),
        .host_ok_o         (host_ok[c]),
        .host_held_o       (host_held[c]),
        .host_grant_i      (cluster_grant[c]),
        .host_grant_desc_i (grant_desc),
        .job_state_i       (job_state[c]),
        .pkt_valid_i       (pkt_valid_i[c]),
        .pkt_info_i        (pkt_info_i[c]),
        .free_i            (jq_free[c]),
        .job_eligible_o    (job_eligible[c]),
        .job_held_o        (job_held[c]),
        .job_grant_i       (job_grant[c]),
        .held_slot_i       (held_slot[c]),
        .job_open_o        (job_open[c]),
        .msg_i             (msg),
        .matched_cq_o      (cluster_matched[c]),
        .matched_jq_o      (cluster_job_matched[c]),
        .release_cq_o      (cluster_release[c]),
        .release_jq_o      (cluster_job_release[c]),
        .fence_state_o     (fence_state[c]),
        .fenced_now_o      (fenced_now[c]),
        .fence_o           (fence_o[c]),
        .status_o          (cl_status[c]),
        .ctrl_o            (cl_ctrl[c])
    );

    assign active[c]        = (fence_state[c] == FENCE_ACTIVE);
    assign job_admitted[c]  = (job_state[c] == JOB_ADMITTED);
    assign job_busy[c]      = (job_state[c] == JOB_ADMITTED) || (job_state[c] == JOB_ENDING);
    assign draining[c]      = (fence_state[c] == FENCE_DRAINING);
    assign cluster_grant[c] = grant && (grant_desc.cluster == ClusterWidth'(c));
    assign job_grant[c]     = job_take && (serve_index == ClassIndexWidth'(c));
    assign held_slot[c]     = serve_held && serve_class[c];
    assign cluster_need[c]  = job_need(pkt_info_i[c].len, pkt_info_i[c].answers);
    assign jq_reserve[c]    = job_grant[c] ? cluster_need[c] : '0;
  end

  // ==========================================================================
  // Jobs and admission
  // ==========================================================================

  always_comb begin
    take_info = '0;
    for (int unsigned c = 0; c < Clusters; c++) begin
      if (serve_index == ClassIndexWidth'(c)) begin
        take_info = pkt_info_i[c];
      end
    end
  end

  hw_sched_job #(
      .Clusters(Clusters)
  ) u_job (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .budget_i    (budget),
      .job_valid_i (job_valid_i),
      .job_cost_i  (job_cost_i),
      .job_admit_o (job_admit_o),
      .job_stop_i  (job_stop_i),
      .take_i      (job_grant),
      .take_last_i (take_info.last),
      .active_i    (active),
      .fenced_now_i(fenced_now),
      .job_open_i  (job_open),
      .state_o     (job_state),
      .end_valid_o (end_valid),
      .end_ready_i (end_ready),
      .end_event_o (end_event),
      .end_taken_i (end_taken),
      .status_o    (job_status)
  );

  // ==========================================================================
  // Weighted sharing
  // ==========================================================================

  // The DMA's offer in the cycle after a choice still shows the chosen packet.
  // That cluster is shown as eligible with nothing to pay and no room, so the
  // round robin waits at it for the cycle and keeps its deficit.
  always_comb begin
    for (int unsigned c = 0; c < Clusters; c++) begin
      class_eligible[c] = job_eligible[c] || take_hold[c];
      class_held[c]     = job_held[c] && !take_hold[c];
      class_backlog[c]  = job_admitted[c];
      class_idle[c]     = !active[c];
      class_length[c]   = take_hold[c] ? '0 : pkt_info_i[c].len;
      class_weight[c]   = cl_weight[c];
      class_room[c]     = scan_free && !take_hold[c];
      class_near[c]     = slot_near_job && !head_loaded;
    end
    class_eligible[HostClassIndex] = offer_eligible_q && !offer_blocked;
    class_held[HostClassIndex]     = offer_held_q && !offer_blocked;
    class_backlog[HostClassIndex]  = host_backlog;
    class_idle[HostClassIndex]     = 1'b0;
    class_length[HostClassIndex]   = grant_desc.length;
    class_weight[HostClassIndex]   = host_weight;
    class_room[HostClassIndex]     = host_room;
    class_near[HostClassIndex]     = slot_near_host && !head_loaded;
  end

  hw_sched_drr #(
      .Classes(Classes)
  ) u_drr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .eligible_i   (class_eligible),
      .held_i       (class_held),
      .backlog_i    (class_backlog),
      .idle_i       (class_idle),
      .length_i     (class_length),
      .weight_i     (class_weight),
      .room_i       (class_room),
      .scan_free_i  (scan_free),
      .scan_empty_i (scan_empty),
      .near_i       (class_near),
      .serve_o      (serve),
      .idle_o       (serve_idle),
      .held_o       (serve_held),
      .class_o      (serve_class),
      .index_o      (serve_index),
      .idle_weight_o(idle_weight)
  );

  assign host_serve = serve && serve_class[HostClassIndex];
  assign job_take   = serve && !serve_class[HostClassIndex];
  assign grant      = host_serve;

  // Registered take
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_valid_q   <= 1'b0;
      take_cluster_q <= '0;
    end else begin
      take_valid_q <= job_take;
      if (job_take) begin
        take_cluster_q <= ClusterWidth'(serve_index);
      end
    end
  end

  for (genvar c = 0; c < Clusters; c++) begin : gen_take_hold
    assign take_hold[c] = take_valid_q && (take_cluster_q == ClusterWidth'(c));
  end

  assign take_valid_o   = take_valid_q;
  assign take_cluster_o = take_cluster_q;

  // ==========================================================================
  // Injection
  // ==========================================================================

  hw_sched_pace u_pace (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .length_i    (slot_length),
      .clear_i     (slot_write),
      .offer_i     (head_offer),
      .handed_i    (head_handed),
      .held_i      (serve_held),
      .first_o     (slot_first),
      .near_job_o  (slot_near_job),
      .near_host_o (slot_near_host),
      .status_o    (slot_status),
      .held_count_o(slot_held)
  );

  always_comb begin
    choice        = '0;
    choice.source = SOURCE_IDLE;
    choice.vnet   = VNET_SCAN;
    choice.length = serve_held ? RunWidth'(1) : RunWidth'(idle_weight);
    if (host_serve) begin
      choice.source = SOURCE_HOST;
      choice.host   = grant_host;
      choice.vnet   = grant_desc.vnet;
      choice.length = RunWidth'(grant_desc.length);
    end else if (job_take) begin
      choice.source = SOURCE_DMA;
      choice.vnet   = VNET_SCAN;
      choice.length = RunWidth'(take_info.len);
    end
  end

  assign choice_push = serve || serve_idle || serve_held;

  hw_sched_stream u_stream (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (choice_push),
      .choice_i     (choice),
      .scan_free_o  (scan_free),
      .scan_empty_o (scan_empty),
      .ctrl_free_o  (ctrl_free),
      .payload_i    (payload),
      .dma_valid_i  (dma_valid_i),
      .dma_ready_o  (dma_ready_o),
      .dma_flit_i   (dma_flit_i),
      .tx_valid_o   (tx_valid_o),
      .tx_ready_i   (tx_ready_i),
      .tx_flit_o    (tx_flit_o),
      .first_i      (slot_first),
      .offer_o      (head_offer),
      .head_loaded_o(head_loaded),
      .handed_o     (head_handed),
      .sent_o       (host_sent)
  );

  // ==========================================================================
  // Completion sink and queues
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

  // Addressed cluster drives outputs
  always_comb begin
    msg_matched     = 1'b0;
    msg_job_matched = 1'b0;
    msg_release     = '0;
    for (int unsigned c = 0; c < Clusters; c++) begin
      msg_matched = msg_matched | cluster_matched[c];
      msg_job_matched = msg_job_matched | cluster_job_matched[c];
      msg_release = msg_release | cluster_release[c];
    end
  end

  hw_sched_cq #(
      .Clusters(Clusters)
  ) u_cq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .msg_i          (msg),
      .matched_i      (msg_matched),
      .job_answer_i   (msg_job_matched),
      .release_i      (msg_release),
      .reserve_i      (grant ? grant_desc.need : '0),
      .pop_i          (cq_pop),
      .head_o         (cq_head),
      .count_o        (cq_count),
      .free_o         (cq_free),
      .status_o       (sched_status),
      .report_credit_o(report_credit_o)
  );

  hw_sched_jq #(
      .Clusters(Clusters)
  ) u_jq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .msg_i        (msg),
      .matched_i    (cluster_job_matched),
      .release_i    (cluster_job_release),
      .reserve_i    (jq_reserve),
      .end_valid_i  (end_valid),
      .end_ready_o  (end_ready),
      .end_event_i  (end_event),
      .event_valid_o(event_valid_o),
      .event_ready_i(event_ready_i),
      .event_o      (event_o),
      .end_taken_o  (end_taken),
      .free_o       (jq_free)
  );

  // ==========================================================================
  // Interrupt events
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_irq_q <= 1'b0;
    end else begin
      fence_irq_q <= (fenced_now != '0);
    end
  end

  always_comb begin
    irq_event_o                  = '0;
    irq_event_o[IRQ_CQ_NONEMPTY] = (cq_count != '0);
    irq_event_o[IRQ_FENCE]       = fence_irq_q;
    irq_event_o[IRQ_INJ_ERROR]   = inj_error;
  end

  // Weights to the DMA
  assign cl_weight_o = cl_weight;

  logic unused_desc;
  assign unused_desc = ^{grant_desc.unit, grant_desc.valid, take_info.answers};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Held slot waiting for its slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_waits_q <= 1'b0;
    end else if (serve_held) begin
      held_waits_q <= 1'b1;
    end else if (slot_first) begin
      held_waits_q <= 1'b0;
    end
  end

  `HW_ASSERT(SchedGrantIsCandidate_A,
             grant |-> host_desc[grant_host].valid && host_eligible[grant_host])
  `HW_ASSERT(SchedGrantFits_A, grant |-> room_ok[grant_host])
  `HW_ASSERT(SchedOfferMatchesHost_A, grant |-> host_desc[grant_host] == grant_desc)
  `HW_ASSERT(SchedOfferOneCluster_A, grant |-> $onehot(offer_cluster_q))
  `HW_ASSERT(SchedOneOfferKind_A, !(offer_eligible_q && offer_held_q))
  `HW_ASSERT(SchedHeldOnlyScan_A,
             serve_held && serve_class[HostClassIndex] |-> grant_desc.vnet == VNET_SCAN)
  `HW_ASSERT(SchedHeldActive_A, serve_held |-> (serve_class & {1'b1, active}) != '0)
  `HW_ASSERT(SchedHeldOnePerSlot_A, serve_held |-> !held_waits_q)
  `HW_ASSERT(SchedHeldTakesNext_A, held_waits_q && slot_first |-> !head_offer)
  `HW_ASSERT(SchedOneClusterAnswers_A, $onehot0(cluster_matched | cluster_job_matched))
  `HW_ASSERT(SchedCqLevel_A, irq_event_o[IRQ_CQ_NONEMPTY] == (cq_count != '0))
  `HW_ASSERT(SchedOneTakePerChoice_A, job_take |-> $onehot(job_grant))
  `HW_ASSERT(SchedNoTakeWhileHeld_A, (job_grant & take_hold) == '0)
  `HW_ASSERT(SchedTakeOffered_A, (job_grant & ~pkt_valid_i) == '0)
  `HW_ASSERT(SchedTakeActive_A, (job_grant & ~(active & job_admitted)) == '0)
  `HW_ASSERT(SchedTakeCluster_A, take_valid_o |-> 32'(take_cluster_o) < Clusters)
  `HW_ASSERT(SchedNoIdleForActive_A, serve_idle |-> (serve_class & {1'b0, ~active}) != '0)
  `HW_ASSERT(SchedFenceMatchesState_A, fence_o == ~active)

  for (genvar c = 0; c < Clusters; c++) begin : gen_assert
    `HW_ASSERT(SchedHostOkOwnCluster_A,
               (host_ok[c] & ~{host_desc[1].cluster == ClusterWidth'(c),
                               host_desc[0].cluster == ClusterWidth'(c)}) == '0)
  end

endmodule
