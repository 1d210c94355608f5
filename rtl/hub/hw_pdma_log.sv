// ============================================================================
// hw_pdma_log.sv  Job events, result counts and miscompare log records
// ============================================================================

module hw_pdma_log
  import hw_pkg::*;
  import hw_pdma_pkg::*;
#(
    parameter int unsigned Clusters = 4
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // Job events from scheduler
    input  logic                                               event_valid_i,
    output logic                                               event_ready_o,
    input  job_event_t                                         event_i,
    // Decoded events per cluster
    output logic       [     Clusters-1:0]                     answer_o,
    output logic       [     Clusters-1:0]                     result_o,
    output logic       [     Clusters-1:0]                     fail_o,
    output logic       [     Clusters-1:0]                     compl_error_o,
    output logic       [     Clusters-1:0]                     end_o,
    output logic       [     Clusters-1:0]                     end_held_o,
    output status_e                                            end_status_o,
    output job_cause_e                                         end_cause_o,
    // Job of each cluster
    input  logic       [     Clusters-1:0]                     running_i,
    input  logic       [     Clusters-1:0][    BlockWidth-1:0] job_block_i,
    input  logic       [     Clusters-1:0][RingIndexWidth-1:0] job_index_i,
    // Log ring
    input  logic       [ LogBaseWidth-1:0]                     log_base_i,
    input  logic       [LogIndexWidth-1:0]                     log_size_i,
    input  logic       [LogIndexWidth-1:0]                     log_head_i,
    input  logic                                               log_reset_i,
    input  logic                                               clear_i,
    output logic       [LogIndexWidth-1:0]                     log_tail_o,
    output logic                                               log_full_o,
    output logic       [LogIndexWidth-1:0]                     log_dropped_o,
    // Records to write channel
    output logic                                               log_valid_o,
    input  logic                                               log_ready_i,
    output log_write_t                                         log_o,
    input  logic                                               log_done_i,
    input  logic       [ ClusterWidth-1:0]                     log_done_cluster_i,
    input  logic                                               log_done_error_i,
    output logic       [     Clusters-1:0]                     log_idle_o,
    output logic       [     Clusters-1:0]                     log_error_o
);

  `include "hw_assert.svh"

  localparam int unsigned QueueCountWidth = $clog2(LogQueueDepth + 1);
  localparam int unsigned ClusterIndexWidth = (Clusters > 1) ? $clog2(Clusters) : 1;

  logic run_q;
  logic event_valid_q;
  job_event_t event_q;
  logic [ClusterWidth-1:0] cluster;
  logic [ClusterIndexWidth-1:0] index;
  logic is_result;
  logic is_compl;
  logic is_end;
  logic known;
  scan_result_fields_t result;
  compl_fields_t compl;

  logic [LogIndexWidth-1:0] tail_q;
  logic [LogIndexWidth-1:0] tail_next;
  logic [LogIndexWidth-1:0] dropped_q;
  logic [SeqWidth-1:0] seq_q;
  logic room;
  logic failing;
  logic push;
  logic drop;
  logic queue_ready;
  log_write_t record;
  logic [QueueCountWidth-1:0] queue_count;
  logic [Clusters-1:0][LogPendingWidth-1:0] pending_q;

  // ==========================================================================
  // Event register
  // ==========================================================================

  // Events are registered and decoded in the next cycle. Nothing holds the
  // register, so one event is taken every cycle.
  assign event_ready_o = run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q         <= 1'b0;
      event_valid_q <= 1'b0;
      event_q       <= '0;
    end else begin
      run_q         <= 1'b1;
      event_valid_q <= event_valid_i && event_ready_o;
      if (event_valid_i && event_ready_o) begin
        event_q <= event_i;
      end
    end
  end

  assign cluster = event_q.cluster;
  assign index = ClusterIndexWidth'(cluster);
  assign known = event_valid_q && (32'(cluster) < Clusters);
  assign is_end = known && (event_q.kind == JOB_EVENT_END);
  assign is_result = known && (event_q.kind == JOB_EVENT_ANSWER) &&
                     (event_q.mtype == MSG_SCAN_RESULT) && running_i[index];
  assign is_compl  = known && (event_q.kind == JOB_EVENT_ANSWER) &&
                     (event_q.mtype == MSG_COMPL) && running_i[index];
  assign result = scan_result_fields_t'(event_q.fields);
  assign compl = compl_fields_t'(event_q.fields);
  assign failing = is_result && result.fail;

  always_comb begin
    answer_o             = '0;
    result_o             = '0;
    fail_o               = '0;
    compl_error_o        = '0;
    end_o                = '0;
    answer_o[index]      = is_result || is_compl;
    result_o[index]      = is_result;
    fail_o[index]        = failing;
    compl_error_o[index] = is_compl && (compl.status == STATUS_ERROR);
    end_o[index]         = is_end;
  end

  // End withdraws job offer
  always_comb begin
    end_held_o = '0;
    end_held_o[index] = is_end;
  end

  assign end_status_o = event_q.status;
  assign end_cause_o  = event_q.cause;

  // ==========================================================================
  // Log ring
  // ==========================================================================

  // A record that would make the tail equal to the head is dropped, and so is
  // one that finds the queue full, because intake never waits for the write
  // channel. Either takes its sequence number.
  assign tail_next    = ({1'b0, tail_q} + 1'b1 == {1'b0, log_size_i}) ? '0 : tail_q + 1'b1;
  assign room         = (log_size_i >= LogIndexWidth'(2)) && (tail_next != log_head_i);
  assign push         = failing && room && queue_ready;
  assign drop         = failing && !push;
  assign log_tail_o   = tail_q;
  assign log_full_o   = !room;

  always_comb begin
    record                   = '0;
    record.cluster           = cluster;
    record.addr              = {log_base_i + LogBaseWidth'(tail_q), LogLsb'(0)};
    record.record.cluster    = cluster;
    record.record.index      = job_index_i[index];
    record.record.pattern    = result.pattern;
    record.record.fail_bits  = result.fail_bits;
    record.record.addr       = {job_block_i[index], BlockLsb'(0)};
    record.record.seq_number = seq_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q    <= '0;
      dropped_q <= '0;
      seq_q     <= '0;
    end else begin
      if (log_reset_i) begin
        tail_q <= '0;
      end else if (push) begin
        tail_q <= tail_next;
      end
      if (failing) begin
        seq_q <= seq_q + 1'b1;
      end
      if (clear_i) begin
        dropped_q <= '0;
      end else if (drop && (dropped_q != '1)) begin
        dropped_q <= dropped_q + 1'b1;
      end
    end
  end

  assign log_dropped_o = dropped_q;

  hw_fifo #(
      .Width($bits(log_write_t)),
      .Depth(LogQueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (queue_ready),
      .in_data_i  (record),
      .out_valid_o(log_valid_o),
      .out_ready_i(log_ready_i),
      .out_data_o (log_o),
      .count_o    (queue_count)
  );

  // ==========================================================================
  // Records of each job not yet answered
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int unsigned c = 0; c < Clusters; c++) begin
        pending_q[c] <= pending_q[c] +
                        LogPendingWidth'(push && (cluster == ClusterWidth'(c))) -
                        LogPendingWidth'(log_done_i && (log_done_cluster_i == ClusterWidth'(c)));
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < Clusters; c++) begin
      log_idle_o[c]  = (pending_q[c] == '0);
      log_error_o[c] = log_done_i && log_done_error_i && (log_done_cluster_i == ClusterWidth'(c));
    end
  end

  logic unused_event;
  assign unused_event = ^{event_q.tag, compl.zero, compl.unit, compl.info, result.credit,
                          result.zero, queue_count};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT_HANDSHAKE(LogEventHandshake_A, event_valid_i, event_ready_o, event_i)
  `HW_ASSERT(LogEventCluster_A, event_valid_q |-> 32'(cluster) < Clusters)
  `HW_ASSERT(LogAnswerOfRunningJob_A,
             event_valid_q && (event_q.kind == JOB_EVENT_ANSWER) |-> running_i[index])
  `HW_ASSERT(LogPushRoom_A, push |-> queue_ready)
  `HW_ASSERT(LogDoneWasPending_A,
             log_done_i |-> pending_q[ClusterIndexWidth'(log_done_cluster_i)] != '0)
  `HW_ASSERT(LogTailInRing_A, (tail_q == '0) || (tail_q < log_size_i))
  `HW_ASSERT(LogOneEvent_A, $onehot0(answer_o | end_o))
  `HW_ASSERT(LogNumberPerResult_A, failing |=> seq_q == $past(seq_q) + 1'b1)
  `HW_ASSERT(LogNumberKept_A, !failing |=> seq_q == $past(seq_q))
  `HW_ASSERT(LogQueuedNumbered_A, push |-> record.record.seq_number == seq_q)
  `HW_ASSERT(LogDropCounted_A, drop && !clear_i && (dropped_q != '1) |=> !$stable(dropped_q))

endmodule
