// ============================================================================
// hw_pdma_log_fv.sv  DMA log records from free job events
// ============================================================================

module hw_pdma_log_fv
  import hw_pkg::*;
  import hw_pdma_pkg::*;
#(
    localparam int unsigned Clusters = 2
) (
    input logic                                               clk_i,
    input logic                                               rst_ni,
    input logic                                               event_valid_i,
    input job_event_t                                         event_i,
    input logic       [     Clusters-1:0]                     running_i,
    input logic       [     Clusters-1:0][    BlockWidth-1:0] job_block_i,
    input logic       [     Clusters-1:0][RingIndexWidth-1:0] job_index_i,
    input logic       [ LogBaseWidth-1:0]                     log_base_i,
    input logic       [LogIndexWidth-1:0]                     log_size_i,
    input logic       [LogIndexWidth-1:0]                     log_head_i,
    input logic                                               log_reset_i,
    input logic                                               clear_i,
    input logic                                               log_ready_i,
    input logic                                               log_done_i,
    input logic       [ ClusterWidth-1:0]                     log_done_cluster_i,
    input logic                                               log_done_error_i
);

  `include "hw_assert.svh"

  logic event_ready;
  logic [Clusters-1:0] answer;
  logic [Clusters-1:0] result;
  logic [Clusters-1:0] fail;
  logic [Clusters-1:0] compl_error;
  logic [Clusters-1:0] end_taken;
  logic [Clusters-1:0] end_held;
  status_e end_status;
  job_cause_e end_cause;
  logic [LogIndexWidth-1:0] log_tail;
  logic log_full;
  logic [LogIndexWidth-1:0] log_dropped;
  logic log_valid;
  log_write_t log_record;
  logic [Clusters-1:0] log_idle;
  logic [Clusters-1:0] log_error;

  hw_pdma_log #(
      .Clusters(Clusters)
  ) u_log (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .event_valid_i     (event_valid_i),
      .event_ready_o     (event_ready),
      .event_i           (event_i),
      .answer_o          (answer),
      .result_o          (result),
      .fail_o            (fail),
      .compl_error_o     (compl_error),
      .end_o             (end_taken),
      .end_held_o        (end_held),
      .end_status_o      (end_status),
      .end_cause_o       (end_cause),
      .running_i         (running_i),
      .job_block_i       (job_block_i),
      .job_index_i       (job_index_i),
      .log_base_i        (log_base_i),
      .log_size_i        (log_size_i),
      .log_head_i        (log_head_i),
      .log_reset_i       (log_reset_i),
      .clear_i           (clear_i),
      .log_tail_o        (log_tail),
      .log_full_o        (log_full),
      .log_dropped_o     (log_dropped),
      .log_valid_o       (log_valid),
      .log_ready_i       (log_ready_i),
      .log_o             (log_record),
      .log_done_i        (log_done_i),
      .log_done_cluster_i(log_done_cluster_i),
      .log_done_error_i  (log_done_error_i),
      .log_idle_o        (log_idle),
      .log_error_o       (log_error)
  );

  logic unused_outputs;
  assign unused_outputs = ^{event_ready, answer, result, compl_error, end_taken, end_held,
                            end_status, end_cause, log_tail, log_full, log_idle, log_error};

`ifdef FORMAL
  `include "hw_fv_reset.svh"

  // ==========================================================================
  // Expected sequence numbers
  // ==========================================================================

  // Every failing result takes the next number, and the numbers of the
  // queued records are kept here in a queue of their own
  localparam int unsigned Depth = LogQueueDepth;
  localparam int unsigned PtrWidth = $clog2(Depth);

  logic f_failing;
  logic f_queued;
  logic f_out;
  logic [SeqWidth-1:0] f_seq_q;
  logic [SeqWidth-1:0] f_expect_q[Depth];
  logic [PtrWidth-1:0] f_rd_q;
  logic [PtrWidth-1:0] f_wr_q;
  logic [PtrWidth:0] f_count_q;
  logic [SeqWidth-1:0] f_expect;
  logic f_dropped_q;
  logic f_cleared_q;
  logic [LogIndexWidth-1:0] f_drops_q;

  assign f_failing = |fail;
  assign f_queued  = f_failing && u_log.push;
  assign f_out     = log_valid && log_ready_i;

  always_comb begin
    f_expect = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (PtrWidth'(i) == f_rd_q) begin
        f_expect = f_expect_q[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      f_seq_q     <= '0;
      f_rd_q      <= '0;
      f_wr_q      <= '0;
      f_count_q   <= '0;
      f_dropped_q <= 1'b0;
      f_cleared_q <= 1'b0;
      f_drops_q   <= '0;
    end else begin
      if (f_failing) begin
        f_seq_q <= f_seq_q + 1'b1;
      end
      if (f_queued) begin
        f_expect_q[f_wr_q] <= f_seq_q;
        f_wr_q <= f_wr_q + 1'b1;
      end
      if (f_out) begin
        f_rd_q <= f_rd_q + 1'b1;
      end
      f_count_q   <= f_count_q + (PtrWidth + 1)'(f_queued) - (PtrWidth + 1)'(f_out);
      f_dropped_q <= f_failing && !f_queued;
      f_cleared_q <= clear_i;
      f_drops_q   <= log_dropped;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Records leave in the order of their numbers, each once, and a number
  // not queued is counted as a drop
  LogRecordInOrder_P :
  assert property (@(posedge clk_i) f_first || !f_out
      || (f_count_q != '0 && log_record.record.seq_number == f_expect));
  LogNumbered_P :
  assert property (@(posedge clk_i) f_first || u_log.seq_q == f_seq_q);
  LogDropCounted_P :
  assert property (@(posedge clk_i) f_first || !f_dropped_q || f_cleared_q
      || f_drops_q == '1 || log_dropped == f_drops_q + 1'b1);

  // The record queue holds what is queued here
  LogQueueMatches_L :
  assert property (@(posedge clk_i) f_first || (u_log.u_queue.count_q == 4'(f_count_q)
      && u_log.u_queue.rd_ptr_q == f_rd_q && u_log.u_queue.wr_ptr_q == f_wr_q
      && f_count_q <= (PtrWidth + 1)'(Depth) && f_wr_q == f_rd_q + PtrWidth'(f_count_q)));

  // Every live entry of the record queue holds the number kept here
  logic [Depth-1:0] f_entry_ok;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      log_write_t entry;
      entry = u_log.u_queue.mem_q[i];
      f_entry_ok[i] = (PtrWidth'(PtrWidth'(i) - f_rd_q) >= PtrWidth'(f_count_q))
          && (f_count_q != (PtrWidth + 1)'(Depth))
          || (entry.record.seq_number == f_expect_q[i]);
    end
  end

  LogEntriesMatch_L :
  assert property (@(posedge clk_i) f_first || f_entry_ok == '1);
`endif

endmodule
