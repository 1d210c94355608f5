// ============================================================================
// hw_sched_cluster.sv  Credits, reservations and candidate of one cluster
// ============================================================================

module hw_sched_cluster
  import hw_pkg::*;
  import hw_sched_pkg::*;
#(
    parameter int unsigned Cluster = 0
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            pwr_ok_i,
    input  logic                            chain_loaded_i,
    // Host class
    input  pkt_desc_t  [      NumHosts-1:0] host_desc_i,
    input  logic       [      NumHosts-1:0] room_ok_i,
    input  logic       [HostIndexWidth-1:0] host_first_i,
    output logic                            cand_valid_o,
    output logic       [HostIndexWidth-1:0] cand_host_o,
    // The candidate is injected
    input  logic                            grant_i,
    // Inbound message
    input  rx_msg_t                         msg_i,
    output logic                            matched_o,
    output logic       [  ReleaseWidth-1:0] release_o,
    output logic                            fence_o,
    output cl_status_t                      status_o
);

  `include "hw_assert.svh"

  localparam int unsigned SumWidth = CreditWidth + 2;

  // Candidate
  logic [NumHosts-1:0] host_eligible;
  pkt_desc_t grant_desc;
  logic fenced;

  // Message for this cluster
  logic msg_here;
  logic credit_msg;
  logic unit_msg;
  logic scan_msg;
  credit_fields_t credit_fields;

  // End-to-end credits
  logic [CreditWidth-1:0] ctrl_credits_q;
  logic [CreditWidth-1:0] scan_credits_q;
  logic [SumWidth-1:0] ctrl_credit_sum;
  logic [SumWidth-1:0] scan_credit_sum;
  logic ctrl_spend;
  logic scan_spend;

  // Commands outstanding per unit
  logic [NumUnits-1:0] outstanding_q, outstanding_d;
  logic [NeedWidth-1:0] unit_left_q[NumUnits];
  logic [NeedWidth-1:0] unit_left_d[NumUnits];
  logic unit_matched;
  logic [ReleaseWidth-1:0] unit_release;

  // Uncredited SCAN packets, oldest at scan_head_q
  logic [NeedWidth-1:0] scan_left_q[ScanWindow];
  logic [NeedWidth-1:0] scan_left_d[ScanWindow];
  logic [ScanPtrWidth-1:0] scan_head_q, scan_head_d;
  logic [ScanCountWidth-1:0] scan_count_q, scan_count_d;
  logic [ScanCountWidth-1:0] scan_pops;
  logic [ScanWindow-1:0] scan_live;
  logic [ScanWindow-1:0] scan_charge;
  logic [ScanWindow-1:0] scan_popped;
  logic [ScanPtrWidth-1:0] scan_age[ScanWindow];
  logic [ScanPtrWidth-1:0] scan_tail;
  logic scan_matched;
  logic [ReleaseWidth-1:0] scan_release;

  // ==========================================================================
  // Candidate
  // ==========================================================================

  // Fencing is not in this release, so a cluster is never fenced and
  // pwr_ok only shows in the status
  assign fenced = 1'b0;

  always_comb begin
    for (int unsigned h = 0; h < NumHosts; h++) begin
      host_eligible[h] = host_desc_i[h].valid && room_ok_i[h] && !fenced &&
                         (host_desc_i[h].cluster == ClusterWidth'(Cluster));
      if (host_desc_i[h].vnet == VNET_CTRL) begin
        host_eligible[h] = host_eligible[h] && (ctrl_credits_q != '0) &&
                           !outstanding_q[host_desc_i[h].unit];
      end else begin
        host_eligible[h] = host_eligible[h] && (scan_credits_q != '0);
      end
    end
  end

  // First eligible host at or after host_first_i
  always_comb begin
    logic [HostIndexWidth-1:0] index;
    cand_valid_o = 1'b0;
    cand_host_o  = host_first_i;
    for (int i = NumHosts - 1; i >= 0; i--) begin
      index = host_first_i + HostIndexWidth'(i);
      if (host_eligible[index]) begin
        cand_valid_o = 1'b1;
        cand_host_o  = index;
      end
    end
  end

  assign grant_desc = host_desc_i[cand_host_o];
  assign ctrl_spend = grant_i && (grant_desc.vnet == VNET_CTRL);
  assign scan_spend = grant_i && (grant_desc.vnet == VNET_SCAN);

  // ==========================================================================
  // Inbound message
  // ==========================================================================

  assign msg_here      = msg_i.valid && msg_i.from_cluster &&
                         (msg_i.entry.cluster == ClusterWidth'(Cluster));
  assign credit_msg = msg_here && (msg_i.kind == KIND_CREDIT);
  assign unit_msg = msg_here && (msg_i.kind == KIND_UNIT);
  assign scan_msg = msg_here && (msg_i.kind == KIND_SCAN);
  assign credit_fields = credit_fields_t'(msg_i.entry.fields);

  logic unused_fields;
  assign unused_fields = ^{credit_fields.zero, grant_desc.valid, grant_desc.cluster,
                           grant_desc.length};

  // ==========================================================================
  // End-to-end credits
  // ==========================================================================

  assign ctrl_credit_sum = SumWidth'(ctrl_credits_q) +
      (credit_msg ? SumWidth'(credit_fields.ctrl) : '0) - SumWidth'(ctrl_spend);
  assign scan_credit_sum = SumWidth'(scan_credits_q) +
      (credit_msg ? SumWidth'(credit_fields.scan) : '0) - SumWidth'(scan_spend);

  // Credits beyond the NI queue depth cannot be returned, and are capped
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

  // An answer takes one entry of its unit's reservation, and the final
  // answer also gives back what is left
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
      outstanding_d[grant_desc.unit] = 1'b1;
      unit_left_d[grant_desc.unit]   = grant_desc.need;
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

  // A CREDIT never returns more SCAN credits than packets are uncredited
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

  // An answer is charged to the oldest uncredited packet with entries left.
  // Results of a younger packet can arrive before the older packet's credit,
  // because the NI may hold credits back and send several at once.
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

  always_comb begin
    scan_release = '0;
    for (int unsigned i = 0; i < ScanWindow; i++) begin
      if (scan_popped[i]) begin
        scan_release = scan_release + ReleaseWidth'(scan_left_q[i]);
      end
    end
  end

  assign scan_tail = scan_head_q + ScanPtrWidth'(scan_count_q);

  always_comb begin
    scan_left_d = scan_left_q;
    for (int unsigned i = 0; i < ScanWindow; i++) begin
      if (scan_popped[i]) begin
        scan_left_d[i] = '0;
      end else if (scan_charge[i]) begin
        scan_left_d[i] = scan_left_q[i] - 1'b1;
      end
    end
    if (scan_spend) begin
      scan_left_d[scan_tail] = grant_desc.need;
    end
  end

  assign scan_head_d  = scan_head_q + ScanPtrWidth'(scan_pops);
  assign scan_count_d = scan_count_q - scan_pops + ScanCountWidth'(scan_spend);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_head_q  <= '0;
      scan_count_q <= '0;
      for (int unsigned i = 0; i < ScanWindow; i++) begin
        scan_left_q[i] <= '0;
      end
    end else begin
      scan_head_q  <= scan_head_d;
      scan_count_q <= scan_count_d;
      scan_left_q  <= scan_left_d;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign matched_o = unit_matched || scan_matched;
  assign release_o = unit_release | scan_release;
  assign fence_o   = fenced;

  always_comb begin
    status_o              = '0;
    status_o.pwr_ok       = pwr_ok_i;
    status_o.chain_loaded = chain_loaded_i;
    status_o.fenced       = fenced;
    status_o.ctrl_credits = ctrl_credits_q;
    status_o.scan_credits = scan_credits_q;
    status_o.outstanding  = outstanding_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT(ClusterCtrlCreditRange_A, ctrl_credit_sum <= SumWidth'(CtrlQueuePackets))
  `HW_ASSERT(ClusterScanCreditRange_A, scan_credit_sum <= SumWidth'(ScanQueuePackets))
  `HW_ASSERT(ClusterCtrlSpendWithCredit_A, ctrl_spend |-> ctrl_credits_q != '0)
  `HW_ASSERT(ClusterScanSpendWithCredit_A, scan_spend |-> scan_credits_q != '0)
  `HW_ASSERT(ClusterScanWindow_A,
             SumWidth'(scan_credits_q) + SumWidth'(scan_count_q) == SumWidth'(ScanWindow))
  `HW_ASSERT(ClusterOneCommandPerUnit_A, ctrl_spend |-> !outstanding_q[grant_desc.unit])
  `HW_ASSERT(ClusterNoScanCommand_A, !outstanding_q[UNIT_SCAN])
  `HW_ASSERT(ClusterGrantHasCandidate_A, grant_i |-> cand_valid_o)
  `HW_ASSERT(ClusterOneRelease_A, !((unit_release != '0) && (scan_release != '0)))
  `HW_ASSERT(ClusterScanPopsCredited_A,
             credit_msg |-> ScanCountWidth'(credit_fields.scan) <= scan_count_q)

  for (genvar u = 0; u < NumUnits; u++) begin : gen_unit_assert
    `HW_ASSERT(ClusterUnitLeftBound_A, unit_left_q[u] <= NeedWidth'(MaxAnswers))
    `HW_ASSERT(ClusterUnitLeftIdle_A, !outstanding_q[u] |-> unit_left_q[u] == '0)
  end

endmodule
