// ============================================================================
// hw_alloc_regs.sv  Allocator register window and status
// ============================================================================

module hw_alloc_regs
  import hw_pkg::*;
  import hw_reg_pkg::*;
  import hw_alloc_pkg::*;
#(
    parameter  int unsigned FuseRecords   = 32,
    parameter  int unsigned Clusters      = 4,
    parameter  int unsigned StrobeReset   = FuseReadStrobeMax,
    parameter  int unsigned PulseReset    = FusePulseMax,
    parameter  int unsigned RecoveryReset = FuseRecoveryMax,
    localparam int unsigned ClusterIndex  = (Clusters > 1) ? $clog2(Clusters) : 1
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  reg_req_t                                                reg_req_i,
    output reg_rsp_t                                                reg_rsp_o,
    input  host_e                                                   lock_owner_i,
    // Staged setting and commands
    output logic               [      Clusters-1:0][OwnedWidth-1:0] staged_quota_o,
    output logic               [      Clusters-1:0][OwnedWidth-1:0] staged_cap_o,
    output logic                                                    commit_o,
    output logic                                                    setting_write_o,
    // Fuse programming
    output logic                                                    program_on_grant_o,
    output logic               [FuseRetryWidth-1:0]                 retry_limit_o,
    output alloc_fuse_timing_t                                      timing_o,
    output logic                                                    fuse_commit_o,
    input  logic                                                    fuse_commit_active_i,
    input  logic                                                    fuse_commit_end_i,
    // Allocator state
    input  logic                                                    boot_done_i,
    input  logic                                                    commit_pending_i,
    input  logic               [      Clusters-1:0][OwnedWidth-1:0] quota_i,
    input  logic               [      Clusters-1:0][OwnedWidth-1:0] cap_i,
    input  logic               [      Clusters-1:0][OwnedWidth-1:0] owned_i,
    input  fuse_record_t       [   FuseRecords-1:0]                 shadow_i,
    input  record_state_e      [   FuseRecords-1:0]                 state_i,
    input  logic               [    CountWidth-1:0]                 free_count_i,
    input  logic               [    CountWidth-1:0]                 lost_count_i,
    input  logic               [    CountWidth-1:0]                 waiting_count_i,
    // Event pulses
    input  logic                                                    reject_i,
    input  logic                                                    reserve_low_i,
    input  logic                                                    no_record_i,
    input  logic                                                    protocol_error_i,
    input  logic                                                    stale_i,
    input  logic                                                    no_spare_i,
    input  logic                                                    programmed_i,
    input  logic                                                    verify_fail_i,
    input  logic                                                    retried_i,
    input  logic                                                    fuse_done_i,
    output logic               [       NumIrqs-1:0]                 irq_event_o
);

  `include "hw_assert.svh"

  localparam int unsigned RecordsPerWord = 16;
  localparam int unsigned StateWords = (FuseRecords + RecordsPerWord - 1) / RecordsPerWord;
  localparam int unsigned IndexWidth = $clog2(FuseRecords);
  localparam int unsigned StateIndexWidth = (StateWords > 1) ? $clog2(StateWords) : 1;
  localparam int unsigned ByteCountWidth = 8;
  localparam int unsigned ClusterWindowLsb = 6;
  localparam int unsigned WordLsb = 2;
  localparam logic [RegAddrWidth-1:0] ShadowEnd = REG_ALLOC_SHADOW + RegAddrWidth'(4 * FuseRecords);
  localparam logic [RegAddrWidth-1:0] StateEnd = REG_ALLOC_STATE + RegAddrWidth'(4 * StateWords);

  reg_req_t req;
  logic aligned;
  logic owner_write;
  logic [RegAddrWidth-1:0] shadow_offset;
  logic [RegAddrWidth-1:0] state_offset;
  logic [ClusterWidth-1:0] cluster_word;
  logic [ClusterIndex-1:0] cluster_index;
  logic [IndexWidth-1:0] record_index;
  logic [StateIndexWidth-1:0] state_index;

  logic sel_status;
  logic sel_ctrl;
  logic sel_counts;
  logic sel_fuse;
  logic sel_fuse_ctrl;
  logic sel_fuse_commit;
  logic sel_fuse_timing;
  logic sel_fuse_result;
  logic sel_setting;
  logic sel_active;
  logic sel_shadow;
  logic sel_state;
  logic mapped;

  logic [Clusters-1:0][OwnedWidth-1:0] staged_quota_q;
  logic [Clusters-1:0][OwnedWidth-1:0] staged_cap_q;
  alloc_status_t status;
  logic settings_reject_q;
  logic reserve_broken_q;
  logic protocol_error_q;
  logic fuse_no_spare_q;
  logic [ByteCountWidth-1:0] stale_count_q;
  logic [ByteCountWidth-1:0] programmed_count_q;
  logic [ByteCountWidth-1:0] verify_fail_count_q;
  logic [ByteCountWidth-1:0] retried_count_q;
  logic fuse_commit_refused_q;
  alloc_fuse_ctrl_t fuse_ctrl_q;
  alloc_fuse_timing_t fuse_timing_q;
  alloc_fuse_result_t fuse_result_q;
  logic fuse_commit_write;
  logic fuse_commit_refused;
  logic timing_write;
  logic timing_refused;
  logic refused;
  logic clear;
  logic reserve_set;
  logic alloc_error_q;
  logic fuse_done_q;
  logic [RegDataWidth-1:0] read_word;

  // ==========================================================================
  // Decode
  // ==========================================================================

  assign req = reg_req_i;
  assign aligned = (req.addr[WordLsb-1:0] == '0);
  assign cluster_word = req.addr[ClusterWindowLsb-1:WordLsb];
  assign cluster_index = ClusterIndex'(cluster_word);
  assign shadow_offset = req.addr - REG_ALLOC_SHADOW;
  assign state_offset = req.addr - REG_ALLOC_STATE;
  assign record_index = IndexWidth'(shadow_offset >> WordLsb);
  assign state_index = StateIndexWidth'(state_offset >> WordLsb);

  assign sel_status = (req.addr == REG_ALLOC_STATUS);
  assign sel_ctrl = (req.addr == REG_ALLOC_CTRL);
  assign sel_counts = (req.addr == REG_ALLOC_COUNTS);
  assign sel_fuse = (req.addr == REG_ALLOC_FUSE);
  assign sel_fuse_ctrl = (req.addr == REG_ALLOC_FUSE_CTRL);
  assign sel_fuse_commit = (req.addr == REG_ALLOC_FUSE_COMMIT);
  assign sel_fuse_timing = (req.addr == REG_ALLOC_FUSE_TIMING);
  assign sel_fuse_result = (req.addr == REG_ALLOC_FUSE_RESULT);
  assign sel_setting = aligned
      && ((ClusterWidth + 1)'(cluster_word) < (ClusterWidth + 1)'(Clusters))
      && (req.addr[RegAddrWidth-1:ClusterWindowLsb]
          == REG_ALLOC_SETTING[RegAddrWidth-1:ClusterWindowLsb]);
  assign sel_active = aligned
      && ((ClusterWidth + 1)'(cluster_word) < (ClusterWidth + 1)'(Clusters))
      && (req.addr[RegAddrWidth-1:ClusterWindowLsb]
          == REG_ALLOC_ACTIVE[RegAddrWidth-1:ClusterWindowLsb]);
  assign sel_shadow = aligned && (req.addr >= REG_ALLOC_SHADOW) && (req.addr < ShadowEnd);
  assign sel_state = aligned && (req.addr >= REG_ALLOC_STATE) && (req.addr < StateEnd);

  assign mapped = sel_status || sel_ctrl || sel_counts || sel_fuse || sel_fuse_ctrl
      || sel_fuse_commit || sel_fuse_timing || sel_fuse_result || sel_setting || sel_active
      || sel_shadow || sel_state;

  // ==========================================================================
  // Writes
  // ==========================================================================

  alloc_ctrl_t ctrl;
  alloc_setting_t setting;

  assign ctrl            = alloc_ctrl_t'(req.wdata);
  assign setting         = alloc_setting_t'(req.wdata);
  assign commit_o        = owner_write && sel_ctrl && ctrl.commit;
  assign clear           = owner_write && sel_ctrl && ctrl.clear;
  assign setting_write_o = owner_write && sel_setting;

  alloc_fuse_ctrl_t   fuse_ctrl;
  alloc_fuse_commit_t fuse_commit;
  alloc_fuse_timing_t fuse_timing;

  assign fuse_ctrl   = alloc_fuse_ctrl_t'(req.wdata);
  assign fuse_commit = alloc_fuse_commit_t'(req.wdata);
  assign fuse_timing = alloc_fuse_timing_t'(req.wdata);

  logic unused_wdata;
  assign unused_wdata = ^{
    ctrl.zero,
    setting.zero_hi,
    setting.zero_lo,
    fuse_ctrl.zero_hi,
    fuse_ctrl.zero_lo,
    fuse_commit.zero,
    fuse_timing.zero_hi,
    fuse_timing.zero_mid,
    fuse_timing.zero_lo
  };

  // Commit and timing refusals
  assign fuse_commit_write = owner_write && sel_fuse_commit && fuse_commit.start;
  assign fuse_commit_refused = fuse_commit_write && (!boot_done_i || fuse_commit_active_i);
  assign fuse_commit_o = fuse_commit_write && !fuse_commit_refused;

  assign timing_write = owner_write && sel_fuse_timing;
  assign timing_refused = timing_write && (fuse_commit_active_i || (fuse_timing.read_strobe == '0)
      || (fuse_timing.program_pulse == '0)
      || (fuse_timing.recovery < FuseRecoveryWidth'(FuseRecoveryFloor)));

  assign refused = fuse_commit_refused || timing_refused;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fuse_ctrl_q <= '0;
      fuse_timing_q <= '{
          read_strobe: FuseStrobeWidth'(StrobeReset),
          program_pulse: FusePulseWidth'(PulseReset),
          recovery: FuseRecoveryWidth'(RecoveryReset),
          default: '0
      };
    end else begin
      if (owner_write && sel_fuse_ctrl) begin
        fuse_ctrl_q.program_on_grant <= fuse_ctrl.program_on_grant;
        fuse_ctrl_q.retry_limit      <= fuse_ctrl.retry_limit;
      end
      if (timing_write && !timing_refused) begin
        fuse_timing_q.read_strobe   <= fuse_timing.read_strobe;
        fuse_timing_q.program_pulse <= fuse_timing.program_pulse;
        fuse_timing_q.recovery      <= fuse_timing.recovery;
      end
    end
  end

  assign program_on_grant_o = fuse_ctrl_q.program_on_grant;
  assign retry_limit_o = fuse_ctrl_q.retry_limit;
  assign timing_o = fuse_timing_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_quota_q <= '0;
      staged_cap_q   <= '0;
    end else if (setting_write_o) begin
      staged_quota_q[cluster_index] <= setting.quota;
      staged_cap_q[cluster_index]   <= setting.cap;
    end
  end

  assign staged_quota_o = staged_quota_q;
  assign staged_cap_o = staged_cap_q;

  // ==========================================================================
  // Status and counts
  // ==========================================================================

  // Event wins over clear
  assign reserve_set = reserve_low_i || no_record_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settings_reject_q     <= 1'b0;
      reserve_broken_q      <= 1'b0;
      protocol_error_q      <= 1'b0;
      fuse_no_spare_q       <= 1'b0;
      stale_count_q         <= '0;
      programmed_count_q    <= '0;
      verify_fail_count_q   <= '0;
      retried_count_q       <= '0;
      fuse_commit_refused_q <= 1'b0;
      fuse_result_q         <= '0;
      alloc_error_q         <= 1'b0;
      fuse_done_q           <= 1'b0;
    end else begin
      settings_reject_q <= reject_i || (settings_reject_q && !clear);
      reserve_broken_q <= reserve_set || (reserve_broken_q && !clear);
      protocol_error_q <= protocol_error_i || (protocol_error_q && !clear);
      fuse_no_spare_q <= no_spare_i || (fuse_no_spare_q && !clear);
      fuse_commit_refused_q <= fuse_commit_refused || (fuse_commit_refused_q && !clear);
      if (stale_i && (stale_count_q != '1)) begin
        stale_count_q <= stale_count_q + 1'b1;
      end
      if (programmed_i && (programmed_count_q != '1)) begin
        programmed_count_q <= programmed_count_q + 1'b1;
      end
      if (verify_fail_i && (verify_fail_count_q != '1)) begin
        verify_fail_count_q <= verify_fail_count_q + 1'b1;
      end
      if (retried_i && (retried_count_q != '1)) begin
        retried_count_q <= retried_count_q + 1'b1;
      end

      // Running commit counts
      if (fuse_commit_o) begin
        fuse_result_q <= '0;
      end else if (fuse_commit_active_i) begin
        if (programmed_i && (fuse_result_q.programmed != '1)) begin
          fuse_result_q.programmed <= fuse_result_q.programmed + 1'b1;
        end
        if (retried_i && (fuse_result_q.retried != '1)) begin
          fuse_result_q.retried <= fuse_result_q.retried + 1'b1;
        end
        if (verify_fail_i && (fuse_result_q.relocated != '1)) begin
          fuse_result_q.relocated <= fuse_result_q.relocated + 1'b1;
        end
      end
      // Interrupt bit 6 rises when an error bit goes from clear to set. A clear
      // that its own cause sets again counts as a new rise.
      alloc_error_q <= (reserve_set && !(reserve_broken_q && !clear)) ||
                       (no_spare_i && !(fuse_no_spare_q && !clear));
      // Bit 7 is set once at the end of a fuse commit, and outside a commit
      // when the last waiting record ends.
      fuse_done_q   <= fuse_commit_end_i || (fuse_done_i && !fuse_commit_active_i);
    end
  end

  always_comb begin
    status                     = '0;
    status.boot_done           = boot_done_i;
    status.settings_reject     = settings_reject_q;
    status.reserve_broken      = reserve_broken_q;
    status.protocol_error      = protocol_error_q;
    status.fuse_no_spare       = fuse_no_spare_q;
    status.fuse_busy           = (waiting_count_i != '0);
    status.commit_pending      = commit_pending_i;
    status.fuse_commit_active  = fuse_commit_active_i;
    status.fuse_commit_refused = fuse_commit_refused_q;
  end

  always_comb begin
    irq_event_o                  = '0;
    irq_event_o[IRQ_ALLOC_ERROR] = alloc_error_q;
    irq_event_o[IRQ_FUSE_DONE]   = fuse_done_q;
  end

  // ==========================================================================
  // Reads and answer
  // ==========================================================================

  alloc_setting_t staged_word;
  alloc_active_t active_word;
  logic [RegDataWidth-1:0] state_word;

  always_comb begin
    staged_word       = '0;
    staged_word.quota = staged_quota_q[cluster_index];
    staged_word.cap   = staged_cap_q[cluster_index];
    active_word       = '0;
    active_word.quota = quota_i[cluster_index];
    active_word.cap   = cap_i[cluster_index];
    active_word.owned = owned_i[cluster_index];
  end

  // Record 16k+i is read at bits [2i+1:2i] of word k.
  always_comb begin
    state_word = '0;
    for (int unsigned i = 0; i < RecordsPerWord; i++) begin
      for (int unsigned k = 0; k < StateWords; k++) begin
        if ((state_index == StateIndexWidth'(k)) && (k * RecordsPerWord + i < FuseRecords)) begin
          state_word[2*i+:2] = state_i[k*RecordsPerWord+i];
        end
      end
    end
  end

  always_comb begin
    read_word = '0;
    if (req.valid && !req.write && mapped) begin
      unique case (1'b1)
        sel_status: read_word = RegDataWidth'(status);
        sel_counts:
        read_word = {
          waiting_count_i[ByteCountWidth-1:0],
          stale_count_q,
          lost_count_i[ByteCountWidth-1:0],
          free_count_i[ByteCountWidth-1:0]
        };
        sel_fuse:
        read_word = RegDataWidth'({retried_count_q, verify_fail_count_q, programmed_count_q});
        sel_fuse_ctrl: read_word = RegDataWidth'(fuse_ctrl_q);
        sel_fuse_timing: read_word = RegDataWidth'(fuse_timing_q);
        sel_fuse_result: read_word = RegDataWidth'(fuse_result_q);
        sel_setting: read_word = RegDataWidth'(staged_word);
        sel_active: read_word = RegDataWidth'(active_word);
        sel_shadow: read_word = RegDataWidth'(shadow_i[record_index]);
        sel_state: read_word = state_word;
        default: ;
      endcase
    end
  end

  // hw_access already refuses writes from a host without the lock. The check is
  // repeated here so that no write can bypass it.
  hw_reg_answer #(
      .DataWidth(RegDataWidth)
  ) u_answer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (req.valid),
      .write_i      (req.write),
      .host_i       (req.host),
      .lock_owner_i (lock_owner_i),
      .mapped_i     (mapped),
      .refused_i    (refused),
      .rdata_i      (read_word),
      .owner_write_o(owner_write),
      .reg_rsp_o    (reg_rsp_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT(AllocRegsOneSelect_A, $onehot0({sel_status, sel_ctrl, sel_counts, sel_fuse,
                                             sel_fuse_ctrl, sel_fuse_commit, sel_fuse_timing,
                                             sel_fuse_result, sel_setting, sel_active, sel_shadow,
                                             sel_state}))
  `HW_ASSERT(AllocRegsWriteByOwner_A,
             commit_o || clear || setting_write_o |-> req.host == lock_owner_i)
  `HW_ASSERT(AllocRegsInWindow_A, req.valid |-> req.addr[RegAddrWidth-1] == 1'b1)
  `HW_ASSERT(AllocRegsFuseCommitAfterBoot_A, fuse_commit_o |-> boot_done_i && !fuse_commit_active_i)
  `HW_ASSERT(AllocRegsTimingFrozen_A, fuse_commit_active_i |=> $stable(fuse_timing_q))
  `HW_ASSERT(
      AllocRegsTimingLegal_A,
      fuse_timing_q.read_strobe != '0 && fuse_timing_q.program_pulse != '0 && fuse_timing_q.recovery >= FuseRecoveryWidth'(FuseRecoveryFloor))
  `HW_ASSERT(AllocRegsFuseReservedZero_A,
             fuse_ctrl_q.zero_hi == '0 && fuse_ctrl_q.zero_lo == '0 && fuse_result_q.zero == '0)

endmodule
