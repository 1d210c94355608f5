// ============================================================================
// hw_sched_fv.sv  Scheduler between free hosts, clusters and DMA
// ============================================================================

module hw_sched_fv
  import hw_pkg::*;
  import hw_reg_pkg::*;
  import hw_sched_pkg::*;
#(
    localparam int unsigned MeshX    = 2,
    localparam int unsigned MeshY    = 1,
    localparam int unsigned Clusters = MeshX * MeshY
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input reg_req_t                                   reg_req_i,
    input host_e                                      lock_owner_i,
    input logic      [NumVnets-1:0]                   tx_ready_i,
    input logic      [NumVnets-1:0]                   rx_valid_i,
    input pkt_flit_t [NumVnets-1:0]                   rx_flit_i,
    input logic      [Clusters-1:0]                   pwr_ok_i,
    input logic      [Clusters-1:0]                   chain_loaded_i,
    input logic      [Clusters-1:0]                   job_valid_i,
    input logic      [Clusters-1:0][JobCostWidth-1:0] job_cost_i,
    input logic      [Clusters-1:0]                   job_stop_i,
    input logic      [Clusters-1:0]                   pkt_valid_i,
    input pdma_pkt_t [Clusters-1:0]                   pkt_info_i,
    input logic                                       dma_valid_i,
    input pkt_flit_t                                  dma_flit_i,
    input logic                                       event_ready_i
);

  `include "hw_assert.svh"

  logic [NumVnets-1:0] tx_valid;
  pkt_flit_t [NumVnets-1:0] tx_flit;
  logic [NumVnets-1:0] rx_ready;
  logic [Clusters-1:0] fence;
  logic [Clusters-1:0] job_admit;
  logic take_valid;
  logic [ClusterWidth-1:0] take_cluster;
  logic dma_ready;
  logic event_valid;
  job_event_t event_data;
  reg_rsp_t reg_rsp;
  logic [NumIrqs-1:0] irq_event;

  hw_sched #(
      .MeshX(MeshX),
      .MeshY(MeshY)
  ) u_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .reg_req_i     (reg_req_i),
      .reg_rsp_o     (reg_rsp),
      .lock_owner_i  (lock_owner_i),
      .tx_valid_o    (tx_valid),
      .tx_ready_i    (tx_ready_i),
      .tx_flit_o     (tx_flit),
      .rx_valid_i    (rx_valid_i),
      .rx_ready_o    (rx_ready),
      .rx_flit_i     (rx_flit_i),
      .pwr_ok_i      (pwr_ok_i),
      .chain_loaded_i(chain_loaded_i),
      .fence_o       (fence),
      .report_credit_o(),
      .job_valid_i   (job_valid_i),
      .job_cost_i    (job_cost_i),
      .job_admit_o   (job_admit),
      .job_stop_i    (job_stop_i),
      .pkt_valid_i   (pkt_valid_i),
      .pkt_info_i    (pkt_info_i),
      .take_valid_o  (take_valid),
      .take_cluster_o(take_cluster),
      .dma_valid_i   (dma_valid_i),
      .dma_ready_o   (dma_ready),
      .dma_flit_i    (dma_flit_i),
      .event_valid_o (event_valid),
      .event_ready_i (event_ready_i),
      .event_o       (event_data),
      .irq_event_o   (irq_event),
      .cl_weight_o   ()
  );

  logic unused_outputs;
  assign unused_outputs = ^{tx_valid, tx_flit, rx_ready, fence, job_admit, take_valid, take_cluster,
                            dma_ready, event_data, reg_rsp, irq_event};

`ifdef FORMAL
  `include "hw_fv_reset.svh"

  // A queue slot holds an entry when it lies from the read pointer up to the
  // write pointer, wrapping. Comparisons with the slot number keep the
  // induction step small, where the age of each slot would not.
  function automatic logic f_live(logic [5:0] slot, logic [5:0] rd_ptr, logic [5:0] wr_ptr,
                                  logic some);
    if (rd_ptr < wr_ptr) begin
      return slot >= rd_ptr && slot < wr_ptr;
    end else begin
      return some && (slot >= rd_ptr || slot < wr_ptr);
    end
  endfunction

  // ==========================================================================
  // Rules at the ports
  // ==========================================================================

  // The NI of a cluster returns a credit only for a packet that it took, so
  // a CREDIT never returns more than the packets uncredited
  for (genvar c = 0; c < Clusters; c++) begin : gen_credit_rule
    always_comb begin
      if (u_sched.gen_cluster[c].u_cluster.credit_msg) begin
        assume (4'(u_sched.gen_cluster[c].u_cluster.credit_fields.scan)
                <= 4'(u_sched.gen_cluster[c].u_cluster.scan_count_q));
        assume (4'(u_sched.gen_cluster[c].u_cluster.credit_fields.ctrl)
                + 4'(u_sched.gen_cluster[c].u_cluster.ctrl_credits_q) <= 4'(CtrlQueuePackets));
      end
    end
  end

  // Width of the reservation counts below
  localparam int unsigned HeldWidth = 8;

  // ==========================================================================
  // Served class
  // ==========================================================================

  // The queue proofs cut the round robin, the pacing and the streamer, so
  // that their outputs are free, and take this rule of the round robin as
  // an assumption. Task serve proves it on the whole unit.
  logic f_serve_legal;

  assign f_serve_legal = !u_sched.serve || (u_sched.serve_index < 2'(Clusters + 1)
      && u_sched.serve_class == 3'b001 << u_sched.serve_index
      && (u_sched.serve_class & u_sched.class_eligible & u_sched.class_room) != '0);

`ifdef SCHED_FV_CUT
  always_comb begin
    if (!f_first) begin
      assume (f_serve_legal);
    end
  end
