// ============================================================================
// hw_sched_fence.sv  Fence, drain and timeout state of one cluster
// ============================================================================

module hw_sched_fence
  import hw_pkg::*;
  import hw_sched_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                pwr_ok_i,
    input  logic                                chain_loaded_i,
    input  logic          [   TimeoutWidth-1:0] progress_timeout_i,
    input  logic          [JobTimeoutWidth-1:0] job_timeout_i,
    // Host fence writes
    input  logic                                host_fence_i,
    input  logic                                host_release_i,
    // Unit progress
    input  logic          [       NumUnits-1:0] running_i,
    input  logic          [       NumUnits-1:0] restart_i,
    input  logic                                job_running_i,
    // Job present
    input  logic                                job_present_i,
    // Drain status
    input  logic                                drained_i,
    output fence_state_e                        state_o,
    output logic                                fenced_now_o,
    output logic                                release_pending_o,
    output fence_causes_t                       causes_o,
    output logic          [       NumUnits-1:0] expired_o
);

  `include "hw_assert.svh"

  localparam logic [TimeoutWidth-1:0] TimerMax = '1;
  localparam logic [JobTimeoutWidth-1:0] JobTimerMax = '1;

  fence_state_e state_q, state_d;
  logic pwr_ok_q;
  logic release_pending_q, release_pending_d;
  fence_causes_t causes_q, causes_d;
  fence_causes_t cause_now;
  logic [NumUnits-1:0] expired_q, expired_d;
  logic [NumUnits-1:0] expire_now;
  logic [TimeoutWidth-1:0] timer_q[NumUnits];
  logic [JobTimeoutWidth-1:0] job_timer_q;
  logic released;

  // ==========================================================================
  // Progress timers
  // ==========================================================================

  // A timer counts while its unit has unanswered work, and restarts on any
  // progress of that unit alone.
  for (genvar u = 0; u < NumUnits; u++) begin : gen_timer
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        timer_q[u] <= '0;
      end else if (!running_i[u] || restart_i[u] || released) begin
        timer_q[u] <= '0;
      end else if (timer_q[u] != TimerMax) begin
        timer_q[u] <= timer_q[u] + 1'b1;
      end
    end

    assign expire_now[u] = running_i[u] && (timer_q[u] >= progress_timeout_i);
  end

  // ==========================================================================
  // Job timer
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_timer_q <= '0;
    end else if (!job_running_i || released) begin
      job_timer_q <= '0;
    end else if (job_timer_q != JobTimerMax) begin
      job_timer_q <= job_timer_q + 1'b1;
    end
  end

  // ==========================================================================
  // Causes
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pwr_ok_q <= 1'b0;
    end else begin
      pwr_ok_q <= pwr_ok_i;
    end
  end

  always_comb begin
    cause_now.power = (pwr_ok_q || job_present_i) && !pwr_ok_i;
    cause_now.progress = (expire_now != '0);
    cause_now.job_timer = job_running_i && (job_timeout_i != '0) && (job_timer_q >= job_timeout_i);
    // Host fence of inactive ignored
    cause_now.host = host_fence_i && (state_q == FENCE_ACTIVE);
  end

  // ==========================================================================
  // State
  // ==========================================================================

  assign released = (state_q == FENCE_FENCED) && release_pending_q && pwr_ok_i && chain_loaded_i;

  always_comb begin
    state_d           = state_q;
    release_pending_d = release_pending_q;
    causes_d          = causes_q | cause_now;
    expired_d         = expired_q | expire_now;
    fenced_now_o      = 1'b0;

    unique case (state_q)
      FENCE_ACTIVE: begin
        if (cause_now != '0) begin
          state_d = FENCE_DRAINING;
        end
      end
      FENCE_DRAINING: begin
        if (drained_i) begin
          state_d      = FENCE_FENCED;
          fenced_now_o = 1'b1;
        end
      end
      FENCE_FENCED: begin
        if (host_release_i) begin
          release_pending_d = 1'b1;
        end
        if (released) begin
          state_d           = FENCE_ACTIVE;
          release_pending_d = 1'b0;
          causes_d          = '0;
          expired_d         = '0;
        end
      end
      default: state_d = FENCE_ACTIVE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= FENCE_ACTIVE;
      release_pending_q <= 1'b0;
      causes_q          <= '0;
      expired_q         <= '0;
    end else begin
      state_q           <= state_d;
      release_pending_q <= release_pending_d;
      causes_q          <= causes_d;
      expired_q         <= expired_d;
    end
  end

  assign state_o           = state_q;
  assign release_pending_o = release_pending_q;
  assign causes_o          = causes_q;
  assign expired_o         = expired_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT(FenceStateLegal_A, state_q inside {FENCE_ACTIVE, FENCE_DRAINING, FENCE_FENCED})
  `HW_ASSERT(FenceReleaseOnlyFenced_A, host_release_i |-> state_q == FENCE_FENCED)
  `HW_ASSERT(FencePendingOnlyFenced_A, release_pending_q |-> state_q == FENCE_FENCED)
  `HW_ASSERT(FenceActiveNoCauses_A, state_q == FENCE_ACTIVE |-> causes_q == '0 && expired_q == '0)
  `HW_ASSERT(FenceDrainingHasCause_A, state_q != FENCE_ACTIVE |-> causes_q != '0)
  `HW_ASSERT(FenceEnteredDrained_A, fenced_now_o |-> drained_i)
  `HW_ASSERT(FenceNoSkip_A, state_q == FENCE_ACTIVE |=> state_q != FENCE_FENCED)
  `HW_ASSERT(FenceExpiryDrains_A,
             state_q == FENCE_ACTIVE && expire_now != '0 |=> state_q == FENCE_DRAINING)
  `HW_ASSERT(FenceDrainedFenced_A,
             state_q == FENCE_DRAINING && drained_i |=> state_q == FENCE_FENCED)

endmodule
