// ============================================================================
// hw_alloc_settings.sv  Settings commit: drain, check and apply
// ============================================================================

module hw_alloc_settings
  import hw_pkg::*;
  import hw_alloc_pkg::*;
#(
    parameter int unsigned FuseRecords = 32,
    parameter int unsigned Clusters    = 4
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  boot_done_i,
    // Host writes
    input  logic                                  commit_i,
    input  logic                                  setting_write_i,
    input  logic [  Clusters-1:0][OwnedWidth-1:0] staged_quota_i,
    input  logic [  Clusters-1:0][OwnedWidth-1:0] staged_cap_i,
    // Pipeline and records
    input  logic                                  pipe_empty_i,
    input  logic [  Clusters-1:0][OwnedWidth-1:0] owned_i,
    input  logic [CountWidth-1:0]                 lost_count_i,
    // Active setting
    output logic [  Clusters-1:0][OwnedWidth-1:0] quota_o,
    output logic [  Clusters-1:0][OwnedWidth-1:0] cap_o,
    output logic                                  unused_load_o,
    output logic [  SumWidth-1:0]                 unused_value_o,
    output logic                                  hold_o,
    output logic                                  relocate_block_o,
    output logic                                  pending_o,
    output logic                                  reject_o
);

  `include "hw_assert.svh"

  typedef enum logic [1:0] {
    COMMIT_IDLE  = 2'd0,
    COMMIT_DRAIN = 2'd1,
    COMMIT_SUM   = 2'd2,
    COMMIT_CHECK = 2'd3
  } commit_state_e;

  localparam int unsigned Levels = (Clusters > 1) ? $clog2(Clusters) : 1;
  localparam int unsigned Leaves = 1 << Levels;

  commit_state_e state_q, state_d;
  logic [Clusters-1:0][OwnedWidth-1:0] quota_q;
  logic [Clusters-1:0][OwnedWidth-1:0] cap_q;
  logic [SumWidth-1:0] claim_sum;
  logic [SumWidth-1:0] unused_sum;
  logic quotas_legal;
  logic [SumWidth-1:0] claim_q;
  logic [SumWidth-1:0] unused_q;
  logic quotas_legal_q;
  logic [SumWidth-1:0] usable;
  logic accept;

  // ==========================================================================
  // Sums over clusters
  // ==========================================================================

  // Sums of max(quota, owned) and of the unused quota use balanced adder trees.
  // They are registered in the sum cycle and compared in the next.
  logic [Leaves-1:0][SumWidth-1:0] claim_term;
  logic [Leaves-1:0][SumWidth-1:0] unused_term;
  logic [Clusters-1:0] quota_legal;

  for (genvar c = 0; c < Leaves; c++) begin : gen_term
    if (c < Clusters) begin : gen_cluster
      logic above;
      assign above = staged_quota_i[c] > owned_i[c];
      assign claim_term[c] = SumWidth'(above ? staged_quota_i[c] : owned_i[c]);
      assign unused_term[c] = above ? SumWidth'(staged_quota_i[c] - owned_i[c]) : '0;
      assign quota_legal[c] = staged_quota_i[c] <= OwnedWidth'(RecordCeiling);
    end else begin : gen_pad
      assign claim_term[c]  = '0;
      assign unused_term[c] = '0;
    end
  end

  logic [Levels:0][Leaves-1:0][SumWidth-1:0] claim_tree;
  logic [Levels:0][Leaves-1:0][SumWidth-1:0] unused_tree;

  assign claim_tree[0]  = claim_term;
  assign unused_tree[0] = unused_term;

  for (genvar level = 0; level < Levels; level++) begin : gen_level
    for (genvar i = 0; i < Leaves; i++) begin : gen_node
      if (i < (Leaves >> (level + 1))) begin : gen_add
        assign claim_tree[level+1][i]  = claim_tree[level][2*i] + claim_tree[level][2*i+1];
        assign unused_tree[level+1][i] = unused_tree[level][2*i] + unused_tree[level][2*i+1];
      end else begin : gen_zero
        assign claim_tree[level+1][i]  = '0;
        assign unused_tree[level+1][i] = '0;
      end
    end
  end

  assign claim_sum    = claim_tree[Levels][0];
  assign unused_sum   = unused_tree[Levels][0];
  assign quotas_legal = &quota_legal;

  assign usable = SumWidth'(FuseRecords) - SumWidth'(lost_count_i);
  assign accept = quotas_legal_q && (claim_q <= usable);

  // ==========================================================================
  // Commit
  // ==========================================================================

  // A setting written during the sum cycle would be applied unchecked, so the
  // sum is taken again.
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      COMMIT_IDLE: begin
        if (commit_i && boot_done_i) begin
          state_d = COMMIT_DRAIN;
        end
      end
      COMMIT_DRAIN: begin
        if (pipe_empty_i) begin
          state_d = COMMIT_SUM;
        end
      end
      COMMIT_SUM: begin
        if (!setting_write_i) begin
          state_d = COMMIT_CHECK;
        end
      end
      COMMIT_CHECK: begin
        state_d = COMMIT_IDLE;
      end
      default: state_d = COMMIT_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= COMMIT_IDLE;
      quota_q        <= '0;
      cap_q          <= '0;
      claim_q        <= '0;
      unused_q       <= '0;
      quotas_legal_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (state_q == COMMIT_SUM) begin
        claim_q        <= claim_sum;
        unused_q       <= unused_sum;
        quotas_legal_q <= quotas_legal;
      end
      if ((state_q == COMMIT_CHECK) && accept) begin
        quota_q <= staged_quota_i;
        cap_q   <= staged_cap_i;
      end
    end
  end

  assign quota_o = quota_q;
  assign cap_o = cap_q;
  assign unused_load_o = (state_q == COMMIT_CHECK) && accept;
  assign unused_value_o = unused_q;
  assign hold_o = (state_q != COMMIT_IDLE);
  assign relocate_block_o = (state_q == COMMIT_SUM) || (state_q == COMMIT_CHECK);
  assign pending_o = (state_q != COMMIT_IDLE);

  // Early commit rejected
  assign reject_o = ((state_q == COMMIT_IDLE) && commit_i && !boot_done_i)
      || ((state_q == COMMIT_CHECK) && !accept);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  for (genvar c = 0; c < Clusters; c++) begin : gen_assert
    `HW_ASSERT(SettingsQuotaLegal_A, quota_q[c] <= OwnedWidth'(RecordCeiling))
  end
  `HW_ASSERT(SettingsAppliedEmpty_A, unused_load_o |-> pipe_empty_i)
  `HW_ASSERT(SettingsOwnedStable_A, state_q == COMMIT_CHECK |-> $stable(owned_i))
  `HW_ASSERT(SettingsLostStable_A, state_q == COMMIT_CHECK |-> $stable(lost_count_i))
  `HW_ASSERT(SettingsAfterBoot_A, state_q != COMMIT_IDLE |-> boot_done_i)

endmodule