`endif

`ifdef SCHED_FV_SERVE
  ServeLegal_P :
  assert property (@(posedge clk_i) f_first || f_serve_legal);
  DrrPosition_L :
  assert property (@(posedge clk_i) f_first || (u_sched.u_drr.current_q != '0
      && (u_sched.u_drr.current_q & (u_sched.u_drr.current_q - 1'b1)) == '0));
`endif

`ifdef SCHED_FV_QUEUES
  // Completion queue: a matched answer always has room, and queued plus
  // reserved entries never exceed the depth
  CqMatchedHasRoom_P :
  assert property (@(posedge clk_i) f_first || !(u_sched.u_cq.answer && u_sched.u_cq.matched_i)
      || u_sched.u_cq.push_ready);
  CqNoOverbook_P :
  assert property (@(posedge clk_i) f_first
      || u_sched.u_cq.count_sum + u_sched.u_cq.reserved_sum <= 7'(CqDepth));
`endif

`ifdef SCHED_FV_EVENTS
  // Job event queue: never overflows, and each cluster's answers plus
  // reservations fit its own entries
  JqNoOverflow_P :
  assert property (@(posedge clk_i) f_first || 6'(u_sched.u_jq.count_q)
      + 6'(u_sched.u_jq.answer_push) + 6'(u_sched.u_jq.end_push)
      <= 6'(u_sched.u_jq.Depth) + 6'(u_sched.u_jq.pop));
  for (genvar c = 0; c < Clusters; c++) begin : gen_jq_room
    JqNoOverbook_P :
    assert property (@(posedge clk_i) f_first || 7'(u_sched.u_jq.answers_sum[c])
        + 7'(u_sched.u_jq.reserved_sum[c]) <= 7'(ClusterAnswerEntries));
    JqFreeEvents_L :
    assert property (@(posedge clk_i) f_first
        || u_sched.u_jq.free_q[c] == JqCountWidth'(ClusterAnswerEntries)
           - u_sched.u_jq.answers_q[c] - u_sched.u_jq.reserved_q[c]);
  end
`endif

`ifdef SCHED_FV_ROOM
  // ==========================================================================
  // Answer room and allowance
  // ==========================================================================

  // Allowance of each cluster by the rule: a slot placed for the cluster
  // adds S, a take of count k subtracts 4k, the value saturates at the
  // ceiling, and it is cleared while the cluster is not ACTIVE or its job
  // not Admitted
  logic [Clusters-1:0][AllowanceWidth-1:0] f_allowance_q;
  logic [Clusters-1:0][NeedWidth-1:0] f_count;
  logic [Clusters-1:0][AllowanceWidth+1:0] f_budget;
  logic [Clusters-1:0][AllowanceWidth+1:0] f_after_take;
  logic [Clusters-1:0] f_open;
  logic [Clusters-1:0] f_within;
  logic [Clusters-1:0] f_room;
  logic [Clusters-1:0] f_path;

  for (genvar c = 0; c < Clusters; c++) begin : gen_room_rule
    assign f_count[c] = (pkt_info_i[c].len == LengthWidth'(1)) ? NeedWidth'(1)
                                                              : pkt_info_i[c].answers;
    assign f_budget[c] = (AllowanceWidth + 2)'(f_allowance_q[c])
        + (AllowanceWidth + 2)'(u_sched.slot_length);
    assign f_after_take[c] = f_budget[c] - (AllowanceWidth + 2)'(4 * f_count[c]);
    assign f_open[c] = u_sched.fence_state[c] == FENCE_ACTIVE
        && u_sched.job_state[c] == JOB_ADMITTED;
    assign f_within[c] = f_budget[c] >= (AllowanceWidth + 2)'(4 * f_count[c]);
    assign f_room[c] = 7'(f_count[c]) <= 7'(u_sched.u_jq.free_q[c]);
    assign f_path[c] = u_sched.gen_cluster[c].u_cluster.scan_credits_q != '0
        && (u_sched.gen_cluster[c].u_cluster.scan_live
            & ~u_sched.gen_cluster[c].u_cluster.scan_job_q) == '0;

    always_ff @(posedge clk_i) begin
      if (!rst_ni || !f_open[c]) begin
        f_allowance_q[c] <= '0;
      end else if (u_sched.held_slot[c] && !f_within[c]) begin
        f_allowance_q[c] <= (f_budget[c] > (AllowanceWidth + 2)'(128)) ? AllowanceWidth'(128)
                                                                       : AllowanceWidth'(f_budget[c]);
      end else if (u_sched.job_grant[c]) begin
        f_allowance_q[c] <= (f_after_take[c] > (AllowanceWidth + 2)'(128)) ? AllowanceWidth'(128)
                                                                           : AllowanceWidth'(f_after_take[c]);
      end
    end

    AllowanceRule_P :
    assert property (@(posedge clk_i) f_first
        || u_sched.gen_cluster[c].u_cluster.allowance_q == f_allowance_q[c]);
    AllowanceMax_P :
    assert property (@(posedge clk_i) f_first
        || u_sched.gen_cluster[c].u_cluster.allowance_q <= AllowanceWidth'(128));

    // A take is within its allowance and its cluster's free entries
    TakeWithin_P :
    assert property (@(posedge clk_i) f_first || !u_sched.job_grant[c]
        || (f_within[c] && f_room[c]));

    // A packet ready, with a credit, within its allowance and its cluster's
    // free entries is eligible and never held
    NeverHeldForRoom_P :
    assert property (@(posedge clk_i) f_first
        || !(f_open[c] && pkt_valid_i[c] && f_path[c] && f_within[c] && f_room[c])
        || (u_sched.job_eligible[c] && !u_sched.class_held[c]));

    // Consecutive takes never reserve beyond the cluster's free entries
    TakeFits_P :
    assert property (@(posedge clk_i) f_first
        || 7'(u_sched.u_jq.reserve_i[c]) <= 7'(u_sched.u_jq.free_q[c]));
    JqFree_L :
    assert property (@(posedge clk_i) f_first
        || u_sched.u_jq.free_q[c] == JqCountWidth'(ClusterAnswerEntries)
           - u_sched.u_jq.answers_q[c] - u_sched.u_jq.reserved_q[c]);
  end

  RoomPosition_L :
  assert property (@(posedge clk_i) f_first || (u_sched.u_drr.current_q != '0
      && (u_sched.u_drr.current_q & (u_sched.u_drr.current_q - 1'b1)) == '0));
`endif

`ifdef SCHED_FV_RESERVE
  // ==========================================================================
  // Reservations held by the clusters
  // ==========================================================================

  `define FV_CL(c) u_sched.gen_cluster[c].u_cluster

  // Every reserved entry is held by a command or an uncredited SCAN packet,
  // or is a remainder given back in the cycle before. The reservation of
  // each cluster is kept apart here: entries reserved by its packets, less
  // its matched answers and its remainders given back.
  logic [Clusters-1:0][HeldWidth-1:0] f_cq_reserved_q;
  logic [Clusters-1:0][ReleaseWidth-1:0] f_cq_release_q;

  for (genvar c = 0; c < Clusters; c++) begin : gen_cq_share
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        f_cq_reserved_q[c] <= '0;
        f_cq_release_q[c]  <= '0;
      end else begin
        f_cq_reserved_q[c] <= f_cq_reserved_q[c]
            + (u_sched.cluster_grant[c] ? HeldWidth'(u_sched.grant_desc.need) : '0)
            - HeldWidth'(u_sched.cluster_matched[c] && u_sched.u_cq.answer)
            - HeldWidth'(f_cq_release_q[c]);
        f_cq_release_q[c] <= u_sched.cluster_release[c];
      end
    end

    // Entries of each command and each window slot, with what they gave back
    // in the cycle before, and what they gain and lose in this cycle
    logic [NumUnits-1:0][HeldWidth-1:0] f_unit_res_q;
    logic [NumUnits-1:0][ReleaseWidth-1:0] f_unit_rel_q;
    logic [ScanWindow-1:0][HeldWidth-1:0] f_slot_res_q;
    logic [ScanWindow-1:0][ReleaseWidth-1:0] f_slot_rel_q;
    logic [7:0][HeldWidth-1:0] f_leaf;
    logic [7:0][HeldWidth-1:0] f_add;
    logic [7:0][HeldWidth-1:0] f_sub;
    logic [7:0][HeldWidth-1:0] f_rel;
    logic [HeldWidth-1:0] f_sum;
    logic [HeldWidth-1:0] f_given;

    always_comb begin
      for (int unsigned u = 0; u < NumUnits; u++) begin
        f_leaf[u] = f_unit_res_q[u];
        f_add[u]  = (`FV_CL(c).ctrl_spend && u_sched.grant_desc.unit == unit_e'(u))
            ? HeldWidth'(u_sched.grant_desc.need) : '0;
        f_sub[u]  = HeldWidth'(`FV_CL(c).unit_matched && u_sched.msg.unit == unit_e'(u)
                               && u_sched.u_cq.answer);
        f_rel[u]  = HeldWidth'(f_unit_rel_q[u]);
      end
      for (int unsigned i = 0; i < ScanWindow; i++) begin
        f_leaf[NumUnits+i] = f_slot_res_q[i];
        f_add[NumUnits+i]  = (`FV_CL(c).host_scan_spend && `FV_CL(c).scan_tail == ScanPtrWidth'(i))
            ? HeldWidth'(u_sched.grant_desc.need) : '0;
        f_sub[NumUnits+i]  = HeldWidth'(`FV_CL(c).scan_charge[i] && !`FV_CL(c).scan_job_q[i]
                                        && u_sched.u_cq.answer);
        f_rel[NumUnits+i]  = HeldWidth'(f_slot_rel_q[i]);
      end
    end

    for (genvar u = 0; u < NumUnits; u++) begin : gen_unit
      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          f_unit_res_q[u] <= '0;
          f_unit_rel_q[u] <= '0;
        end else begin
          f_unit_res_q[u] <= f_unit_res_q[u] + f_add[u] - f_sub[u] - f_rel[u];
          f_unit_rel_q[u] <= (u_sched.msg.unit == unit_e'(u)) ? `FV_CL(c).unit_release : '0;
        end
      end

      CqUnitHeld_L :
      assert property (@(posedge clk_i) f_first || f_unit_res_q[u]
          == HeldWidth'(`FV_CL(c).unit_left_q[u]) + HeldWidth'(f_unit_rel_q[u]));
    end

    for (genvar i = 0; i < ScanWindow; i++) begin : gen_slot
      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          f_slot_res_q[i] <= '0;
          f_slot_rel_q[i] <= '0;
        end else begin
          f_slot_res_q[i] <= f_slot_res_q[i] + f_add[NumUnits+i] - f_sub[NumUnits+i]
              - f_rel[NumUnits+i];
          f_slot_rel_q[i] <= (`FV_CL(c).scan_popped[i] && !`FV_CL(c).scan_job_q[i])
              ? ReleaseWidth'(`FV_CL(c).scan_left_q[i]) : '0;
        end
      end

      CqSlotHeld_L :
      assert property (@(posedge clk_i) f_first || f_slot_res_q[i]
          == (`FV_CL(c).scan_job_q[i] ? '0 : HeldWidth'(`FV_CL(c).scan_left_q[i]))
             + HeldWidth'(f_slot_rel_q[i]));
    end

    hw_sched_fv_sum #(
        .Width(HeldWidth)
    ) u_sum (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .check_i   (!f_first),
        .leaf_i    (f_leaf),
        .add_i     (f_add),
        .sub_i     (f_sub),
        .rel_i     (f_rel),
        .sum_o     (f_sum),
        .rel_o     (f_given),
        .half_o    (),
        .half_rel_o()
    );

    CqClusterHeld_L :
    assert property (@(posedge clk_i) f_first
        || (f_cq_reserved_q[c] == f_sum && HeldWidth'(f_cq_release_q[c]) == f_given));
  end

  CqShares_L :
  assert property (@(posedge clk_i) f_first
      || (HeldWidth'(u_sched.u_cq.reserved_q) == f_cq_reserved_q[0] + f_cq_reserved_q[1]
          && u_sched.u_cq.release_q == (f_cq_release_q[0] | f_cq_release_q[1])
          && (f_cq_release_q[0] == '0 || f_cq_release_q[1] == '0)));
  CqFree_L :
  assert property (@(posedge clk_i) f_first
      || u_sched.u_cq.free_q == 6'(CqDepth) - u_sched.u_cq.answers - u_sched.u_cq.reserved_q);

  // Cluster state: the window of uncredited SCAN packets, and entries held
  // only by live packets and outstanding commands
  for (genvar c = 0; c < Clusters; c++) begin : gen_cluster_lemma
    ScanWindow_L :
    assert property (@(posedge clk_i) f_first || (
    `FV_CL(c).scan_count_q
    <= 3'(ScanWindow) && 4'(
    `FV_CL(c).scan_credits_q
    ) + 4'(
    `FV_CL(c).scan_count_q
    ) == 4'(ScanWindow) &&
    `FV_CL(c).ctrl_credits_q
    <= 3'(CtrlQueuePackets)));
    ScanDead_L :
    assert property (@(posedge clk_i) f_first || (
    `FV_CL(c).scan_job_q
    & ~
    `FV_CL(c).scan_live
    ) == '0);
    for (genvar i = 0; i < ScanWindow; i++) begin : gen_entry
      ScanDeadEmpty_L :
      assert property (@(posedge clk_i) f_first ||
      `FV_CL(c).scan_live[i]
      ||
      `FV_CL(c).scan_left_q[i]
      == '0);
    end
    for (genvar u = 0; u < NumUnits; u++) begin : gen_unit
      UnitIdle_L :
      assert property (@(posedge clk_i) f_first ||
      `FV_CL(c).outstanding_q[u]
      ||
      `FV_CL(c).unit_left_q[u]
      == '0);
      UnitBound_L :
      assert property (@(posedge clk_i) f_first ||
      `FV_CL(c).unit_left_q[u]
      <= NeedWidth'(MaxAnswers));
    end
    NoScanCommand_L :
    assert property (@(posedge clk_i) f_first || !`FV_CL(c).outstanding_q[UNIT_SCAN]);
  end
  `undef FV_CL

  for (genvar h = 0; h < NumHosts; h++) begin : gen_host_lemma
    HostNeed_L :
    assert property (@(posedge clk_i) f_first || !u_sched.gen_host[h].u_host.pending_q
        || (u_sched.gen_host[h].u_host.pending_desc_q.need <= NeedWidth'(MaxAnswers)
            && u_sched.gen_host[h].u_host.pending_desc_q.cluster < ClusterWidth'(Clusters)
            && (u_sched.gen_host[h].u_host.pending_desc_q.vnet == VNET_SCAN)
               == (u_sched.gen_host[h].u_host.pending_desc_q.unit == UNIT_SCAN)
            && (u_sched.gen_host[h].u_host.pending_desc_q.vnet == VNET_SCAN
                || u_sched.gen_host[h].u_host.pending_desc_q.vnet == VNET_CTRL)));

  end

`ifndef SCHED_FV_CUT
  // One class visited at a time
  logic [Clusters:0] f_current;

  assign f_current = u_sched.u_drr.current_q;

  DrrOneCurrent_L :
  assert property (@(posedge clk_i) f_first
      || (f_current != '0 && (f_current & (f_current - 1'b1)) == '0));
`endif

  CqLevel_L :
  assert property (@(posedge clk_i) f_first
      || 7'(u_sched.u_cq.answers) + 7'(u_sched.u_cq.reserved_q) <= 7'(CqDepth));
  CqReports_L :
  assert property (@(posedge clk_i) f_first
      || u_sched.u_cq.reports_q == 6'($countones(u_sched.u_cq.report_busy_q)));

`endif

`ifdef SCHED_FV_REPORTS
  // ==========================================================================
  // Report entries and credits
  // ==========================================================================

  // The LRC of each cluster holds one report credit from reset, spends it on
  // a report and gets it back on report_credit_o. Here the credit is taken
  // when the report is decoded, which also covers its time in the mesh.
  localparam int unsigned CqSlots = CqDepth + Clusters;
  localparam int unsigned EntryBits = $bits(cq_entry_t);

  logic [Clusters-1:0] f_report_msg;
  logic [Clusters-1:0] f_lrc_credit_q;

  for (genvar c = 0; c < Clusters; c++) begin : gen_report_rule
    assign f_report_msg[c] = u_sched.msg.valid && u_sched.msg.from_cluster
        && u_sched.msg.kind == KIND_REPORT && u_sched.msg.entry.cluster == ClusterWidth'(c);

    always_ff @(posedge clk_i) begin
      if (!rst_ni || u_sched.u_cq.report_credit_q[c]) begin
        f_lrc_credit_q[c] <= 1'b1;
      end else if (f_report_msg[c]) begin
        f_lrc_credit_q[c] <= 1'b0;
      end
    end

    always_comb begin
      if (!f_first && f_report_msg[c]) begin
        assume (f_lrc_credit_q[c]);
      end
    end

    // One credit a cluster, at the LRC, in a queued report or on its way back
    ReportCreditOne_P :
    assert property (@(posedge clk_i) f_first || 2'(f_lrc_credit_q[c])
        + 2'(u_sched.u_cq.report_busy_q[c]) + 2'(u_sched.u_cq.report_credit_q[c]) == 2'd1);
  end

  // A report sent with its credit is queued in its cluster's report entry
  ReportQueued_P :
  assert property (@(posedge clk_i) f_first || f_report_msg == '0
      || (u_sched.u_cq.report_push && u_sched.u_cq.push_ready));

  // Decoded message of the sink, from a cluster of the build
  SinkMessage_L :
  assert property (@(posedge clk_i) f_first || !u_sched.msg.valid
      || ((!u_sched.msg.from_cluster || u_sched.msg.entry.cluster < ClusterWidth'(Clusters))
          && (u_sched.msg.kind != KIND_REPORT || u_sched.msg.from_cluster)));

  // Marked entries in the queue. The slot of each cluster's report is
  // recorded when it is queued, so that every marked entry is tied to one
  // busy flag without counting entries.
  logic [CqSlots-1:0] f_cq_live;
  logic [CqSlots-1:0] f_cq_marked;
  logic [CqSlots-1:0][ClusterWidth-1:0] f_cq_cluster;
  logic [Clusters-1:0][5:0] f_report_slot_q;

  always_comb begin
    for (int unsigned i = 0; i < CqSlots; i++) begin
      logic [EntryBits:0] slot;
      cq_entry_t entry;
      slot  = u_sched.u_cq.u_queue.mem_q[i];
      entry = cq_entry_t'(slot[EntryBits-1:0]);
      f_cq_live[i] = f_live(6'(i), u_sched.u_cq.u_queue.rd_ptr_q, u_sched.u_cq.u_queue.wr_ptr_q,
                            u_sched.u_cq.u_queue.count_q != '0);
      f_cq_marked[i]  = f_cq_live[i] && slot[EntryBits];
      f_cq_cluster[i] = entry.cluster;
    end
  end

  for (genvar c = 0; c < Clusters; c++) begin : gen_report_slot
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        f_report_slot_q[c] <= '0;
      end else if (u_sched.u_cq.report_push && u_sched.msg.entry.cluster == ClusterWidth'(c)) begin
        f_report_slot_q[c] <= u_sched.u_cq.u_queue.wr_ptr_q;
      end
    end

    CqReportPlaced_L :
    assert property (@(posedge clk_i) f_first || !u_sched.u_cq.report_busy_q[c]
        || (f_report_slot_q[c] < 6'(CqSlots) && f_cq_marked[f_report_slot_q[c]]
            && f_cq_cluster[f_report_slot_q[c]] == ClusterWidth'(c)));
  end

  CqPointers_L :
  assert property (@(posedge clk_i) f_first || (u_sched.u_cq.u_queue.rd_ptr_q < 6'(CqSlots)
      && u_sched.u_cq.u_queue.count_q <= 6'(CqSlots)
      && 7'(u_sched.u_cq.u_queue.wr_ptr_q)
         == ((7'(u_sched.u_cq.u_queue.rd_ptr_q) + 7'(u_sched.u_cq.u_queue.count_q)
              >= 7'(CqSlots))
             ? 7'(u_sched.u_cq.u_queue.rd_ptr_q) + 7'(u_sched.u_cq.u_queue.count_q) - 7'(CqSlots)
             : 7'(u_sched.u_cq.u_queue.rd_ptr_q) + 7'(u_sched.u_cq.u_queue.count_q))));
  for (genvar i = 0; i < CqSlots; i++) begin : gen_mark_lemma
    CqMarkOwned_L :
    assert property (@(posedge clk_i) f_first || !f_cq_marked[i]
        || (f_cq_cluster[i] < ClusterWidth'(Clusters)
            && u_sched.u_cq.report_busy_q[f_cq_cluster[i][0]]
            && f_report_slot_q[f_cq_cluster[i][0]] == 6'(i)));
  end
`endif

`ifdef SCHED_FV_EVENTS
  // Entries of each job packet in a window slot, with what they gave back in
  // the cycle before, and what they gain and lose in this cycle
  logic [Clusters-1:0][ScanWindow-1:0][HeldWidth-1:0] f_job_res_q;
  logic [Clusters-1:0][ScanWindow-1:0][ReleaseWidth-1:0] f_job_rel_q;
  logic [7:0][HeldWidth-1:0] f_job_leaf;
  logic [7:0][HeldWidth-1:0] f_job_add;
  logic [7:0][HeldWidth-1:0] f_job_sub;
  logic [7:0][HeldWidth-1:0] f_job_rel;
  logic [1:0][HeldWidth-1:0] f_held_jq;
  logic [1:0][HeldWidth-1:0] f_given_jq;

  for (genvar c = 0; c < Clusters; c++) begin : gen_job_share
    for (genvar i = 0; i < ScanWindow; i++) begin : gen_slot
      localparam int unsigned Leaf = c * ScanWindow + i;

      assign f_job_leaf[Leaf] = f_job_res_q[c][i];
      assign f_job_add[Leaf] = (u_sched.gen_cluster[c].u_cluster.job_grant_i
          && u_sched.gen_cluster[c].u_cluster.scan_tail == ScanPtrWidth'(i))
          ? HeldWidth'(u_sched.gen_cluster[c].u_cluster.job_need_now) : '0;
      assign f_job_sub[Leaf] = HeldWidth'(u_sched.gen_cluster[c].u_cluster.scan_charge[i]
          && u_sched.gen_cluster[c].u_cluster.scan_job_q[i]);
      assign f_job_rel[Leaf] = HeldWidth'(f_job_rel_q[c][i]);

      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          f_job_res_q[c][i] <= '0;
          f_job_rel_q[c][i] <= '0;
        end else begin
          f_job_res_q[c][i] <= f_job_res_q[c][i] + f_job_add[Leaf] - f_job_sub[Leaf]
              - f_job_rel[Leaf];
          f_job_rel_q[c][i] <= (u_sched.gen_cluster[c].u_cluster.scan_popped[i]
                                && u_sched.gen_cluster[c].u_cluster.scan_job_q[i])
              ? ReleaseWidth'(u_sched.gen_cluster[c].u_cluster.scan_left_q[i]) : '0;
        end
      end

      JqSlotHeld_L :
      assert property (@(posedge clk_i) f_first || f_job_res_q[c][i]
          == (u_sched.gen_cluster[c].u_cluster.scan_job_q[i]
              ? HeldWidth'(u_sched.gen_cluster[c].u_cluster.scan_left_q[i]) : '0)
             + HeldWidth'(f_job_rel_q[c][i]));
    end
  end

  hw_sched_fv_sum #(
      .Width(HeldWidth)
  ) u_job_sum (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .check_i   (!f_first),
      .leaf_i    (f_job_leaf),
      .add_i     (f_job_add),
      .sub_i     (f_job_sub),
      .rel_i     (f_job_rel),
      .sum_o     (),
      .rel_o     (),
      .half_o    (f_held_jq),
      .half_rel_o(f_given_jq)
  );

  // The leaves of each half of the tree are one cluster's window slots
  for (genvar c = 0; c < Clusters; c++) begin : gen_jq_held
    JqHeld_L :
    assert property (@(posedge clk_i) f_first
        || (HeldWidth'(u_sched.u_jq.reserved_q[c]) == f_held_jq[c]
            && HeldWidth'(u_sched.u_jq.release_q[c]) == f_given_jq[c]));
  end

  // Job event queue contents: each cluster's end event is pending in the job
  // unit or queued, exactly while the unit waits for the DMA to take it
  localparam int unsigned JqDepth = Clusters * (ClusterAnswerEntries + 1);

  logic [JqDepth-1:0] f_jq_live;
  logic [JqDepth-1:0] f_jq_end;
  logic [JqDepth-1:0][ClusterWidth-1:0] f_jq_cluster;
  logic [Clusters-1:0] f_end_queued;
  logic [Clusters-1:0][5:0] f_end_slot_q;

  always_comb begin
    for (int unsigned i = 0; i < JqDepth; i++) begin
      f_jq_live[i] = f_live(6'(i), u_sched.u_jq.rd_ptr_q, u_sched.u_jq.wr_ptr_q,
                            u_sched.u_jq.count_q != '0);
      f_jq_end[i]  = f_jq_live[i] && u_sched.u_jq.mem_q[i].kind == JOB_EVENT_END;
      f_jq_cluster[i] = u_sched.u_jq.mem_q[i].cluster;
    end
  end

  // Slot of each cluster's queued end event, recorded when it is queued
  assign f_end_queued = u_sched.u_job.end_wait_q & ~u_sched.u_job.end_pending_q;

  for (genvar c = 0; c < Clusters; c++) begin : gen_end_slot
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        f_end_slot_q[c] <= '0;
      end else if (u_sched.u_jq.end_push
                   && u_sched.u_jq.end_event_i.cluster == ClusterWidth'(c)) begin
        f_end_slot_q[c] <= 6'(u_sched.u_jq.end_ptr);
      end
    end
  end

  for (genvar i = 0; i < Clusters; i++) begin : gen_end_age_row
    EndAgeSelf_L :
    assert property (@(posedge clk_i) f_first
        || !u_sched.u_job.end_pending_q[i] || !u_sched.u_job.u_end_age.older_q[i][i]);
    for (genvar j = i + 1; j < Clusters; j++) begin : gen_column
      EndAgeOrder_L :
      assert property (@(posedge clk_i) f_first
          || !(u_sched.u_job.end_pending_q[i] && u_sched.u_job.end_pending_q[j])
          || u_sched.u_job.u_end_age.older_q[i][j] != u_sched.u_job.u_end_age.older_q[j][i]);
    end
  end
  for (genvar c = 0; c < Clusters; c++) begin : gen_wait_lemma
    EndWaitNoJob_L :
    assert property (@(posedge clk_i) f_first || !u_sched.u_job.end_wait_q[c]
        || u_sched.u_job.state_q[c] == JOB_NONE);
  end

  JqPointers_L :
  assert property (@(posedge clk_i) f_first || (u_sched.u_jq.rd_ptr_q < 6'(JqDepth)
      && u_sched.u_jq.count_q <= 6'(JqDepth)
      && 7'(u_sched.u_jq.wr_ptr_q) == ((7'(u_sched.u_jq.rd_ptr_q) + 7'(u_sched.u_jq.count_q)
         >= 7'(JqDepth)) ? 7'(u_sched.u_jq.rd_ptr_q) + 7'(u_sched.u_jq.count_q) - 7'(JqDepth)
         : 7'(u_sched.u_jq.rd_ptr_q) + 7'(u_sched.u_jq.count_q))));
  JqCount_L :
  assert property (@(posedge clk_i) f_first || u_sched.u_jq.count_q
      == 6'(u_sched.u_jq.answers_q[0]) + 6'(u_sched.u_jq.answers_q[1])
         + 6'(f_end_queued[0]) + 6'(f_end_queued[1]));
  for (genvar c = 0; c < Clusters; c++) begin : gen_end_lemma
    JqEndPending_L :
    assert property (@(posedge clk_i) f_first
        || !u_sched.u_job.end_pending_q[c] || u_sched.u_job.end_wait_q[c]);
    JqEndPlaced_L :
    assert property (@(posedge clk_i) f_first || !f_end_queued[c]
        || (f_end_slot_q[c] < 6'(JqDepth) && f_jq_end[f_end_slot_q[c]]
            && f_jq_cluster[f_end_slot_q[c]] == ClusterWidth'(c)));
  end
  for (genvar i = 0; i < JqDepth; i++) begin : gen_end_entry
    JqEndOwned_L :
    assert property (@(posedge clk_i) f_first || !f_jq_end[i]
        || (f_jq_cluster[i] < ClusterWidth'(Clusters)
            && f_end_queued[f_jq_cluster[i][0]]
            && f_end_slot_q[f_jq_cluster[i][0]] == 6'(i)));
  end
`endif

`ifdef SCHED_FV_BUDGET
  // --------------------------------------------------------------------------
  // Admitted cost within the power budget
  // --------------------------------------------------------------------------

  // A write that lowers the budget ends no admitted job, so the sum may stay
  // above the new budget until jobs end. No job is admitted in that time.
  logic [JobCostWidth-1:0] f_budget_q;
  logic f_lowered_q;
  logic [JobCostSumWidth-1:0] f_admitted_cost;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      f_budget_q  <= JobCostWidth'(BudgetReset);
      f_lowered_q <= 1'b0;
    end else begin
      f_budget_q <= u_sched.budget;
      if (u_sched.budget < f_budget_q) begin
        f_lowered_q <= 1'b1;
      end else if (u_sched.u_job.sum_q <= JobCostSumWidth'(u_sched.budget)) begin
        f_lowered_q <= 1'b0;
      end
    end
  end

  always_comb begin
    f_admitted_cost = '0;
    for (int unsigned c = 0; c < Clusters; c++) begin
      if (u_sched.u_job.admitted[c]) begin
        f_admitted_cost = f_admitted_cost + JobCostSumWidth'(u_sched.u_job.cost_q[c]);
      end
    end
  end

  SumWithinBudget_P :
  assert property (@(posedge clk_i) f_first || f_lowered_q || u_sched.budget < f_budget_q
      || u_sched.u_job.sum_q <= JobCostSumWidth'(u_sched.budget));
  AdmitWithinBudget_P :
  assert property (@(posedge clk_i) f_first || !u_sched.u_job.admit
      || u_sched.u_job.admit_sum <= 14'(u_sched.budget));
  OldestOne_L :
  assert property (@(posedge clk_i) f_first
      || (u_sched.u_job.oldest_q & (u_sched.u_job.oldest_q - 1'b1)) == '0);
  for (genvar c = 0; c < Clusters; c++) begin : gen_oldest_lemma
    OldestCost_L :
    assert property (@(posedge clk_i) f_first || !(u_sched.u_job.oldest_q[c]
        && u_sched.u_job.ready[c]) || u_sched.u_job.oldest_cost_q == u_sched.u_job.cost_q[c]);
  end
  SumOfAdmitted_L :
  assert property (@(posedge clk_i) f_first || u_sched.u_job.sum_q == f_admitted_cost);
`endif

`ifdef SCHED_FV_FENCE
  // --------------------------------------------------------------------------
  // A unit without progress fences its cluster
  // --------------------------------------------------------------------------

  // Cycles in which a unit has had work outstanding with no sign of progress,
  // and cycles since the progress timeout was last changed
  localparam int unsigned QuietWidth = TimeoutWidth + 1;
  localparam int unsigned FenceDelay = 0;

  logic [Clusters-1:0][NumUnits-1:0][QuietWidth-1:0] f_quiet_q;
  logic [TimeoutWidth-1:0] f_timeout_q;
  logic [1:0] f_timeout_age_q;

  for (genvar c = 0; c < Clusters; c++) begin : gen_quiet
    for (genvar u = 0; u < NumUnits; u++) begin : gen_unit
      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          f_quiet_q[c][u] <= '0;
        end else if (!u_sched.gen_cluster[c].u_cluster.running[u]
                     || u_sched.gen_cluster[c].u_cluster.restart[u]
                     || u_sched.gen_cluster[c].u_cluster.u_fence.released) begin
          f_quiet_q[c][u] <= '0;
        end else if (f_quiet_q[c][u] != '1) begin
          f_quiet_q[c][u] <= f_quiet_q[c][u] + 1'b1;
        end
      end

      // ACTIVE at most FenceDelay cycles after the timeout is reached
      QuietFenced_P :
      assert property (@(posedge clk_i) f_first || f_timeout_age_q != 2'd3
          || u_sched.progress_timeout != f_timeout_q
          || u_sched.gen_cluster[c].u_cluster.fence_state == FENCE_DRAINING
          || u_sched.gen_cluster[c].u_cluster.fence_state == FENCE_FENCED
          || f_quiet_q[c][u] <= QuietWidth'(u_sched.progress_timeout) + QuietWidth'(FenceDelay));

      TimerTracks_L :
      assert property (@(posedge clk_i) f_first
          || u_sched.gen_cluster[c].u_cluster.fence_state != FENCE_ACTIVE
          || (f_quiet_q[c][u] >= QuietWidth'(TimerMaxValue)
              ? u_sched.gen_cluster[c].u_cluster.u_fence.timer_q[u] == TimeoutWidth'(TimerMaxValue)
              : QuietWidth'(u_sched.gen_cluster[c].u_cluster.u_fence.timer_q[u])
                == f_quiet_q[c][u]));
    end

    // A DRAINING cluster is FENCED in the cycle after its drain ends
    DrainedFenced_P :
    assert property (@(posedge clk_i) f_first
        || !(u_sched.gen_cluster[c].u_cluster.fence_state == FENCE_DRAINING
             && u_sched.gen_cluster[c].u_cluster.drained)
        || u_sched.gen_cluster[c].u_cluster.fenced_now_o);
  end

  localparam int unsigned TimerMaxValue = (1 << TimeoutWidth) - 1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      f_timeout_q     <= '0;
      f_timeout_age_q <= '0;
    end else begin
      f_timeout_q <= u_sched.progress_timeout;
      if (u_sched.progress_timeout != f_timeout_q) begin
        f_timeout_age_q <= '0;
      end else if (f_timeout_age_q != 2'd3) begin
        f_timeout_age_q <= f_timeout_age_q + 1'b1;
      end
    end
  end
`endif
`ifdef SCHED_FV_SLOT
  // --------------------------------------------------------------------------
  // Slot grid
  // --------------------------------------------------------------------------

  logic f_head_offered;
  logic [SlipWidth-1:0] f_slips_q;
  logic f_count_slip_q;

  assign f_head_offered = tx_valid[VNET_SCAN] && tx_flit[VNET_SCAN].head;

  // Expected slip count, from the waits that the NI's ready causes
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      f_slips_q      <= '0;
      f_count_slip_q <= 1'b0;
    end else begin
      if (u_sched.slot_write) begin
        f_slips_q <= SlipWidth'(f_count_slip_q && f_head_offered && tx_ready_i[VNET_SCAN]);
      end else if (f_count_slip_q && f_head_offered && tx_ready_i[VNET_SCAN]
                   && f_slips_q != '1) begin
        f_slips_q <= f_slips_q + 1'b1;
      end
      f_count_slip_q <= f_head_offered && !tx_ready_i[VNET_SCAN];
    end
  end

  SlotHeadInFirst_P :
  assert property (@(posedge clk_i) f_first || !f_head_offered || u_sched.u_pace.first_o);
  SlotIdleNoHead_P :
  assert property (@(posedge clk_i) f_first || !u_sched.u_stream.idle_slot || !f_head_offered);
  SlotLength_P :
  assert property (@(posedge clk_i) f_first
      || (u_sched.u_pace.length_q >= SlotWidth'(SlotMin)
          && u_sched.u_pace.count_q < u_sched.u_pace.length_q));
  SlotSlips_P :
  assert property (@(posedge clk_i) f_first || u_sched.slot_status.slips == f_slips_q);
  SlotWaitOffers_L :
  assert property (@(posedge clk_i) f_first || !u_sched.u_pace.waiting_q
      || (f_count_slip_q && u_sched.u_stream.scan_head_ready && u_sched.u_pace.first_o));
  SlotRegister_L :
  assert property (@(posedge clk_i) f_first || u_sched.slot_length >= SlotWidth'(SlotMin));

  // Held slot placed late and taken by the next slot start
  logic f_held_waits_q;
  logic f_held_host_q;
  logic [SlotWidth-1:0] f_held_age_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      f_held_waits_q <= 1'b0;
      f_held_host_q  <= 1'b0;
      f_held_age_q   <= '0;
    end else if (u_sched.serve_held) begin
      f_held_waits_q <= 1'b1;
      f_held_host_q  <= u_sched.serve_class[Clusters];
      f_held_age_q   <= SlotWidth'(1);
    end else if (u_sched.u_pace.first_o) begin
      f_held_waits_q <= 1'b0;
      f_held_age_q   <= '0;
    end else if (f_held_waits_q) begin
      f_held_age_q <= f_held_age_q + 1'b1;
    end
  end

  HeldScanQueue_L :
  assert property (@(posedge clk_i) f_first
      || (u_sched.u_stream.u_scan_queue.count_q <= 2'd2
          && u_sched.u_stream.u_scan_queue.wr_ptr_q
             == (u_sched.u_stream.u_scan_queue.rd_ptr_q ^ u_sched.u_stream.u_scan_queue.count_q[0])
          && (u_sched.u_stream.scan_valid || u_sched.u_stream.scan_index_q == '0)));
  HeldPosition_L :
  assert property (@(posedge clk_i) f_first || (u_sched.u_drr.current_q != '0
      && (u_sched.u_drr.current_q & (u_sched.u_drr.current_q - 1'b1)) == '0));
  HeldOnePerSlot_P :
  assert property (@(posedge clk_i) f_first || !u_sched.serve_held || !f_held_waits_q);
  HeldTakesNextSlot_P :
  assert property (@(posedge clk_i) f_first || !f_held_waits_q || !u_sched.u_pace.first_o
      || u_sched.u_stream.idle_slot);
  HeldLate_P :
  assert property (@(posedge clk_i) f_first || !f_held_waits_q
      || f_held_age_q <= SlotWidth'(f_held_host_q ? HeldLeadHost : HeldLeadJob));
  HeldNotEarly_P :
  assert property (@(posedge clk_i) f_first || !u_sched.serve_held
      || (!u_sched.u_stream.scan_head_ready && !u_sched.u_pace.first_o
          && u_sched.u_pace.count_q < u_sched.u_pace.length_q
          && u_sched.u_pace.length_q - u_sched.u_pace.count_q
             <= SlotWidth'(u_sched.serve_class[Clusters] ? HeldLeadHost : HeldLeadJob)));
  HeldQueueAlone_L :
  assert property (@(posedge clk_i) f_first || !f_held_waits_q
      || (u_sched.u_stream.scan_run && !u_sched.u_stream.scan_head_ready
          && u_sched.u_stream.scan_entry.length == RunWidth'(1)
          && u_sched.u_stream.scan_index_q == '0 && f_held_age_q != '0
          && (u_sched.u_pace.first_o || {1'b0, f_held_age_q} + {1'b0, u_sched.u_pace.length_q}
              - {1'b0, u_sched.u_pace.count_q}
              <= (SlotWidth + 1)'(f_held_host_q ? HeldLeadHost : HeldLeadJob))));
`endif
`ifdef SCHED_FV_AGE
  // Age matrices of the job unit order their members
  for (genvar i = 0; i < Clusters; i++) begin : gen_ready_age_row
    ReadyAgeSelf_L :
    assert property (@(posedge clk_i) f_first
        || !u_sched.u_job.ready[i] || !u_sched.u_job.u_ready_age.older_q[i][i]);
    for (genvar j = i + 1; j < Clusters; j++) begin : gen_column
      ReadyAgeOrder_L :
      assert property (@(posedge clk_i) f_first
          || !(u_sched.u_job.ready[i] && u_sched.u_job.ready[j])
          || u_sched.u_job.u_ready_age.older_q[i][j] != u_sched.u_job.u_ready_age.older_q[j][i]);
    end
  end
`endif
`endif

endmodule
