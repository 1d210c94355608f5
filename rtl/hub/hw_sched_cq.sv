// ============================================================================
// hw_sched_cq.sv  Completion queue and reservation count
// ============================================================================

module hw_sched_cq
  import hw_pkg::*;
  import hw_reg_pkg::*;
  import hw_sched_pkg::*;
#(
    parameter int unsigned Clusters = 4
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Inbound message
    input  rx_msg_t                          msg_i,
    input  logic                             matched_i,
    // Job answers to job queue
    input  logic                             job_answer_i,
    input  logic          [ReleaseWidth-1:0] release_i,
    // Packet chosen this cycle
    input  logic          [   NeedWidth-1:0] reserve_i,
    input  logic                             pop_i,
    output cq_entry_t                        head_o,
    output logic          [CqCountWidth-1:0] count_o,
    output logic          [CqCountWidth-1:0] free_o,
    output sched_status_t                    status_o,
    // Report credits to LRCs
    output logic          [    Clusters-1:0] report_credit_o
);

  `include "hw_assert.svh"

  localparam int unsigned SumWidth = CqCountWidth + 1;
  localparam int unsigned QueueDepth = CqDepth + Clusters;

  typedef struct packed {
    logic      report;
    cq_entry_t entry;
  } cq_slot_t;

  logic answer;
  logic report;
  logic push;
  logic push_ready;
  logic pop;
  logic head_valid;
  cq_slot_t push_slot;
  cq_slot_t head_slot;
  logic [CqCountWidth-1:0] count;
  logic [CqCountWidth-1:0] answers;
  logic [CqCountWidth-1:0] reports_q;
  logic [Clusters-1:0] report_busy_q;
  logic [Clusters-1:0] report_credit_q;
  logic report_push;
  logic report_pop;
  logic source_busy;
  logic head_busy;
  logic [ReleaseWidth-1:0] release_q;
  logic [SumWidth-1:0] reserved_sum;
  logic [SumWidth-1:0] count_sum;
  logic [SumWidth-1:0] free_sum;
  logic [CqCountWidth-1:0] reserved_q;
  logic [CqCountWidth-1:0] free_q;
  logic [ErrorCountWidth-1:0] unmatched_q;
  logic [ErrorCountWidth-1:0] dropped_q;

  // ==========================================================================
  // Queue
  // ==========================================================================

  // A report whose cluster's entry is in use breaks the protocol and is treated
  // like any other message without a reservation.
  assign answer = msg_i.valid && (msg_i.kind != KIND_CREDIT) && (msg_i.kind != KIND_HEARTBEAT) &&
                  !job_answer_i;
  always_comb begin
    source_busy = 1'b0;
    head_busy   = 1'b0;
    for (int unsigned c = 0; c < Clusters; c++) begin
      if (msg_i.entry.cluster == ClusterWidth'(c)) begin
        source_busy = report_busy_q[c];
      end
      if (head_slot.entry.cluster == ClusterWidth'(c)) begin
        head_busy = report_busy_q[c];
      end
    end
  end

  assign report = answer && (msg_i.kind == KIND_REPORT) && msg_i.from_cluster && !source_busy;

  // An answer without a reservation is queued only while more entries are free
  // than one packet can reserve, so that a packet chosen in the same cycle
  // still finds its room.
  assign push = answer && push_ready &&
                (matched_i || report || (free_q > CqCountWidth'(MaxAnswers)));
  assign pop = pop_i && head_valid;

  assign push_slot.report = report;
  assign push_slot.entry = msg_i.entry;

  hw_fifo #(
      .Width     ($bits(cq_slot_t)),
      .Depth     (QueueDepth),
      .CountWidth(CqCountWidth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (push_ready),
      .in_data_i  (push_slot),
      .out_valid_o(head_valid),
      .out_ready_i(pop_i),
      .out_data_o (head_slot),
      .count_o    (count)
  );

  assign head_o      = head_slot.entry;
  assign count_o     = count;

  // ==========================================================================
  // Report entries and credits
  // ==========================================================================

  // The credit goes back when a host removes the report, so the LRC has at most
  // one report in the queue.
  assign report_push = push && report;
  assign report_pop  = pop && head_slot.report;
  assign answers     = count - reports_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reports_q       <= '0;
      report_busy_q   <= '0;
      report_credit_q <= '0;
    end else begin
      reports_q       <= reports_q + CqCountWidth'(report_push) - CqCountWidth'(report_pop);
      report_credit_q <= '0;
      for (int unsigned c = 0; c < Clusters; c++) begin
        if (report_pop && (head_slot.entry.cluster == ClusterWidth'(c))) begin
          report_busy_q[c]   <= 1'b0;
          report_credit_q[c] <= 1'b1;
        end
        if (report_push && (msg_i.entry.cluster == ClusterWidth'(c))) begin
          report_busy_q[c] <= 1'b1;
        end
      end
    end
  end

  assign report_credit_o = report_credit_q;

  // ==========================================================================
  // Reservations
  // ==========================================================================

  // A matched answer moves one entry from reserved to queued in the same cycle.
  // Remainders given back by final answers and credits are applied one cycle
  // late, which only makes the free count smaller for that cycle.
  assign reserved_sum = SumWidth'(reserved_q) + SumWidth'(reserve_i) -
                        SumWidth'(matched_i && answer) - SumWidth'(release_q);
  assign count_sum = SumWidth'(answers) + SumWidth'(push && !report) -
                     SumWidth'(pop && !head_slot.report);
  assign free_sum = SumWidth'(CqDepth) - count_sum - reserved_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q  <= '0;
      reserved_q <= '0;
      free_q     <= CqCountWidth'(CqDepth);
    end else begin
      release_q  <= release_i;
      reserved_q <= reserved_sum[CqCountWidth-1:0];
      free_q     <= free_sum[CqCountWidth-1:0];
    end
  end

  assign free_o = free_q;

  // Top bit set on overbooking
  logic unused_free;
  assign unused_free = free_sum[SumWidth-1] ^ ^{msg_i.from_cluster, msg_i.unit, msg_i.final_answer};

  // ==========================================================================
  // Error counts
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unmatched_q <= '0;
      dropped_q   <= '0;
    end else begin
      if (answer && !matched_i && !report && (unmatched_q != '1)) begin
        unmatched_q <= unmatched_q + 1'b1;
      end
      if (answer && !push && (dropped_q != '1)) begin
        dropped_q <= dropped_q + 1'b1;
      end
    end
  end

  always_comb begin
    status_o           = '0;
    status_o.reserved  = reserved_q;
    status_o.unmatched = unmatched_q;
    status_o.dropped   = dropped_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT(CqReservedBound_A, reserved_sum <= SumWidth'(CqDepth))
  `HW_ASSERT(CqNoOverbook_A, count_sum + reserved_sum <= SumWidth'(CqDepth))
  `HW_ASSERT(CqFreeTracks_A, free_q == CqCountWidth'(CqDepth) - answers - reserved_q)
  `HW_ASSERT(CqMatchedHasRoom_A, answer && matched_i |-> push_ready)
  `HW_ASSERT(CqReserveFits_A, CqCountWidth'(reserve_i) <= free_q)
  `HW_ASSERT(CqOnlyAnswersMatch_A, matched_i |-> answer)
  `HW_ASSERT(CqJobAnswerNotHere_A, !(matched_i && job_answer_i))
  `HW_ASSERT(CqDepthFits_A, QueueDepth < (1 << CqCountWidth))
  `HW_ASSERT(CqReportHasRoom_A, report |-> push_ready)
  `HW_ASSERT(CqReportNotMatched_A, !(report && matched_i))
  `HW_ASSERT(CqReportCredited_A,
             answer && (msg_i.kind == KIND_REPORT) && msg_i.from_cluster |-> !source_busy)
  `HW_ASSERT(CqCreditNotBusy_A, (report_credit_q & report_busy_q) == '0)
  `HW_ASSERT(CqReportsTrackBusy_A, reports_q == CqCountWidth'($countones(report_busy_q)))
  `HW_ASSERT(CqReportPopBusy_A, report_pop |-> head_busy)
  `HW_ASSERT(CqCreditAfterPop_A, report_credit_o != '0 |-> $past(report_pop))
  `HW_ASSERT(CqOneCredit_A, $onehot0(report_credit_o))

endmodule
