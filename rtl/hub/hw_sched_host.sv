// ============================================================================
// hw_sched_host.sv  Staging, commit check and pending packet of one host
// ============================================================================

module hw_sched_host
  import hw_pkg::*;
  import hw_reg_pkg::*;
  import hw_sched_pkg::*;
#(
    parameter int unsigned MeshX = 2,
    parameter int unsigned MeshY = 2,
    parameter host_e       Host  = HOST_JTAG
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  host_e                                              lock_owner_i,
    // Host register writes
    input  logic                                               data_write_i,
    input  logic        [WordIndexWidth-1:0]                   data_index_i,
    input  logic        [  RegDataWidth-1:0]                   data_i,
    input  logic                                               commit_i,
    input  inj_commit_t                                        commit_data_i,
    output logic                                               commit_refused_o,
    // Pending packet
    input  logic                                               chosen_i,
    input  logic                                               sent_i,
    output pkt_desc_t                                          desc_o,
    output logic        [MaxPacketFlits-1:0][PayloadWidth-1:0] payload_o,
    // Register reads
    output logic        [   InjectWords-1:0][RegDataWidth-1:0] staging_o,
    output inj_status_t                                        status_o
);

  `include "hw_assert.svh"

  localparam int unsigned ExtCoordWidth = CoordWidth + 1;

  // Staging registers
  logic [RegDataWidth-1:0] staged_data_q[InjectWords];
  logic [InjectWords-1:0] staged_valid_q, staged_valid_d;
  logic [InjectWords-1:0][RegDataWidth-1:0] staged;
  host_e owner_prev_q;
  logic lock_lost;

  // Commit check
  head_t head;
  logic length_bad;
  logic vnet_bad;
  logic ctrl_too_long;
  logic dst_bad;
  logic owner_bad;
  logic commit_accept;
  logic ctrl_single;
  unit_e commit_unit;
  logic [NeedWidth-1:0] commit_need;

  // Pending packet
  logic pending_q;
  logic chosen_q;
  pkt_desc_t pending_desc_q;
  logic [MaxPacketFlits-1:0][PayloadWidth-1:0] payload_q;
  logic error_q;
  logic [InjCountWidth-1:0] injected_q;

  // ==========================================================================
  // Staging
  // ==========================================================================

  always_comb begin
    for (int unsigned i = 0; i < InjectWords; i++) begin
      staged[i] = staged_valid_q[i] ? staged_data_q[i] : '0;
    end
  end

  // The clear comes one cycle after the owner changes. No write of the old
  // owner can arrive in that cycle, because the lock write took the only
  // register slot of the cycle before.
  assign lock_lost = (owner_prev_q == Host) && (lock_owner_i != Host);

  always_comb begin
    staged_valid_d = staged_valid_q;
    if (data_write_i) begin
      staged_valid_d[data_index_i] = 1'b1;
    end
    if (commit_accept || lock_lost) begin
      staged_valid_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_valid_q <= '0;
      owner_prev_q   <= HOST_NONE;
    end else begin
      staged_valid_q <= staged_valid_d;
      owner_prev_q   <= lock_owner_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_write_i) begin
      staged_data_q[data_index_i] <= data_i;
    end
  end

  assign staging_o = staged;

  // ==========================================================================
  // Commit check
  // ==========================================================================

  assign head = head_t'({staged[1], staged[0]});

  assign length_bad = (commit_data_i.length == '0) ||
                      (commit_data_i.length > LengthWidth'(MaxPacketFlits));
  assign vnet_bad = (commit_data_i.vnet != VNET_CTRL) && (commit_data_i.vnet != VNET_SCAN);
  assign ctrl_too_long = (commit_data_i.vnet == VNET_CTRL) &&
                         (commit_data_i.length > LengthWidth'(MaxCtrlFlits));
  assign dst_bad = (ExtCoordWidth'(head.dst.x) >= ExtCoordWidth'(MeshX)) ||
                   (ExtCoordWidth'(head.dst.y) >= ExtCoordWidth'(MeshY)) ||
                   (head.dst.port != EP_CLUSTER);
  assign owner_bad = (lock_owner_i != Host);

  logic unused_fields;
  assign unused_fields = ^{commit_data_i.zero, commit_data_i.zero_len, head.src, head.len,
                           head.tag, head.la_port, head.fields};

  assign commit_refused_o = commit_i &&
      (owner_bad || pending_q || length_bad || vnet_bad || ctrl_too_long || dst_bad);
  assign commit_accept = commit_i && !commit_refused_o;

  // Entries the packet can cause
  assign ctrl_single = (commit_data_i.length == LengthWidth'(1));

  // A CTRL packet whose length does not match its type is answered by the NI's
  // register unit, so it is charged to REGS with one entry whatever its type.
  always_comb begin
    commit_unit = UNIT_REGS;
    commit_need = NeedWidth'(1);
    if (commit_data_i.vnet == VNET_SCAN) begin
      commit_unit = UNIT_SCAN;
      if (head.mtype != MSG_SCAN_SETUP) begin
        commit_need = NeedWidth'(ScanDataAnswers);
      end
    end else if (ctrl_single) begin
      unique case (head.mtype)
        MSG_MBIST_RUN: begin
          commit_unit = UNIT_MBIST;
          commit_need = NeedWidth'(MbistAnswers);
        end
        MSG_LRC_CMD: commit_unit = UNIT_LRC;
        default:     ;
      endcase
    end
  end

  // ==========================================================================
  // Pending packet
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q      <= 1'b0;
      chosen_q       <= 1'b0;
      pending_desc_q <= '0;
      error_q        <= 1'b0;
      injected_q     <= '0;
    end else begin
      if (commit_accept) begin
        pending_q              <= 1'b1;
        pending_desc_q.valid   <= 1'b1;
        pending_desc_q.cluster <= cluster_of(head.dst.x, head.dst.y, MeshX);
        pending_desc_q.vnet    <= commit_data_i.vnet;
        pending_desc_q.unit    <= commit_unit;
        pending_desc_q.length  <= commit_data_i.length;
        pending_desc_q.need    <= commit_need;
      end else if (sent_i) begin
        pending_q <= 1'b0;
      end

      if (chosen_i) begin
        chosen_q <= 1'b1;
      end else if (sent_i) begin
        chosen_q <= 1'b0;
      end

      if (commit_i) begin
        error_q <= commit_refused_o;
      end

      if (sent_i) begin
        injected_q <= injected_q + 1'b1;
      end
    end
  end

  // Staged word pairs per flit
  always_ff @(posedge clk_i) begin
    if (commit_accept) begin
      for (int unsigned i = 0; i < MaxPacketFlits; i++) begin
        payload_q[i] <= {staged[2*i+1], staged[2*i]};
      end
    end
  end

  always_comb begin
    desc_o       = pending_desc_q;
    desc_o.valid = pending_q && !chosen_q;
  end

  assign payload_o = payload_q;

  always_comb begin
    status_o          = '0;
    status_o.pending  = pending_q;
    status_o.error    = error_q;
    status_o.injected = injected_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT(HostChosenWhenOffered_A, chosen_i |-> desc_o.valid)
  `HW_ASSERT(HostSentAfterChosen_A, sent_i |-> chosen_q)
  `HW_ASSERT(HostOneCommitPending_A, commit_accept |-> !pending_q)
  `HW_ASSERT(HostChosenIsPending_A, chosen_q |-> pending_q)
  `HW_ASSERT(HostPendingLength_A, pending_q |-> pending_desc_q.length inside {[1 : MaxPacketFlits]})
  `HW_ASSERT(HostPendingVnet_A, pending_q |-> pending_desc_q.vnet inside {VNET_CTRL, VNET_SCAN})
  `HW_ASSERT(HostNoWriteWhenLost_A, lock_lost |-> !data_write_i)
  `HW_ASSERT(HostScanUnit_A, (commit_data_i.vnet == VNET_SCAN) == (commit_unit == UNIT_SCAN))
  `HW_ASSERT(HostUnitCommandOneFlit_A, commit_unit inside {UNIT_MBIST, UNIT_LRC} |-> ctrl_single)
  `HW_ASSERT(HostRegsOneEntry_A, commit_unit == UNIT_REGS |-> commit_need == NeedWidth'(1))

endmodule
