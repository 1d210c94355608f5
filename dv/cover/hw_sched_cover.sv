// ============================================================================
// hw_sched_cover.sv  Scheduler cover points on each cluster's fence
// ============================================================================

module hw_sched_cover
  import hw_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         pwr_ok_i,
    input logic         host_fence_i,
    input job_state_e   job_state_i,
    input fence_state_e fence_state_o
);

  fence_state_e fence_state_q;
  logic pwr_ok_q;
  logic fence_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_state_q <= FENCE_ACTIVE;
      pwr_ok_q      <= 1'b0;
    end else begin
      fence_state_q <= fence_state_o;
      pwr_ok_q      <= pwr_ok_i;
    end
  end

  assign fence_start = (fence_state_q == FENCE_ACTIVE) && (fence_state_o == FENCE_DRAINING);

  // A fence starts in every state of the cluster's job
  SchedFenceNoJob_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fence_start && (job_state_i == JOB_NONE));

  SchedFenceJobReady_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fence_start && (job_state_i == JOB_READY));

  SchedFenceJobAdmitted_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      fence_start && (job_state_i == JOB_ADMITTED));

  SchedFenceJobEnding_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fence_start && (job_state_i == JOB_ENDING));

  // Power falls in every state of the fence
  SchedPowerFallActive_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pwr_ok_q && !pwr_ok_i && (fence_state_o == FENCE_ACTIVE));

  SchedPowerFallDraining_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pwr_ok_q && !pwr_ok_i && (fence_state_o == FENCE_DRAINING));

  SchedPowerFallFenced_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pwr_ok_q && !pwr_ok_i && (fence_state_o == FENCE_FENCED));

  // Host fence of a cluster that is running
  SchedHostFence_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      host_fence_i && (fence_state_o == FENCE_ACTIVE));

endmodule

bind hw_sched_cluster hw_sched_cover u_sched_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .pwr_ok_i     (pwr_ok_i),
    .host_fence_i (host_fence_i),
    .job_state_i  (job_state_i),
    .fence_state_o(fence_state_o)
);
