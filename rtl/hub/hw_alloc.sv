// ============================================================================
// hw_alloc.sv  Spare allocator and fuse controller
// ============================================================================

module hw_alloc
  import hw_pkg::*;
  import hw_reg_pkg::*;
  import hw_alloc_pkg::*;
#(
    parameter  int unsigned MeshX         = 2,
    parameter  int unsigned MeshY         = 2,
    parameter  int unsigned Srams         = 16,
    parameter  int unsigned FuseRecords   = 32,
    parameter  int unsigned Clusters      = MeshX * MeshY,
    // Reset timing of the macro. Only the formal harness shortens it.
    parameter  int unsigned StrobeReset   = FuseReadStrobeMax,
    parameter  int unsigned PulseReset    = FusePulseMax,
    parameter  int unsigned RecoveryReset = FuseRecoveryMax,
    localparam int unsigned IndexWidth    = $clog2(FuseRecords),
    localparam int unsigned ClusterIndex  = (Clusters > 1) ? $clog2(Clusters) : 1
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Register window
    input  reg_req_t                reg_req_i,
    output reg_rsp_t                reg_rsp_o,
    input  host_e                   lock_owner_i,
    // REQ packets from NI
    input  logic                    req_valid_i,
    output logic                    req_ready_o,
    input  pkt_flit_t               req_flit_i,
    // RSP packets to NI
    output logic                    rsp_valid_o,
    input  logic                    rsp_ready_i,
    output pkt_flit_t               rsp_flit_o,
    // Fuse macro
    output fuse_req_t               fuse_req_o,
    input  fuse_rsp_t               fuse_rsp_i,
    output logic      [NumIrqs-1:0] irq_event_o
);

  `include "hw_assert.svh"

  // Record shadow
  fuse_record_t [FuseRecords-1:0] shadow;
  record_state_e [FuseRecords-1:0] record_state;
  logic [FuseRecords-1:0] free;
  logic [FuseRecords-1:0] owned_records;
  logic [FuseRecords-1:0] waiting;
  logic [CountWidth-1:0] free_count;
  logic [CountWidth-1:0] lost_count;
  logic [CountWidth-1:0] waiting_count;
  logic fuse_done;

  // Boot read
  logic boot_write;
  logic [IndexWidth-1:0] boot_index;
  fuse_record_t boot_record;
  record_state_e boot_state;
  logic boot_own;
  logic [ClusterWidth-1:0] boot_owner;
  logic boot_read_done;
  logic boot_done;

  // Takes, grants and programming
  logic take_valid;
  logic [FuseRecords-1:0] take_onehot;
  logic take_relocate;
  logic take_request;
  logic grant_write;
  logic [IndexWidth-1:0] grant_index;
  fuse_record_t grant_record;
  logic finish_valid;
  logic [IndexWidth-1:0] finish_index;
  logic finish_ok;
  fuse_record_t finish_record;
  logic relocate_req;
  fuse_record_t relocate_record;
  logic relocate_ack;
  logic relocate_found;

  // Accounting and settings
  logic [Clusters-1:0][OwnedWidth-1:0] owned;
  logic [Clusters-1:0][OwnedWidth-1:0] quota;
  logic [Clusters-1:0][OwnedWidth-1:0] cap;
  logic [Clusters-1:0][OwnedWidth-1:0] staged_quota;
  logic [Clusters-1:0][OwnedWidth-1:0] staged_cap;
  logic unused_load;
  logic [SumWidth-1:0] unused_value;
  logic settings_hold;
  logic relocate_block;
  logic commit_pending;
  logic commit;
  logic setting_write;
  logic pipe_empty;

  // Answers and boot messages
  logic answer_valid;
  logic [PayloadWidth-1:0] answer;
  logic dist_valid;
  logic [PayloadWidth-1:0] dist_message;
  logic rsp_in_valid;
  logic rsp_in_ready;
  logic [PayloadWidth-1:0] rsp_in;
  logic [PayloadWidth-1:0] rsp_out;
  logic [$clog2(RspDepth+1)-1:0] rsp_count;

  // Event pulses
  logic reject;
  logic reserve_low;
  logic no_record;
  logic protocol_error;
  logic stale;
  logic no_spare;
  logic programmed;
  logic verify_fail;
  logic retried;

  // Programming mode and commit
  logic program_on_grant;
  logic [FuseRetryWidth-1:0] retry_limit;
  alloc_fuse_timing_t fuse_timing;
  logic fuse_commit;
  logic fuse_commit_active;
  logic fuse_commit_end;

  // ==========================================================================
  // Records
  // ==========================================================================

  hw_alloc_store #(
      .FuseRecords(FuseRecords)
  ) u_store (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .boot_write_i      (boot_write),
      .boot_index_i      (boot_index),
      .boot_record_i     (boot_record),
      .boot_state_i      (boot_state),
      .take_valid_i      (take_valid),
      .take_onehot_i     (take_onehot),
      .take_relocate_i   (take_relocate),
      .take_request_i    (take_request),
      .relocate_request_i(relocate_ack),
      .relocate_record_i (relocate_record),
      .grant_write_i     (grant_write),
      .grant_index_i     (grant_index),
      .grant_record_i    (grant_record),
      .finish_valid_i    (finish_valid),
      .finish_index_i    (finish_index),
      .finish_ok_i       (finish_ok),
      .finish_record_i   (finish_record),
      .shadow_o          (shadow),
      .state_o           (record_state),
      .free_o            (free),
      .owned_o           (owned_records),
      .waiting_o         (waiting),
      .free_count_o      (free_count),
      .lost_count_o      (lost_count),
      .waiting_count_o   (waiting_count),
      .fuse_done_o       (fuse_done)
  );

  // ==========================================================================
  // Fuse controller
  // ==========================================================================

  hw_alloc_fuse #(
      .Srams        (Srams),
      .FuseRecords  (FuseRecords),
      .Clusters     (Clusters),
      .RecoveryReset(RecoveryReset)
  ) u_fuse (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .fuse_req_o        (fuse_req_o),
      .fuse_rsp_i        (fuse_rsp_i),
      .timing_i          (fuse_timing),
      .program_on_grant_i(program_on_grant),
      .retry_limit_i     (retry_limit),
      .commit_start_i    (fuse_commit),
      .grant_write_i     (grant_write),
      .waiting_count_i   (waiting_count),
      .commit_active_o   (fuse_commit_active),
      .commit_end_o      (fuse_commit_end),
      .boot_write_o      (boot_write),
      .boot_index_o      (boot_index),
      .boot_record_o     (boot_record),
      .boot_state_o      (boot_state),
      .boot_own_o        (boot_own),
      .boot_owner_o      (boot_owner),
      .owned_i           (owned),
      .boot_read_done_o  (boot_read_done),
      .boot_done_i       (boot_done),
      .waiting_i         (waiting),
      .shadow_i          (shadow),
      .finish_valid_o    (finish_valid),
      .finish_index_o    (finish_index),
      .finish_ok_o       (finish_ok),
      .finish_record_o   (finish_record),
      .relocate_req_o    (relocate_req),
      .relocate_record_o (relocate_record),
      .relocate_ack_i    (relocate_ack),
      .relocate_found_i  (relocate_found),
      .programmed_o      (programmed),
      .verify_fail_o     (verify_fail),
      .retried_o         (retried),
      .no_spare_o        (no_spare)
  );

  // ==========================================================================
  // Boot distribution
  // ==========================================================================

  hw_alloc_dist #(
      .MeshX      (MeshX),
      .FuseRecords(FuseRecords),
      .Clusters   (Clusters)
  ) u_dist (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (boot_read_done),
      .owned_i      (owned_records),
      .shadow_i     (shadow),
      .owned_count_i(owned),
      .out_valid_o  (dist_valid),
      .out_ready_i  (rsp_in_ready && !boot_done),
      .out_o        (dist_message),
      .done_o       (boot_done)
  );

  // ==========================================================================
  // Request pipeline and settings
  // ==========================================================================

  hw_alloc_pipe #(
      .MeshX      (MeshX),
      .MeshY      (MeshY),
      .FuseRecords(FuseRecords),
      .Clusters   (Clusters)
  ) u_pipe (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .open_i          (boot_done && !settings_hold),
      .req_valid_i     (req_valid_i),
      .req_ready_o     (req_ready_o),
      .req_flit_i      (req_flit_i),
      .answer_valid_o  (answer_valid),
      .answer_ready_i  (rsp_in_ready && boot_done),
      .answer_o        (answer),
      .boot_own_i      (boot_own),
      .boot_owner_i    (boot_owner),
      .owned_o         (owned),
      .quota_i         (quota),
      .cap_i           (cap),
      .unused_load_i   (unused_load),
      .unused_value_i  (unused_value),
      .free_i          (free),
      .free_count_i    (free_count),
      .take_valid_o    (take_valid),
      .take_onehot_o   (take_onehot),
      .take_relocate_o (take_relocate),
      .take_request_o  (take_request),
      .relocate_req_i  (relocate_req),
      .relocate_block_i(relocate_block),
      .relocate_ack_o  (relocate_ack),
      .relocate_found_o(relocate_found),
      .grant_write_o   (grant_write),
      .grant_index_o   (grant_index),
      .grant_record_o  (grant_record),
      .empty_o         (pipe_empty),
      .protocol_error_o(protocol_error),
      .stale_o         (stale),
      .no_record_o     (no_record),
      .reserve_low_o   (reserve_low)
  );

  hw_alloc_settings #(
      .FuseRecords(FuseRecords),
      .Clusters   (Clusters)
  ) u_settings (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .boot_done_i     (boot_done),
      .commit_i        (commit),
      .setting_write_i (setting_write),
      .staged_quota_i  (staged_quota),
      .staged_cap_i    (staged_cap),
      .pipe_empty_i    (pipe_empty),
      .owned_i         (owned),
      .lost_count_i    (lost_count),
      .quota_o         (quota),
      .cap_o           (cap),
      .unused_load_o   (unused_load),
      .unused_value_o  (unused_value),
      .hold_o          (settings_hold),
      .relocate_block_o(relocate_block),
      .pending_o       (commit_pending),
      .reject_o        (reject)
  );

  // ==========================================================================
  // Outbound RSP queue
  // ==========================================================================

  // Boot messages, then answers
  assign rsp_in_valid = boot_done ? answer_valid : dist_valid;
  assign rsp_in       = boot_done ? answer : dist_message;

  hw_fifo #(
      .Width(PayloadWidth),
      .Depth(RspDepth)
  ) u_rsp_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (rsp_in_valid),
      .in_ready_o (rsp_in_ready),
      .in_data_i  (rsp_in),
      .out_valid_o(rsp_valid_o),
      .out_ready_i(rsp_ready_i),
      .out_data_o (rsp_out),
      .count_o    (rsp_count)
  );

  assign rsp_flit_o = '{head: 1'b1, tail: 1'b1, payload: rsp_out};

  logic unused_rsp_count;
  assign unused_rsp_count = ^rsp_count;

  // ==========================================================================
  // Registers
  // ==========================================================================

  hw_alloc_regs #(
      .FuseRecords  (FuseRecords),
      .Clusters     (Clusters),
      .StrobeReset  (StrobeReset),
      .PulseReset   (PulseReset),
      .RecoveryReset(RecoveryReset)
  ) u_regs (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .reg_req_i           (reg_req_i),
      .reg_rsp_o           (reg_rsp_o),
      .lock_owner_i        (lock_owner_i),
      .staged_quota_o      (staged_quota),
      .staged_cap_o        (staged_cap),
      .commit_o            (commit),
      .setting_write_o     (setting_write),
      .program_on_grant_o  (program_on_grant),
      .retry_limit_o       (retry_limit),
      .timing_o            (fuse_timing),
      .fuse_commit_o       (fuse_commit),
      .fuse_commit_active_i(fuse_commit_active),
      .fuse_commit_end_i   (fuse_commit_end),
      .boot_done_i         (boot_done),
      .commit_pending_i    (commit_pending),
      .quota_i             (quota),
      .cap_i               (cap),
      .owned_i             (owned),
      .shadow_i            (shadow),
      .state_i             (record_state),
      .free_count_i        (free_count),
      .lost_count_i        (lost_count),
      .waiting_count_i     (waiting_count),
      .reject_i            (reject),
      .reserve_low_i       (reserve_low),
      .no_record_i         (no_record),
      .protocol_error_i    (protocol_error),
      .stale_i             (stale),
      .no_spare_i          (no_spare),
      .programmed_i        (programmed),
      .verify_fail_i       (verify_fail),
      .retried_i           (retried),
      .fuse_done_i         (fuse_done),
      .irq_event_o         (irq_event_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef HW_NO_ASSERT
  // Repairs left unprogrammed keep their owner's count without a record, and
  // only a relocation can take a record that backs a quota.
  logic [Clusters-1:0][OwnedWidth-1:0] unbacked_q;
  logic relocated_q;
  logic relocating_q;
  logic [ClusterWidth-1:0] relocating_owner_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unbacked_q         <= '0;
      relocated_q        <= 1'b0;
      relocating_q       <= 1'b0;
      relocating_owner_q <= '0;
    end else begin
      // Relocated data one cycle later
      relocating_q       <= take_valid && take_relocate;
      relocating_owner_q <= relocate_record.owner;
      if (no_spare) begin
        unbacked_q[ClusterIndex'(relocate_record.owner)] <=
            unbacked_q[ClusterIndex'(relocate_record.owner)] + 1'b1;
      end
      if (relocate_ack) begin
        relocated_q <= 1'b1;
      end
    end
  end

  // A granted record has no data between its take and its commit stage, so its
  // marker is still clear and it is not counted. Operands are passed in so that
  // the assertion samples them.
  function automatic logic [OwnedWidth:0] records_of(record_state_e [FuseRecords-1:0] states,
                                                     fuse_record_t [FuseRecords-1:0] records,
                                                     logic [ClusterWidth-1:0] cluster);
    logic [OwnedWidth:0] count;
    count = '0;
    for (int unsigned r = 0; r < FuseRecords; r++) begin
      if (((states[r] == RECORD_OWNED) || (states[r] == RECORD_PENDING))
          && (records[r].valid == ValidMarker) && (records[r].owner == cluster)) begin
        count = count + 1'b1;
      end
    end
    return count;
  endfunction

  for (genvar c = 0; c < Clusters; c++) begin : gen_accounting
    `HW_ASSERT(AllocOwnedMatchesRecords_A,
               boot_done |-> (OwnedWidth + 1)'(owned[c]) == records_of(
                   record_state, shadow, ClusterWidth'(c)
               ) + (OwnedWidth + 1)'(unbacked_q[c]) +
                   (OwnedWidth + 1)'(relocating_q && (relocating_owner_q == ClusterWidth'(c))))
  end

  `HW_ASSERT(AllocReserveBacked_A, reserve_low || no_record |-> relocated_q)
`endif

  `HW_ASSERT_HANDSHAKE(AllocRspHandshake_A, rsp_valid_o, rsp_ready_i, rsp_flit_o)
  `HW_ASSERT(AllocRspOneSource_A, boot_done |-> !dist_valid)
  `HW_ASSERT(AllocNoRequestBeforeBoot_A, !boot_done |-> !req_ready_o)
  `HW_ASSERT_KNOWN(AllocFuseKnown_A, fuse_req_o)
  `HW_ASSERT_KNOWN(AllocRspKnown_A, rsp_valid_o)

endmodule
