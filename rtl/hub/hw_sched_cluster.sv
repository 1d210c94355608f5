// ============================================================================
// hw_sched_cluster.sv  Credits, reservations, candidates and fence of one cluster
// ============================================================================

module hw_sched_cluster
  import hw_pkg::*;
  import hw_sched_pkg::*;
#(
    parameter int unsigned Cluster = 0
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               pwr_ok_i,
    input  logic                               chain_loaded_i,
    input  logic         [   TimeoutWidth-1:0] progress_timeout_i,
    input  logic         [JobTimeoutWidth-1:0] job_timeout_i,
    input  logic                               host_fence_i,
    input  logic                               host_release_i,
    input  logic         [      SlotWidth-1:0] slot_length_i,
    // Host class
    input  pkt_desc_t    [       NumHosts-1:0] host_desc_i,
    input  logic         [       NumHosts-1:0] room_ok_i,
    output logic         [       NumHosts-1:0] host_ok_o,
    output logic         [       NumHosts-1:0] host_held_o,
    input  logic                               host_grant_i,
    input  pkt_desc_t                          host_grant_desc_i,
    // Job class
    input  job_state_e                         job_state_i,
    input  logic                               pkt_valid_i,
    input  pdma_pkt_t                          pkt_info_i,
    input  logic         [   JqCountWidth-1:0] free_i,
    output logic                               job_eligible_o,
    output logic                               job_held_o,
    input  logic                               job_grant_i,
    input  logic                               held_slot_i,
    output logic                               job_open_o,
    // Inbound message
    input  rx_msg_t                            msg_i,
    output logic                               matched_cq_o,
    output logic                               matched_jq_o,
    output logic         [   ReleaseWidth-1:0] release_cq_o,
    output logic         [   ReleaseWidth-1:0] release_jq_o,
    // Fence state
    output fence_state_e                       fence_state_o,
    output logic                               fenced_now_o,
    output logic                               fence_o,
    output cl_status_t                         status_o,
    output cl_ctrl_t                           ctrl_o
);

  `include "hw_assert.svh"

  localparam int unsigned SumWidth = CreditWidth + 2;

  function automatic logic [AllowanceWidth-1:0] saturate_allowance(logic [AllowanceWidth:0] value);
    return (value > (AllowanceWidth + 1)'(AllowanceMax)) ? AllowanceWidth'(AllowanceMax) :
                                                           value[AllowanceWidth-1:0];
  endfunction

  // Packet candidates
  logic job_busy;
  logic job_ready;
  logic job_sendable;
  logic job_path_free;
  logic job_room;
  logic [NeedWidth-1:0] job_need_now;
  logic [NeedValues-1:0] room_covers;
  logic host_scan_open;
  fence_state_e fence_state;

  // Answer allowance
  logic allowance_open;
  logic [AllowanceWidth-1:0] allowance_q, allowance_d;
  logic [AllowanceWidth:0] allowance_gain;
  logic [AllowanceWidth:0] allowance_spent;
  logic [AllowanceWidth-1:0] allowance_held;
  logic [AllowanceWidth-1:0] allowance_taken;
  logic [NeedValues-1:0] allowance_covers;
  logic allowance_met;

  // Message for this cluster
  logic msg_here;
  logic credit_msg;
  logic unit_msg;
  logic scan_msg;
  logic heartbeat_msg;
  credit_fields_t credit_fields;

  // End-to-end credits
  logic [CreditWidth-1:0] ctrl_credits_q;
  logic [CreditWidth-1:0] scan_credits_q;
  logic [SumWidth-1:0] ctrl_credit_sum;
  logic [SumWidth-1:0] scan_credit_sum;
  logic ctrl_spend;
  logic scan_spend;
  logic host_scan_spend;

  // Outstanding commands per unit
  logic [NumUnits-1:0] outstanding_q, outstanding_d;
  logic [NeedWidth-1:0] unit_left_q[NumUnits];
  logic [NeedWidth-1:0] unit_left_d[NumUnits];
  logic unit_matched;
  logic [ReleaseWidth-1:0] unit_release;

  // Uncredited SCAN packets
  logic [NeedWidth-1:0] scan_left_q[ScanWindow];
  logic [NeedWidth-1:0] scan_left_d[ScanWindow];
  logic [ScanWindow-1:0] scan_job_q, scan_job_d;
  logic [ScanPtrWidth-1:0] scan_head_q, scan_head_d;
  logic [ScanCountWidth-1:0] scan_count_q, scan_count_d;
  logic [ScanCountWidth-1:0] scan_pops;
  logic [ScanWindow-1:0] scan_live;
  logic [ScanWindow-1:0] scan_charge;
  logic [ScanWindow-1:0] scan_popped;
  logic [ScanPtrWidth-1:0] scan_age[ScanWindow];
  logic [ScanPtrWidth-1:0] scan_tail;
  logic scan_matched;
  logic [ReleaseWidth-1:0] scan_release_host;
  logic [ReleaseWidth-1:0] scan_release_job;

  // Fence inputs
  logic [NumUnits-1:0] running;
  logic [NumUnits-1:0] restart;
  logic drained;
  logic job_present;
  logic release_pending;
  fence_causes_t causes;
  logic [NumUnits-1:0] expired;

  // ==========================================================================
  // Host candidates
  // ==========================================================================

  // Host packet holds
  assign job_busy = (job_state_i == JOB_ADMITTED) || (job_state_i == JOB_ENDING);

  always_comb begin
    for (int unsigned h = 0; h < NumHosts; h++) begin
      host_ok_o[h] = host_desc_i[h].valid && room_ok_i[h] &&
                     (fence_state != FENCE_DRAINING) &&
                     (host_desc_i[h].cluster == ClusterWidth'(Cluster));
      if (host_desc_i[h].vnet == VNET_CTRL) begin
        host_ok_o[h] = host_ok_o[h] && (ctrl_credits_q != '0) &&
                       !outstanding_q[host_desc_i[h].unit];
      end else begin
        host_ok_o[h] = host_ok_o[h] && (scan_credits_q != '0) && !job_busy;
      end
    end
  end

  // Held host SCAN packets, short of a credit or completion entries only
  always_comb begin
    for (int unsigned h = 0; h < NumHosts; h++) begin
      host_held_o[h] = host_desc_i[h].valid && (host_desc_i[h].vnet == VNET_SCAN) &&
                       (host_desc_i[h].cluster == ClusterWidth'(Cluster)) &&
                       (fence_state != FENCE_DRAINING) && !job_busy &&
                       ((scan_credits_q == '0) || !room_ok_i[h]);
    end
  end

  assign ctrl_spend = host_grant_i && (host_grant_desc_i.vnet == VNET_CTRL);
  assign host_scan_spend = host_grant_i && (host_grant_desc_i.vnet == VNET_SCAN);
  assign scan_spend = host_scan_spend || job_grant_i;

  // ==========================================================================
  // Job candidate
  // ==========================================================================

  // A job packet also waits for the credits of host SCAN packets sent before
  // the job. Answers are charged to the oldest uncredited packet with entries
  // left, so a job answer that overtook a host packet's credit would otherwise
  // be charged to the host packet.
  assign host_scan_open = ((scan_live & ~scan_job_q) != '0);
  assign job_need_now = job_need(pkt_info_i.len, pkt_info_i.answers);
  assign job_ready = (fence_state == FENCE_ACTIVE) && (job_state_i == JOB_ADMITTED) && pkt_valid_i;
  assign job_path_free = (scan_credits_q != '0) && !host_scan_open;
  assign job_sendable = job_path_free && allowance_met && job_room;
  assign job_eligible_o = job_ready && job_sendable;
  assign job_held_o = job_ready && !job_sendable;

  // ==========================================================================
  // Answer room and allowance
  // ==========================================================================

  // Both compares are made for every possible count from registers, so the
  // DMA's offer only selects a result. The slot's own S counts towards its
  // packet.
  assign allowance_gain = (AllowanceWidth + 1)'(allowance_q) + (AllowanceWidth + 1)'(slot_length_i);

  always_comb begin
    for (int unsigned k = 0; k < NeedValues; k++) begin
      allowance_covers[k] = (allowance_gain >= (AllowanceWidth + 1)'(AllowanceScale * k));
      room_covers[k]      = (free_i >= JqCountWidth'(k));
    end
  end

  assign allowance_met = allowance_covers[job_need_now];
  assign job_room = room_covers[job_need_now];
  assign allowance_open = (fence_state == FENCE_ACTIVE) && (job_state_i == JOB_ADMITTED);

  // Both new values are formed ahead of the choice, which only selects one.
  assign allowance_spent = allowance_gain - (AllowanceWidth + 1)'(AllowanceScale * job_need_now);
  assign allowance_held = saturate_allowance(allowance_gain);
  assign allowance_taken = saturate_allowance(allowance_spent);

  // A slot held for a credit or for room adds nothing, so that a wait never
  // builds up a burst of reservations for when it ends.
  always_comb begin
    allowance_d = allowance_q;
    if (held_slot_i && !allowance_met) begin
      allowance_d = allowance_held;
    end
    if (job_grant_i) begin
      allowance_d = allowance_taken;
    end
    if (!allowance_open) begin
      allowance_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allowance_q <= '0;
    end else begin
      allowance_q <= allowance_d;
    end
  end

  // ==========================================================================
  // Inbound message
  // ==========================================================================

  assign msg_here      = msg_i.valid && msg_i.from_cluster &&
                         (msg_i.entry.cluster == ClusterWidth'(Cluster));
  assign credit_msg = msg_here && (msg_i.kind == KIND_CREDIT);
  assign unit_msg = msg_here && (msg_i.kind == KIND_UNIT);
  assign scan_msg = msg_here && (msg_i.kind == KIND_SCAN);
  assign heartbeat_msg = msg_here && (msg_i.kind == KIND_HEARTBEAT);
  assign credit_fields = credit_fields_t'(msg_i.entry.fields);

  logic unused_fields;
  assign unused_fields = ^{credit_fields.zero, host_grant_desc_i.valid,
                           host_grant_desc_i.cluster, host_grant_desc_i.length, pkt_info_i.last};

  // ==========================================================================
  // End-to-end credits
  // ==========================================================================

  assign ctrl_credit_sum = SumWidth'(ctrl_credits_q) +
      (credit_msg ? SumWidth'(credit_fields.ctrl) : '0) - SumWidth'(ctrl_spend);
  assign scan_credit_sum = SumWidth'(scan_credits_q) +
      (credit_msg ? SumWidth'(credit_fields.scan) : '0) - SumWidth'(scan_spend);

  // Credits capped at queue depth
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_credits_q <= CreditWidth'(CtrlQueuePackets);
      scan_credits_q <= CreditWidth'(ScanQueuePackets);
    end else begin
      ctrl_credits_q <= (ctrl_credit_sum > SumWidth'(CtrlQueuePackets)) ?
          CreditWidth'(CtrlQueuePackets) : ctrl_credit_sum[CreditWidth-1:0];
      scan_credits_q <= (scan_credit_sum > SumWidth'(ScanQueuePackets)) ?
          CreditWidth'(ScanQueuePackets) : scan_credit_sum[CreditWidth-1:0];
    end
  end

  // ==========================================================================
  // Commands outstanding per unit
  // ==========================================================================

  // Answer reservation update
  always_comb begin
    outstanding_d = outstanding_q;
    unit_left_d   = unit_left_q;
    unit_matched  = 1'b0;
    unit_release  = '0;

    if (unit_msg && outstanding_q[msg_i.unit]) begin
      if (unit_left_q[msg_i.unit] != '0) begin
        unit_matched = 1'b1;
        unit_left_d[msg_i.unit] = unit_left_q[msg_i.unit] - 1'b1;
      end
      if (msg_i.final_answer) begin
        outstanding_d[msg_i.unit] = 1'b0;
        unit_left_d[msg_i.unit] = '0;
        unit_release = ReleaseWidth'(unit_left_q[msg_i.unit]) - ReleaseWidth'(unit_matched);
      end
    end

    if (ctrl_spend) begin
      outstanding_d[host_grant_desc_i.unit] = 1'b1;
      unit_left_d[host_grant_desc_i.unit]   = host_grant_desc_i.need;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      for (int unsigned u = 0; u < NumUnits; u++) begin
        unit_left_q[u] <= '0;
      end
    end else begin
      outstanding_q <= outstanding_d;
      unit_left_q   <= unit_left_d;
    end
  end

  // ==========================================================================
  // Uncredited SCAN packets
  // ==========================================================================

  // CREDIT limited to uncredited packets
  assign scan_pops = (!credit_msg) ? '0 :
      (ScanCountWidth'(credit_fields.scan) > scan_count_q) ? scan_count_q :
      ScanCountWidth'(credit_fields.scan);

  always_comb begin
    for (int unsigned i = 0; i < ScanWindow; i++) begin
      scan_age[i]    = ScanPtrWidth'(i) - scan_head_q;
      scan_live[i]   = ScanCountWidth'(scan_age[i]) < scan_count_q;
      scan_popped[i] = ScanCountWidth'(scan_age[i]) < scan_pops;
    end
  end

  // Results of a younger packet can arrive before the older packet's credit,
  // because the NI may hold credits back and send several at once. Answers are
  // therefore charged to the oldest uncredited packet with entries left.
  always_comb begin
    logic found;
    logic [ScanPtrWidth-1:0] index;
    scan_charge = '0;
    found       = 1'b0;
    for (int unsigned k = 0; k < ScanWindow; k++) begin
      index = scan_head_q + ScanPtrWidth'(k);
      if (!found && scan_live[index] && (scan_left_q[index] != '0)) begin
        found              = 1'b1;
        scan_charge[index] = scan_msg;
      end
    end
  end

  assign scan_matched = (scan_charge != '0);

  // Return remainders to queue
  always_comb begin
    scan_release_host = '0;
    scan_release_job  = '0;
    for (int unsigned i = 0; i < ScanWindow; i++) begin
      if (scan_popped[i] && scan_job_q[i]) begin
        scan_release_job = scan_release_job + ReleaseWidth'(scan_left_q[i]);
      end
      if (scan_popped[i] && !scan_job_q[i]) begin
        scan_release_host = scan_release_host + ReleaseWidth'(scan_left_q[i]);
      end
    end
  end

  assign scan_tail = scan_head_q + ScanPtrWidth'(scan_count_q);

  always_comb begin
    scan_left_d = scan_left_q;
    scan_job_d  = scan_job_q;
    for (int unsigned i = 0; i < ScanWindow; i++) begin
      if (scan_popped[i]) begin
        scan_left_d[i] = '0;
        scan_job_d[i]  = 1'b0;
      end else if (scan_charge[i]) begin
        scan_left_d[i] = scan_left_q[i] - 1'b1;
      end
    end
    if (host_scan_spend) begin
      scan_left_d[scan_tail] = host_grant_desc_i.need;
      scan_job_d[scan_tail]  = 1'b0;
    end
    if (job_grant_i) begin
      scan_left_d[scan_tail] = job_need_now;
      scan_job_d[scan_tail]  = 1'b1;
    end
  end

  assign scan_head_d  = scan_head_q + ScanPtrWidth'(scan_pops);
  assign scan_count_d = scan_count_q - scan_pops + ScanCountWidth'(scan_spend);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_head_q  <= '0;
      scan_count_q <= '0;
      scan_job_q   <= '0;
      for (int unsigned i = 0; i < ScanWindow; i++) begin
        scan_left_q[i] <= '0;
      end
    end else begin
      scan_head_q  <= scan_head_d;
      scan_count_q <= scan_count_d;
      scan_job_q   <= scan_job_d;
      scan_left_q  <= scan_left_d;
    end
  end

  assign job_open_o = ((scan_live & scan_job_q) != '0);

  // ==========================================================================
  // Fence
  // ==========================================================================

  // The scan timer runs while a SCAN packet is uncredited, the others while
  // their unit has a command outstanding. The LRC has no timer because a repair
  // chain load can outlast the timeout and the LRC is never fenced.
  always_comb begin
    running            = outstanding_q;
    running[UNIT_SCAN] = (scan_count_q != '0);
    running[UNIT_LRC]  = 1'b0;
    for (int unsigned u = 0; u < NumUnits; u++) begin
      restart[u] = (unit_msg && (msg_i.unit == unit_e'(u))) ||
                   (heartbeat_msg && (msg_i.unit == unit_e'(u)));
    end
    restart[UNIT_SCAN] = scan_msg || (heartbeat_msg && (msg_i.unit == UNIT_SCAN)) ||
                         (credit_msg && (credit_fields.scan != '0));
  end

  // An LRC command is answered by the LRC itself and does not hold the drain.
  assign drained = (ctrl_credits_q == CreditWidth'(CtrlQueuePackets)) &&
                   (scan_credits_q == CreditWidth'(ScanQueuePackets)) &&
                   ((outstanding_q & ~(NumUnits'(1) << UNIT_LRC)) == '0);
  assign job_present = (job_state_i != JOB_NONE);

  hw_sched_fence u_fence (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pwr_ok_i          (pwr_ok_i),
      .chain_loaded_i    (chain_loaded_i),
      .progress_timeout_i(progress_timeout_i),
      .job_timeout_i     (job_timeout_i),
      .host_fence_i      (host_fence_i),
      .host_release_i    (host_release_i),
      .running_i         (running),
      .restart_i         (restart),
      .job_running_i     (job_busy),
      .job_present_i     (job_present),
      .drained_i         (drained),
      .state_o           (fence_state),
      .fenced_now_o      (fenced_now_o),
      .release_pending_o (release_pending),
      .causes_o          (causes),
      .expired_o         (expired)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign matched_cq_o  = unit_matched || (scan_matched && ((scan_charge & scan_job_q) == '0));
  assign matched_jq_o  = scan_matched && ((scan_charge & scan_job_q) != '0);
  assign release_cq_o  = unit_release | scan_release_host;
  assign release_jq_o  = scan_release_job;
  assign fence_state_o = fence_state;
  assign fence_o       = (fence_state != FENCE_ACTIVE);

  always_comb begin
    status_o              = '0;
    status_o.pwr_ok       = pwr_ok_i;
    status_o.chain_loaded = chain_loaded_i;
    status_o.fenced       = (fence_state == FENCE_FENCED);
    status_o.ctrl_credits = ctrl_credits_q;
    status_o.scan_credits = scan_credits_q;
    status_o.outstanding  = outstanding_q;
  end

  always_comb begin
    ctrl_o                 = '0;
    ctrl_o.state           = fence_state;
    ctrl_o.release_pending = release_pending;
    ctrl_o.causes          = causes;
    ctrl_o.expired         = expired;
    ctrl_o.job             = job_state_i;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Entries still reserved by the cluster's uncredited job packets
  function automatic int unsigned held_left(logic [ScanWindow-1:0] held,
                                            logic [NeedWidth-1:0] left[ScanWindow]);
    int unsigned total;
    total = 0;
    for (int unsigned i = 0; i < ScanWindow; i++) begin
      if (held[i]) begin
        total += 32'(left[i]);
      end
    end
    return total;
  endfunction

  `HW_ASSERT(ClusterCtrlCreditRange_A, ctrl_credit_sum <= SumWidth'(CtrlQueuePackets))
  `HW_ASSERT(ClusterScanCreditRange_A, scan_credit_sum <= SumWidth'(ScanQueuePackets))
  `HW_ASSERT(ClusterCtrlSpendWithCredit_A, ctrl_spend |-> ctrl_credits_q != '0)
  `HW_ASSERT(ClusterScanSpendWithCredit_A, scan_spend |-> scan_credits_q != '0)
  `HW_ASSERT(ClusterScanWindow_A,
             SumWidth'(scan_credits_q) + SumWidth'(scan_count_q) == SumWidth'(ScanWindow))
  `HW_ASSERT(ClusterOneCommandPerUnit_A, ctrl_spend |-> !outstanding_q[host_grant_desc_i.unit])
  `HW_ASSERT(ClusterNoScanCommand_A, !outstanding_q[UNIT_SCAN])
  `HW_ASSERT(ClusterAnswerHasCommand_A, unit_msg |-> outstanding_q[msg_i.unit])
  `HW_ASSERT(ClusterAnswerLeavesFinal_A,
             unit_msg && !msg_i.final_answer |-> unit_left_q[msg_i.unit] > NeedWidth'(1))
  `HW_ASSERT(ClusterOneRelease_A, !((unit_release != '0) && (scan_release_host != '0)))
  `HW_ASSERT(ClusterScanPopsCredited_A,
             credit_msg |-> ScanCountWidth'(credit_fields.scan) <= scan_count_q)
  `HW_ASSERT(ClusterOneGrant_A, !(host_grant_i && job_grant_i))
  `HW_ASSERT(ClusterHostGrantEligible_A,
             host_grant_i |-> host_grant_desc_i.cluster == ClusterWidth'(Cluster))
  `HW_ASSERT(ClusterJobGrantEligible_A, job_grant_i |-> job_eligible_o)
  `HW_ASSERT(ClusterJobOnlyActive_A, job_grant_i |-> fence_state == FENCE_ACTIVE)
  `HW_ASSERT(ClusterNoHostScanWithJob_A, host_scan_spend |-> !job_busy)
  `HW_ASSERT(ClusterJobEntriesLive_A, (scan_job_q & ~scan_live) == '0)
  `HW_ASSERT(ClusterWindowOneSource_A, !(host_scan_open && job_open_o))
  `HW_ASSERT(ClusterFenceMatchesState_A, fence_o == (fence_state != FENCE_ACTIVE))
  `HW_ASSERT(ClusterNothingToDraining_A,
             fence_state == FENCE_DRAINING |-> !host_grant_i && !job_grant_i)
  `HW_ASSERT(ClusterAllowanceMax_A, allowance_q <= AllowanceWidth'(AllowanceMax))
  `HW_ASSERT(ClusterTakeAllowed_A,
             job_grant_i |-> allowance_gain >= (AllowanceWidth + 1)'(AllowanceScale * job_need_now))
  `HW_ASSERT(ClusterTakeRoom_A, job_grant_i |-> JqCountWidth'(job_need_now) <= free_i)
  `HW_ASSERT(ClusterRoomBound_A, free_i <= JqCountWidth'(ClusterAnswerEntries))
  `HW_ASSERT(ClusterRoomOwnPackets_A, ClusterAnswerEntries >= 32'(free_i) + held_left(
             scan_job_q & scan_live, scan_left_q))
  `HW_ASSERT(
      ClusterHeldForCause_A,
      job_held_o |-> !job_path_free || !allowance_met || (JqCountWidth'(job_need_now) > free_i))
  `HW_ASSERT(ClusterHeldSlotHeld_A, held_slot_i |-> job_held_o)
  `HW_ASSERT(ClusterSlotAdds_A,
             held_slot_i && !allowance_met && allowance_open |-> allowance_d == allowance_held)
  `HW_ASSERT(ClusterSlotKeeps_A,
             held_slot_i && allowance_met && allowance_open |-> allowance_d == allowance_q)
  `HW_ASSERT(ClusterTakeSpends_A, job_grant_i && allowance_open |-> allowance_d == allowance_taken)
  `HW_ASSERT(ClusterAllowanceClosed_A, !allowance_open |=> allowance_q == '0)

  for (genvar u = 0; u < NumUnits; u++) begin : gen_unit_assert
    `HW_ASSERT(ClusterUnitLeftBound_A, unit_left_q[u] <= NeedWidth'(MaxAnswers))
    `HW_ASSERT(ClusterUnitLeftIdle_A, !outstanding_q[u] |-> unit_left_q[u] == '0)
  end

endmodule
