// ============================================================================
// hw_sched_jq.sv  Job event queue and its answer reservations
// ============================================================================

module hw_sched_jq
  import hw_pkg::*;
  import hw_sched_pkg::*;
#(
    parameter int unsigned Clusters = 4,
    parameter int unsigned Depth    = JobAnswerEntries + Clusters
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Answer for a job packet
    input  rx_msg_t                       msg_i,
    input  logic                          matched_i,
    input  logic       [ReleaseWidth-1:0] release_i,
    // Job packet taken
    input  logic       [   NeedWidth-1:0] reserve_i,
    // End event
    input  logic                          end_valid_i,
    output logic                          end_ready_o,
    input  job_event_t                    end_event_i,
    // DMA side
    output logic                          event_valid_o,
    input  logic                          event_ready_i,
    output job_event_t                    event_o,
    output logic       [    Clusters-1:0] end_taken_o,
    output logic       [JqCountWidth-1:0] free_o
);

  `include "hw_assert.svh"

  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned SumWidth = JqCountWidth + 1;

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

  // Reservation counts
  logic [JqCountWidth-1:0] answers_q;
  logic [ReleaseWidth-1:0] release_q;
  logic [JqCountWidth-1:0] reserved_q;
  logic [JqCountWidth-1:0] free_q;
  logic [SumWidth-1:0] reserved_sum;
  logic [SumWidth-1:0] answers_sum;
  logic [SumWidth-1:0] free_sum;
  logic pop_answer;

  // ==========================================================================
  // Queue
  // ==========================================================================

  function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Every matched answer has an entry reserved, and each cluster has one end
  // entry of its own, so neither push ever waits.
  assign answer_push = msg_i.valid && matched_i;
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
    for (int unsigned c = 0; c < Clusters; c++) begin
      end_taken_o[c] = pop && (head.kind == JOB_EVENT_END) && (head.cluster == ClusterWidth'(c));
    end
  end

  // ==========================================================================
  // Reservations
  // ==========================================================================

  // A matched answer moves one entry from reserved to queued at once.
  // Remainders given back by credits are applied a cycle late.
  assign pop_answer = pop && (head.kind == JOB_EVENT_ANSWER);
  assign reserved_sum = SumWidth'(reserved_q) + SumWidth'(reserve_i) -
                        SumWidth'(answer_push) - SumWidth'(release_q);
  assign answers_sum = SumWidth'(answers_q) + SumWidth'(answer_push) - SumWidth'(pop_answer);
  assign free_sum = SumWidth'(JobAnswerEntries) - answers_sum - reserved_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q  <= '0;
      reserved_q <= '0;
      answers_q  <= '0;
      free_q     <= JqCountWidth'(JobAnswerEntries);
    end else begin
      release_q  <= release_i;
      reserved_q <= reserved_sum[JqCountWidth-1:0];
      answers_q  <= answers_sum[JqCountWidth-1:0];
      free_q     <= free_sum[JqCountWidth-1:0];
    end
  end

  assign free_o = free_q;

  logic unused_msg;
  assign unused_msg = ^{free_sum[SumWidth-1], msg_i.from_cluster, msg_i.kind, msg_i.unit,
                        msg_i.final_answer, msg_i.entry.data, end_event_i.mtype, end_event_i.tag,
                        end_event_i.fields, head_end_fields.zero_high, head_end_fields.zero_low};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT_HANDSHAKE(JqEventHandshake_A, event_valid_o, event_ready_i, event_o)
  `HW_ASSERT(
      JqNoOverflow_A,
      count_q + CountWidth'(answer_push) + CountWidth'(end_push) <= CountWidth'(Depth) + CountWidth'(pop))
  `HW_ASSERT(JqReservedBound_A, reserved_sum <= SumWidth'(JobAnswerEntries))
  `HW_ASSERT(JqNoOverbook_A, answers_sum + reserved_sum <= SumWidth'(JobAnswerEntries))
  `HW_ASSERT(JqFreeTracks_A, free_q == JqCountWidth'(JobAnswerEntries) - answers_q - reserved_q)
  `HW_ASSERT(JqReserveFits_A, JqCountWidth'(reserve_i) <= free_q)
  `HW_ASSERT(JqMatchedReserved_A, answer_push |-> reserved_q != '0 || reserve_i != '0)
  `HW_ASSERT(JqEndsWithinClusters_A, count_q - CountWidth'(answers_q) <= CountWidth'(Clusters))
  `HW_ASSERT(JqEndIsEnd_A, end_valid_i |-> end_event_i.kind == JOB_EVENT_END)
  `HW_ASSERT(JqEndPlain_A, end_valid_i |-> end_event_i.fields == '0)

endmodule
