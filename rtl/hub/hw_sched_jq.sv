// ============================================================================
// hw_sched_jq.sv  Job event queue and its answer reservations
// ============================================================================

module hw_sched_jq
  import hw_pkg::*;
  import hw_sched_pkg::*;
#(
    parameter int unsigned Clusters = 4,
    parameter int unsigned Depth    = Clusters * (ClusterAnswerEntries + 1)
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Answer for a job packet
    input  rx_msg_t                                     msg_i,
    input  logic       [Clusters-1:0]                   matched_i,
    input  logic       [Clusters-1:0][ReleaseWidth-1:0] release_i,
    // Job packet taken
    input  logic       [Clusters-1:0][   NeedWidth-1:0] reserve_i,
    // End event
    input  logic                                        end_valid_i,
    output logic                                        end_ready_o,
    input  job_event_t                                  end_event_i,
    // DMA side
    output logic                                        event_valid_o,
    input  logic                                        event_ready_i,
    output job_event_t                                  event_o,
    output logic       [Clusters-1:0]                   end_taken_o,
    output logic       [Clusters-1:0][JqCountWidth-1:0] free_o
);

  `include "hw_assert.svh"

  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned SumWidth = JqCountWidth + 1;
  localparam int unsigned TotalWidth = $clog2(Clusters * ClusterAnswerEntries + 1);

  // Queue storage
  jq_entry_t mem_q[Depth];
  logic [PtrWidth-1:0] rd_ptr_q;
  logic [PtrWidth-1:0] wr_ptr_q;
  logic [PtrWidth-1:0] end_ptr;
  logic [CountWidth-1:0] count_q;
  logic answer_push;
  logic end_push;
  logic pop;
  jq_entry_t answer_entry;
  jq_entry_t end_entry;
  jq_entry_t head;
  jq_end_fields_t end_fields;
  jq_end_fields_t head_end_fields;

  // Reservation counts by cluster
  logic [Clusters-1:0][JqCountWidth-1:0] answers_q;
  logic [Clusters-1:0][JqCountWidth-1:0] release_q;
  logic [Clusters-1:0][JqCountWidth-1:0] reserved_q;
  logic [Clusters-1:0][JqCountWidth-1:0] free_q;
  logic [Clusters-1:0][SumWidth-1:0] reserved_sum;
  logic [Clusters-1:0][SumWidth-1:0] answers_sum;
  logic [Clusters-1:0][SumWidth-1:0] free_sum;
  logic [Clusters-1:0] pop_answer;
  logic [Clusters-1:0] free_carry;

  // ==========================================================================
  // Queue
  // ==========================================================================

  function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Every matched answer has an entry reserved, and each cluster has one end
  // entry of its own, so neither push ever waits.
  assign answer_push = msg_i.valid && (matched_i != '0);
  assign end_ready_o = 1'b1;
  assign end_push    = end_valid_i;
  assign pop         = event_valid_o && event_ready_i;

  // Answer before end event
  assign end_ptr     = answer_push ? next_ptr(wr_ptr_q) : wr_ptr_q;

  always_comb begin
    answer_entry         = '0;
    answer_entry.kind    = JOB_EVENT_ANSWER;
    answer_entry.cluster = msg_i.entry.cluster;
    answer_entry.mtype   = msg_i.entry.mtype;
    answer_entry.tag     = msg_i.entry.tag;
    answer_entry.fields  = msg_i.entry.fields;

    end_fields           = '0;
    end_fields.status    = end_event_i.status;
    end_fields.cause     = end_event_i.cause;
    end_entry            = '0;
    end_entry.kind       = JOB_EVENT_END;
    end_entry.cluster    = end_event_i.cluster;
    end_entry.fields     = FieldsWidth'(end_fields);
  end

  always_ff @(posedge clk_i) begin
    if (answer_push) begin
      mem_q[wr_ptr_q] <= answer_entry;
    end
    if (end_push) begin
      mem_q[end_ptr] <= end_entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      if (end_push) begin
        wr_ptr_q <= next_ptr(end_ptr);
      end else if (answer_push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      count_q <= count_q + CountWidth'(answer_push) + CountWidth'(end_push) - CountWidth'(pop);
    end
  end

  assign event_valid_o = (count_q != '0);
  // The guard matters only for depths that are not a power of two, where some
  // pointer codes never occur.
  if (Depth == (1 << PtrWidth)) begin : gen_read_pow2
    assign head = mem_q[rd_ptr_q];
  end else begin : gen_read_guarded
    assign head = (rd_ptr_q < PtrWidth'(Depth)) ? mem_q[rd_ptr_q] : '0;
  end
  assign head_end_fields = jq_end_fields_t'(head.fields);

  always_comb begin
    event_o         = '0;
    event_o.kind    = head.kind;
    event_o.cluster = head.cluster;
    event_o.mtype   = head.mtype;
    event_o.tag     = head.tag;
    if (head.kind == JOB_EVENT_END) begin
      event_o.status = head_end_fields.status;
      event_o.cause  = head_end_fields.cause;
    end else begin
      event_o.fields = head.fields;
      event_o.status = STATUS_OK;
      event_o.cause  = JOB_CAUSE_NONE;
    end
  end

  always_comb begin
    end_taken_o = '0;
    pop_answer  = '0;
    for (int unsigned c = 0; c < Clusters; c++) begin
      end_taken_o[c] = pop && (head.kind == JOB_EVENT_END) && (head.cluster == ClusterWidth'(c));
      pop_answer[c]  = pop && (head.kind == JOB_EVENT_ANSWER) && (head.cluster == ClusterWidth'(c));
    end
  end

  // ==========================================================================
  // Reservations
  // ==========================================================================

  // A matched answer moves one entry of its cluster from reserved to queued
  // at once. Remainders given back by credits are applied a cycle late. The
  // free count moves only by takes, pops and remainders, so its next value is
  // formed without the two sums.
  for (genvar c = 0; c < Clusters; c++) begin : gen_room
    assign reserved_sum[c] = SumWidth'(reserved_q[c]) + SumWidth'(reserve_i[c]) -
                             SumWidth'(matched_i[c]) - SumWidth'(release_q[c]);
    assign answers_sum[c] = SumWidth'(answers_q[c]) + SumWidth'(matched_i[c]) -
                            SumWidth'(pop_answer[c]);
    assign free_sum[c] = SumWidth'(free_q[c]) + SumWidth'(pop_answer[c]) +
                         SumWidth'(release_q[c]) - SumWidth'(reserve_i[c]);
    assign free_carry[c] = free_sum[c][SumWidth-1];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        release_q[c]  <= '0;
        reserved_q[c] <= '0;
        answers_q[c]  <= '0;
        free_q[c]     <= JqCountWidth'(ClusterAnswerEntries);
      end else begin
        release_q[c]  <= JqCountWidth'(release_i[c]);
        reserved_q[c] <= reserved_sum[c][JqCountWidth-1:0];
        answers_q[c]  <= answers_sum[c][JqCountWidth-1:0];
        free_q[c]     <= free_sum[c][JqCountWidth-1:0];
      end
    end
  end

  assign free_o = free_q;

  logic unused_msg;
  assign unused_msg = ^{free_carry, msg_i.from_cluster, msg_i.kind, msg_i.unit,
                        msg_i.final_answer, msg_i.entry.data, end_event_i.mtype, end_event_i.tag,
                        end_event_i.fields, head_end_fields.zero_high, head_end_fields.zero_low};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  function automatic logic [TotalWidth-1:0] total_answers(
      logic [Clusters-1:0][JqCountWidth-1:0] counts);
    logic [TotalWidth-1:0] total;
    total = '0;
    for (int unsigned c = 0; c < Clusters; c++) begin
      total = total + TotalWidth'(counts[c]);
    end
    return total;
  endfunction

  `HW_ASSERT_HANDSHAKE(JqEventHandshake_A, event_valid_o, event_ready_i, event_o)
  `HW_ASSERT(
      JqNoOverflow_A,
      count_q + CountWidth'(answer_push) + CountWidth'(end_push) <= CountWidth'(Depth) + CountWidth'(pop))
  `HW_ASSERT(JqOneCluster_A, $onehot0(matched_i))
  `HW_ASSERT(JqAnswerOwnCluster_A,
             answer_push |-> matched_i == (Clusters'(1) << msg_i.entry.cluster))
  `HW_ASSERT(JqEndsWithinClusters_A, 32'(count_q) <= 32'(total_answers(answers_q)) + Clusters)

  for (genvar c = 0; c < Clusters; c++) begin : gen_room_assert
    `HW_ASSERT(JqReservedBound_A, reserved_sum[c] <= SumWidth'(ClusterAnswerEntries))
    `HW_ASSERT(JqNoOverbook_A, answers_sum[c] + reserved_sum[c] <= SumWidth'(ClusterAnswerEntries))
    `HW_ASSERT(JqFreeTracks_A,
               free_q[c] == JqCountWidth'(ClusterAnswerEntries) - answers_q[c] - reserved_q[c])
    `HW_ASSERT(JqReserveFits_A, JqCountWidth'(reserve_i[c]) <= free_q[c])
    `HW_ASSERT(JqMatchedReserved_A, matched_i[c] |-> reserved_q[c] != '0 || reserve_i[c] != '0)
    `HW_ASSERT(JqReleaseBound_A, release_i[c] <= ReleaseWidth'(ClusterAnswerEntries))
  end

  `HW_ASSERT(JqEndIsEnd_A, end_valid_i |-> end_event_i.kind == JOB_EVENT_END)
  `HW_ASSERT(JqEndPlain_A, end_valid_i |-> end_event_i.fields == '0)

endmodule
