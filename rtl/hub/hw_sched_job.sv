// ============================================================================
// hw_sched_job.sv  Job states, admission under the power budget, job ends
// ============================================================================

module hw_sched_job
  import hw_pkg::*;
  import hw_sched_pkg::*;
#(
    parameter int unsigned Clusters = 4
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic        [JobCostWidth-1:0]                   budget_i,
    // Jobs offered by DMA
    input  logic        [    Clusters-1:0]                   job_valid_i,
    input  logic        [    Clusters-1:0][JobCostWidth-1:0] job_cost_i,
    output logic        [    Clusters-1:0]                   job_admit_o,
    input  logic        [    Clusters-1:0]                   job_stop_i,
    // Packet takes
    input  logic        [    Clusters-1:0]                   take_i,
    input  logic                                             take_last_i,
    // Cluster state
    input  logic        [    Clusters-1:0]                   active_i,
    input  logic        [    Clusters-1:0]                   fenced_now_i,
    input  logic        [    Clusters-1:0]                   job_open_i,
    output job_state_e  [    Clusters-1:0]                   state_o,
    // End events to queue
    output logic                                             end_valid_o,
    input  logic                                             end_ready_i,
    output job_event_t                                       end_event_o,
    input  logic        [    Clusters-1:0]                   end_taken_i,
    output job_status_t                                      status_o
);

  `include "hw_assert.svh"

  localparam int unsigned ClusterIndexWidth = (Clusters > 1) ? $clog2(Clusters) : 1;

  // Job of each cluster
  job_state_e [Clusters-1:0] state_q, state_d;
  logic [Clusters-1:0][JobCostWidth-1:0] cost_q;
  logic [Clusters-1:0] end_wait_q, end_wait_d;
  logic [Clusters-1:0] arrive;
  logic [Clusters-1:0] enter_ready;
  logic [Clusters-1:0] ready;
  logic [Clusters-1:0] admitted;
  logic [Clusters-1:0] over_budget;
  logic [Clusters-1:0] end_now;
  logic [Clusters-1:0] release_now;
  status_e [Clusters-1:0] end_status;
  job_cause_e [Clusters-1:0] end_cause;

  // Admission choice
  logic [Clusters-1:0] candidate;
  logic [Clusters-1:0] next_candidate;
  logic [Clusters-1:0] oldest;
  logic [JobCostWidth-1:0] oldest_cost;
  logic [Clusters-1:0] oldest_q;
  logic [JobCostWidth-1:0] oldest_cost_q;
  logic [Clusters-1:0] pick;
  logic [JobCostSumWidth:0] admit_sum;
  logic admit;
  logic [Clusters-1:0] admit_vec;
  logic [Clusters-1:0] admit_q;
  logic [JobCostSumWidth-1:0] sum_q;
  logic [JobCostSumWidth-1:0] release_sum;

  // End events
  logic [Clusters-1:0] end_pending_q, end_pending_d;
  status_e [Clusters-1:0] pending_status_q;
  job_cause_e [Clusters-1:0] pending_cause_q;
  logic [Clusters-1:0] end_pick;
  logic [ClusterIndexWidth-1:0] end_index;

  // ==========================================================================
  // Arrival and ends
  // ==========================================================================

  // A new job of a cluster is seen only once the DMA has taken the end event of
  // its last job.
  assign arrive = job_valid_i & ~end_wait_q;

  always_comb begin
    for (int unsigned c = 0; c < Clusters; c++) begin
      ready[c] = (state_q[c] == JOB_READY);
      admitted[c] = (state_q[c] == JOB_ADMITTED) || (state_q[c] == JOB_ENDING);
      over_budget[c] = (arrive[c] && (state_q[c] == JOB_NONE) && (job_cost_i[c] > budget_i)) ||
                       (ready[c] && (cost_q[c] > budget_i));
      end_status[c] = STATUS_OK;
      end_cause[c] = JOB_CAUSE_NONE;
      end_now[c] = 1'b0;
      release_now[c] = 1'b0;
      enter_ready[c] = 1'b0;

      unique case (state_q[c])
        JOB_NONE: begin
          if (arrive[c] && !active_i[c]) begin
            end_now[c]    = 1'b1;
            end_status[c] = STATUS_FENCED;
          end else if (arrive[c] && over_budget[c]) begin
            end_now[c]    = 1'b1;
            end_status[c] = STATUS_ERROR;
            end_cause[c]  = JOB_CAUSE_OVER_BUDGET;
          end else begin
            enter_ready[c] = arrive[c];
          end
        end
        JOB_READY: begin
          if (!active_i[c]) begin
            end_now[c]    = 1'b1;
            end_status[c] = STATUS_FENCED;
          end else if (over_budget[c]) begin
            end_now[c]    = 1'b1;
            end_status[c] = STATUS_ERROR;
            end_cause[c]  = JOB_CAUSE_OVER_BUDGET;
          end
        end
        JOB_ADMITTED, JOB_ENDING: begin
          // DMA decides OK or FAIL
          if (fenced_now_i[c]) begin
            end_now[c]     = 1'b1;
            release_now[c] = 1'b1;
            end_status[c]  = STATUS_FENCED;
          end else if ((state_q[c] == JOB_ENDING) && active_i[c] && !job_open_i[c]) begin
            end_now[c]     = 1'b1;
            release_now[c] = 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Admission
  // ==========================================================================

  // Ending jobs block nothing
  assign candidate = ready & active_i & ~over_budget;

  // The oldest candidate is found a cycle ahead of its budget check, leaving
  // out the job admitted in this cycle. Jobs that become ready later are
  // younger, so the registered choice stays the oldest while it remains a
  // candidate.
  assign next_candidate = candidate & ~admit_vec;

  hw_sched_age #(
      .Num(Clusters)
  ) u_ready_age (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .member_i   (ready),
      .enter_i    (enter_ready),
      .candidate_i(next_candidate),
      .oldest_o   (oldest)
  );

  always_comb begin
    oldest_cost = '0;
    for (int unsigned c = 0; c < Clusters; c++) begin
      oldest_cost = oldest_cost | (oldest[c] ? cost_q[c] : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_q      <= '0;
      oldest_cost_q <= '0;
    end else begin
      oldest_q      <= oldest;
      oldest_cost_q <= oldest_cost;
    end
  end

  assign pick      = oldest_q & candidate;
  assign admit_sum = (JobCostSumWidth + 1)'(sum_q) + (JobCostSumWidth + 1)'(oldest_cost_q);
  assign admit     = (pick != '0) && (admit_sum <= (JobCostSumWidth + 1)'(budget_i));
  assign admit_vec = admit ? pick : '0;

  // ==========================================================================
  // State
  // ==========================================================================

  always_comb begin
    state_d = state_q;
    end_wait_d = (end_wait_q & ~end_taken_i) | end_now;
    for (int unsigned c = 0; c < Clusters; c++) begin
      unique case (state_q[c])
        JOB_NONE: begin
          if (enter_ready[c]) begin
            state_d[c] = JOB_READY;
          end
        end
        JOB_READY: begin
          if (admit_vec[c]) begin
            state_d[c] = JOB_ADMITTED;
          end
        end
        JOB_ADMITTED: begin
          if ((take_i[c] && take_last_i) || job_stop_i[c]) begin
            state_d[c] = JOB_ENDING;
          end
        end
        default: ;
      endcase
      if (end_now[c]) begin
        state_d[c] = JOB_NONE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= '{default: JOB_NONE};
      end_wait_q <= '0;
      admit_q    <= '0;
    end else begin
      state_q    <= state_d;
      end_wait_q <= end_wait_d;
      admit_q    <= admit_vec;
    end
  end

  // Cost kept from ready
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cost_q <= '0;
    end else begin
      for (int unsigned c = 0; c < Clusters; c++) begin
        if (enter_ready[c]) begin
          cost_q[c] <= job_cost_i[c];
        end
      end
    end
  end

  assign job_admit_o = admit_q;
  assign state_o     = state_q;

  // ==========================================================================
  // Admitted cost
  // ==========================================================================

  always_comb begin
    release_sum = '0;
    for (int unsigned c = 0; c < Clusters; c++) begin
      release_sum = release_sum + (release_now[c] ? JobCostSumWidth'(cost_q[c]) : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
    end else begin
      sum_q <= sum_q + (admit ? JobCostSumWidth'(oldest_cost_q) : '0) - release_sum;
    end
  end

  // ==========================================================================
  // End events
  // ==========================================================================

  // Ends are queued one a cycle in the order the jobs ended, and ends of one
  // cycle by cluster index. A cluster has at most one end waiting because its
  // next job is not seen before the DMA has taken the end event.
  hw_sched_age #(
      .Num(Clusters)
  ) u_end_age (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .member_i   (end_pending_q),
      .enter_i    (end_now),
      .candidate_i(end_pending_q),
      .oldest_o   (end_pick)
  );

  always_comb begin
    end_index = '0;
    for (int unsigned c = 0; c < Clusters; c++) begin
      if (end_pick[c]) begin
        end_index = ClusterIndexWidth'(c);
      end
    end
  end

  assign end_valid_o = (end_pending_q != '0);

  always_comb begin
    end_event_o         = '0;
    end_event_o.kind    = JOB_EVENT_END;
    end_event_o.cluster = ClusterWidth'(end_index);
    end_event_o.mtype   = MSG_NONE;
    end_event_o.status  = pending_status_q[end_index];
    end_event_o.cause   = pending_cause_q[end_index];
  end

  assign end_pending_d = (end_pending_q & ~(end_ready_i ? end_pick : '0)) | end_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_pending_q    <= '0;
      pending_status_q <= '{default: STATUS_OK};
      pending_cause_q  <= '{default: JOB_CAUSE_NONE};
    end else begin
      end_pending_q <= end_pending_d;
      for (int unsigned c = 0; c < Clusters; c++) begin
        if (end_now[c]) begin
          pending_status_q[c] <= end_status[c];
          pending_cause_q[c]  <= end_cause[c];
        end
      end
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================

  always_comb begin
    status_o = '0;
    status_o.sum = sum_q;
    for (int unsigned c = 0; c < Clusters; c++) begin
      status_o.ready    = status_o.ready + JobCountWidth'(ready[c]);
      status_o.admitted = status_o.admitted + JobCountWidth'(admitted[c]);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [JobCostSumWidth-1:0] limit;
  assign limit = JobCostSumWidth'(budget_i);

  // Reference sum for the assertions below, left out of the netlist. Its inputs
  // are passed as arguments so that they are sampled.
  function automatic logic [JobCostSumWidth-1:0] cost_of(
      logic [Clusters-1:0] set, logic [Clusters-1:0][JobCostWidth-1:0] cost);
    logic [JobCostSumWidth-1:0] total;
    total = '0;
    for (int unsigned c = 0; c < Clusters; c++) begin
      if (set[c]) begin
        total = total + JobCostSumWidth'(cost[c]);
      end
    end
    return total;
  endfunction

  `HW_ASSERT(JobAdmitWithinBudget_A, admit |-> admit_sum <= (JobCostSumWidth + 1)'(budget_i))
  `HW_ASSERT(JobSumMatchesAdmitted_A, sum_q == cost_of(admitted, cost_q))
  `HW_ASSERT(JobSumInBudget_A, sum_q <= limit |=> sum_q <= limit || budget_i < $past(budget_i))
  `HW_ASSERT(JobSumOverBudgetFalls_A, sum_q > limit |=> sum_q <= $past(sum_q))
  `HW_ASSERT(JobOneAdmit_A, $onehot0(admit_vec))
  `HW_ASSERT(JobPickCost_A, pick != '0 |-> JobCostSumWidth'(oldest_cost_q) == cost_of(pick, cost_q))
  `HW_ASSERT(JobAdmitOnlyReady_A, (admit_vec & ~ready) == '0)
  `HW_ASSERT(JobAdmitOnlyActive_A, (admit_vec & ~active_i) == '0)
  `HW_ASSERT(JobTakeOnlyAdmitted_A, (take_i & ~admitted) == '0)
  `HW_ASSERT(JobOneTake_A, $onehot0(take_i))
  `HW_ASSERT(JobEndWaitNoJob_A, (end_wait_q & ready) == '0)
  `HW_ASSERT(JobEndPendingWaits_A, (end_pending_q & ~end_wait_q) == '0)

  for (genvar c = 0; c < Clusters; c++) begin : gen_assert
    `HW_ASSERT(JobCostStable_A,
               state_q[c] == JOB_READY && !admit_vec[c] && !end_now[c] |->
                                job_valid_i[c] && job_cost_i[c] == cost_q[c])
    `HW_ASSERT(JobStopOnlyRunning_A, job_stop_i[c] |-> state_q[c] != JOB_READY)
  end

endmodule
