// ============================================================================
// hw_pdma_ring.sv  Descriptor ring and job of one cluster
// ============================================================================

module hw_pdma_ring
  import hw_pkg::*;
  import hw_pdma_pkg::*;
#(
    parameter int unsigned Cluster = 0,
    parameter int unsigned MeshX   = 2
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Checked register writes
    input  logic                               base_write_i,
    input  logic                               size_write_i,
    input  logic                               tail_write_i,
    input  logic                               ctrl_write_i,
    input  logic          [  RegDataWidth-1:0] wdata_i,
    output logic          [ DescBaseWidth-1:0] base_o,
    output logic          [ RingSizeWidth-1:0] size_o,
    output logic          [RingIndexWidth-1:0] tail_o,
    output logic          [RingIndexWidth-1:0] head_o,
    output logic          [ DescBaseWidth-1:0] desc_addr_o,
    output logic                               enabled_o,
    output logic                               busy_o,
    output ring_ctrl_rd_t                      ctrl_o,
    // Descriptor fetch
    output logic                               fetch_req_o,
    input  logic                               fetch_grant_i,
    input  logic                               desc_valid_i,
    input  desc_verdict_e                      desc_verdict_i,
    input  job_desc_t                          desc_i,
    // Pattern data reads
    output logic                               read_req_o,
    output logic          [    BlockWidth-1:0] read_block_o,
    input  logic                               read_grant_i,
    input  logic                               data_error_i,
    // Scheduler side
    output logic                               job_valid_o,
    output logic          [  JobCostWidth-1:0] job_cost_o,
    input  logic                               job_admit_i,
    output logic                               job_stop_o,
    output logic                               pkt_valid_o,
    output pdma_pkt_t                          pkt_info_o,
    input  logic                               packet_ready_i,
    input  logic                               take_i,
    output logic                               setup_next_o,
    output stream_pkt_t                        next_pkt_o,
    // Job events
    input  logic                               answer_i,
    input  logic                               result_i,
    input  logic                               fail_i,
    input  logic                               compl_error_i,
    input  logic                               end_held_i,
    input  logic                               end_i,
    input  status_e                            end_status_i,
    input  job_cause_e                         end_cause_i,
    input  logic                               log_error_i,
    input  logic                               log_idle_i,
    output logic                               discard_o,
    output logic          [    BlockWidth-1:0] job_block_o,
    // Status write
    output logic                               status_req_o,
    output logic          [2*RegDataWidth-1:0] status_word_o,
    input  logic                               status_grant_i,
    input  logic                               status_done_i,
    input  logic                               status_error_i,
    // Job end
    output logic                               finish_o,
    output logic                               finish_error_o,
    output logic                               finish_irq_o,
    output logic                               running_o
);

  `include "hw_assert.svh"

  localparam int unsigned X = Cluster % MeshX;
  localparam int unsigned Y = Cluster / MeshX;
  localparam endpoint_t Endpoint = '{x: CoordWidth'(X), y: CoordWidth'(Y), port: EP_CLUSTER};
  localparam endpoint_t Controller = '{x: '0, y: '0, port: EP_CTRL};

  typedef enum logic [2:0] {
    RING_IDLE   = 3'd0,
    RING_FETCH  = 3'd1,
    RING_READY  = 3'd2,
    RING_RUN    = 3'd3,
    RING_ENDING = 3'd4,
    RING_STATUS = 3'd5,
    RING_WAIT_B = 3'd6
  } ring_state_e;

  ring_state_e state_q, state_d;

  // Ring registers
  logic [DescBaseWidth-1:0] base_q;
  logic [RingSizeWidth-1:0] size_q;
  logic [RingIndexWidth-1:0] head_q;
  logic [RingIndexWidth-1:0] tail_q;
  logic [RingIndexWidth-1:0] head_next;
  logic [DescBaseWidth-1:0] desc_addr_q;
  logic enabled_q;
  logic stopped_q;
  logic status_failed_q;
  status_e last_status_q;
  job_cause_e last_cause_q;
  ring_ctrl_wr_t ctrl_write;

  // Current job
  job_desc_t job_q;
  logic [PacketCountWidth-1:0] reads_left_q;
  logic [PacketCountWidth-1:0] takes_left_q;
  logic [BlockWidth-1:0] next_block_q;
  logic setup_pending_q;
  logic last_take;
  logic [SliceCountWidth-1:0] next_slices;

  // Results and end
  logic [ResultCountWidth-1:0] results_q;
  logic [FailingWidth-1:0] failing_q;
  logic answered_q;
  logic error_q;
  job_cause_e error_cause_q;
  logic dma_error_q;
  logic fenced_q;
  logic stop_sent_q;
  status_e final_status_q;
  job_cause_e final_cause_q;
  status_e final_status;
  job_cause_e final_cause;
  logic discard_q;

  // Job end outputs
  logic finish_q;
  logic finish_error_q;
  logic finish_irq_q;
  logic job_stop_q;
  logic fault_q;
  logic offered_q;
  logic stop_now;
  logic more_packets;
  logic data_fault;
  logic log_fault;
  logic access_error;
  job_cause_e access_cause;
  logic scan_error;
  logic end_error;
  logic error_now;
  job_cause_e error_cause;
  logic status_write_failed;

  // ==========================================================================
  // Ring registers
  // ==========================================================================

  assign ctrl_write = ring_ctrl_wr_t'(wdata_i);
  assign head_next = ({1'b0, head_q} + 1'b1 == size_q) ? '0 : head_q + 1'b1;
  assign status_write_failed = status_done_i && status_error_i;

  logic unused_fields;
  assign unused_fields = ^{ctrl_write.zero, job_q.packets};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q          <= '0;
      size_q          <= RingSizeWidth'(MinRingSize);
      head_q          <= '0;
      tail_q          <= '0;
      enabled_q       <= 1'b0;
      stopped_q       <= 1'b0;
      status_failed_q <= 1'b0;
      last_status_q   <= STATUS_OK;
      last_cause_q    <= JOB_CAUSE_NONE;
    end else begin
      if (base_write_i) begin
        base_q <= wdata_i[RegDataWidth-1:DescLsb];
      end
      if (size_write_i) begin
        size_q <= wdata_i[RingSizeWidth-1:0];
        head_q <= '0;
        tail_q <= '0;
      end
      if (tail_write_i) begin
        tail_q <= wdata_i[RingIndexWidth-1:0];
      end
      if (ctrl_write_i && ctrl_write.enable) begin
        enabled_q <= 1'b1;
      end
      if (ctrl_write_i && ctrl_write.disable_ring) begin
        enabled_q <= 1'b0;
      end
      if (ctrl_write_i && ctrl_write.restart) begin
        stopped_q       <= 1'b0;
        status_failed_q <= 1'b0;
      end

      // The end of a job wins over a restart written in the same cycle, so the
      // ring never runs past a job that asked it to stop.
      if (state_q == RING_WAIT_B && status_done_i) begin
        head_q <= head_next;
        if (status_write_failed) begin
          last_status_q   <= STATUS_ERROR;
          last_cause_q    <= JOB_CAUSE_AXI_STATUS;
          status_failed_q <= 1'b1;
        end else begin
          last_status_q <= final_status_q;
          last_cause_q  <= final_cause_q;
        end
        if (status_write_failed || (final_status_q == STATUS_ERROR) || job_q.ctrl.stop) begin
          stopped_q <= 1'b1;
        end
      end
    end
  end

  // The head address lags base and head by one cycle. No fetch is made in the
  // cycle after the head moves, and base and size change only while the ring is
  // disabled and idle, so the lag is never seen.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_addr_q <= '0;
    end else begin
      desc_addr_q <= base_q + DescBaseWidth'(head_q);
    end
  end

  assign desc_addr_o = desc_addr_q;
  assign base_o    = base_q;
  assign size_o    = size_q;
  assign tail_o    = tail_q;
  assign head_o    = head_q;
  assign enabled_o = enabled_q;
  assign busy_o    = (state_q != RING_IDLE);

  always_comb begin
    ctrl_o               = '0;
    ctrl_o.head          = head_q;
    ctrl_o.enabled       = enabled_q;
    ctrl_o.stopped       = stopped_q;
    ctrl_o.in_progress   = busy_o;
    ctrl_o.last_status   = last_status_q;
    ctrl_o.last_cause    = last_cause_q;
    ctrl_o.status_failed = status_failed_q;
  end

  // ==========================================================================
  // Job state
  // ==========================================================================

  assign fetch_req_o = (state_q == RING_IDLE) && enabled_q && !stopped_q && (head_q != tail_q) &&
                       !finish_q;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      RING_IDLE: begin
        if (fetch_grant_i) begin
          state_d = RING_FETCH;
        end
      end
      RING_FETCH: begin
        if (desc_valid_i) begin
          state_d = (desc_verdict_i == DESC_OK) ? RING_READY : RING_STATUS;
        end
      end
      RING_READY: begin
        if (end_i) begin
          state_d = RING_ENDING;
        end else if (job_admit_i) begin
          state_d = RING_RUN;
        end
      end
      RING_RUN: begin
        if (end_i) begin
          state_d = RING_ENDING;
        end
      end
      RING_ENDING: begin
        if (log_idle_i && !discard_q) begin
          state_d = RING_STATUS;
        end
      end
      RING_STATUS: begin
        if (status_grant_i) begin
          state_d = RING_WAIT_B;
        end
      end
      RING_WAIT_B: begin
        if (status_done_i) begin
          state_d = RING_IDLE;
        end
      end
      default: state_d = RING_IDLE;
    endcase
  end

  // Fields and packet counts
  assign last_take   = (takes_left_q == PacketCountWidth'(1));
  assign next_slices = last_take ? job_q.last_slices : SliceCountWidth'(SlicesPerPacket);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= RING_IDLE;
      job_q           <= '0;
      reads_left_q    <= '0;
      takes_left_q    <= '0;
      next_block_q    <= '0;
      setup_pending_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (state_q == RING_FETCH && desc_valid_i && desc_verdict_i == DESC_OK) begin
        job_q        <= desc_i;
        reads_left_q <= desc_i.packets;
        takes_left_q <= desc_i.packets;
        next_block_q <= desc_i.block;
      end
      if (read_grant_i) begin
        reads_left_q <= reads_left_q - 1'b1;
        next_block_q <= next_block_q + 1'b1;
      end
      if (state_q == RING_READY && job_admit_i && !end_i) begin
        setup_pending_q <= 1'b1;
      end
      if (take_i) begin
        if (setup_pending_q) begin
          setup_pending_q <= 1'b0;
        end else begin
          takes_left_q <= takes_left_q - 1'b1;
        end
      end
      if (state_q == RING_ENDING) begin
        setup_pending_q <= 1'b0;
      end
    end
  end

  assign running_o = (state_q == RING_RUN);
  assign read_req_o = (state_q == RING_RUN) && !dma_error_q && (reads_left_q != '0);
  assign read_block_o = next_block_q;
  assign job_block_o = job_q.block;

  // ==========================================================================
  // Answer position
  // ==========================================================================

  localparam int unsigned WindowLeftWidth = ChainLengthWidth + 1;
  localparam int unsigned LongWindowM1 = SlicesPerPacket - 1;

  // Slices from the next packet to the end of its window
  logic [WindowLeftWidth-1:0] window_left_q;
  logic [ChainLengthWidth-1:0] window_step_q;
  logic first_window_q;
  logic long_window_q;
  logic window_ends;
  logic [3:0] window_answers;
  logic [3:0] answers_bound;
  logic load_position;
  logic data_take;

  assign load_position = (state_q == RING_FETCH) && desc_valid_i && (desc_verdict_i == DESC_OK);
  assign data_take = take_i && !setup_pending_q;
  assign window_ends = (window_left_q <= WindowLeftWidth'(SlicesPerPacket));
  assign window_answers = (window_ends && !first_window_q) ? 4'd1 : 4'd0;
  assign answers_bound = data_answers(job_q.setup.length_m1);

  // The take only enables the load. Both next values come from registers, so
  // the late take does not reach the adders.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_left_q  <= '0;
      window_step_q  <= '0;
      first_window_q <= 1'b1;
      long_window_q  <= 1'b0;
    end else if (load_position) begin
      window_left_q  <= WindowLeftWidth'(desc_i.setup.length_m1) + 1'b1;
      window_step_q  <= desc_i.setup.length_m1 - ChainLengthWidth'(LongWindowM1);
      first_window_q <= 1'b1;
      long_window_q  <= (desc_i.setup.length_m1 >= ChainLengthWidth'(LongWindowM1));
    end else if (data_take && long_window_q) begin
      if (window_ends) begin
        window_left_q  <= window_left_q + WindowLeftWidth'(window_step_q);
        first_window_q <= 1'b0;
      end else begin
        window_left_q <= window_left_q - WindowLeftWidth'(SlicesPerPacket);
      end
    end
  end

  // ==========================================================================
  // Scheduler side
  // ==========================================================================

  assign job_valid_o = (state_q == RING_READY) && !end_held_i;
  assign job_cost_o = job_q.ctrl.cost;
  assign job_stop_o = job_stop_q;

  assign pkt_valid_o = (state_q == RING_RUN) && !dma_error_q && !end_held_i &&
                       (setup_pending_q || (packet_ready_i && (takes_left_q != '0)));
  assign setup_next_o = setup_pending_q;

  always_comb begin
    pkt_info_o = '0;
    if (setup_pending_q) begin
      pkt_info_o.len     = LengthWidth'(1);
      pkt_info_o.answers = 4'd1;
    end else begin
      pkt_info_o.len     = LengthWidth'(next_slices) + 1'b1;
      pkt_info_o.answers = long_window_q ? window_answers : answers_bound;
      pkt_info_o.last    = last_take;
    end
  end

  // Scan host packet head
  always_comb begin
    next_pkt_o              = '0;
    next_pkt_o.head.dst     = Endpoint;
    next_pkt_o.head.src     = Controller;
    next_pkt_o.head.tag     = head_q;
    next_pkt_o.head.la_port = PORT_LOCAL;
    next_pkt_o.head.len     = pkt_info_o.len;
    if (setup_pending_q) begin
      next_pkt_o.head.mtype  = MSG_SCAN_SETUP;
      next_pkt_o.head.fields = FieldsWidth'(job_q.setup);
      next_pkt_o.slices      = '0;
    end else begin
      next_pkt_o.head.mtype = MSG_SCAN_DATA;
      next_pkt_o.slices     = next_slices;
    end
  end

  // ==========================================================================
  // Results and errors
  // ==========================================================================

  // A data error counts while the job runs, a log error also while it ends.
  // Either stops the job's reads and offers, and the scheduler hears of it only
  // while a packet of the job is still to be offered.
  assign data_fault = data_error_i && (state_q == RING_RUN);
  assign log_fault = log_error_i && ((state_q == RING_RUN) || (state_q == RING_ENDING));
  assign access_error = data_fault || log_fault;
  assign access_cause = data_fault ? JOB_CAUSE_AXI_DATA : JOB_CAUSE_AXI_LOG;

  // The stop and the freeing of slots wait a cycle after the first error,
  // because a take of the packet offered in the error's cycle arrives in the
  // next one and must still find its slot and be counted.
  assign more_packets = setup_pending_q || (takes_left_q > PacketCountWidth'(1)) ||
                        (last_take && !take_i);
  assign stop_now = fault_q && (state_q == RING_RUN) && !stop_sent_q && !end_held_i && more_packets;

  // The job's first answer can be the COMPL of its SCAN_SETUP, which ended a
  // run left in the scan host. That ERROR is not charged to the job.
  assign scan_error = compl_error_i && answered_q;
  assign end_error = end_i && (end_status_i == STATUS_ERROR);
  assign error_now = access_error || scan_error || end_error;

  always_comb begin
    if (access_error) begin
      error_cause = access_cause;
    end else if (scan_error) begin
      error_cause = JOB_CAUSE_SCAN_ERROR;
    end else begin
      error_cause = end_cause_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      results_q     <= '0;
      failing_q     <= '0;
      answered_q    <= 1'b0;
      error_q       <= 1'b0;
      error_cause_q <= JOB_CAUSE_NONE;
      dma_error_q   <= 1'b0;
      fenced_q      <= 1'b0;
      stop_sent_q   <= 1'b0;
      job_stop_q    <= 1'b0;
      fault_q       <= 1'b0;
      offered_q     <= 1'b0;
      discard_q     <= 1'b0;
    end else begin
      job_stop_q <= stop_now;
      fault_q <= access_error && (state_q == RING_RUN) && !dma_error_q;
      offered_q <= pkt_valid_o;
      discard_q  <= (end_i && ((state_q == RING_READY) || (state_q == RING_RUN))) ||
                    (fault_q && (state_q == RING_RUN));
      if (fetch_grant_i) begin
        results_q     <= '0;
        failing_q     <= '0;
        answered_q    <= 1'b0;
        error_q       <= 1'b0;
        error_cause_q <= JOB_CAUSE_NONE;
        dma_error_q   <= 1'b0;
        fenced_q      <= 1'b0;
        stop_sent_q   <= 1'b0;
      end
      if (answer_i) begin
        answered_q <= 1'b1;
      end
      if (result_i) begin
        results_q <= results_q + 1'b1;
      end
      if (fail_i && (failing_q != '1)) begin
        failing_q <= failing_q + 1'b1;
      end

      // First error gives cause
      if (error_now && !error_q) begin
        error_q       <= 1'b1;
        error_cause_q <= error_cause;
      end
      if (access_error) begin
        dma_error_q <= 1'b1;
      end
      if (stop_now) begin
        stop_sent_q <= 1'b1;
      end
      if (end_i && (end_status_i == STATUS_FENCED)) begin
        fenced_q <= 1'b1;
      end
    end
  end

  assign discard_o = discard_q;

  // End status
  always_comb begin
    final_status = STATUS_OK;
    final_cause  = JOB_CAUSE_NONE;
    if (error_q) begin
      final_status = STATUS_ERROR;
      final_cause  = error_cause_q;
    end else if (fenced_q) begin
      final_status = STATUS_FENCED;
    end else if (results_q != ResultCountWidth'(job_q.setup.patterns)) begin
      final_status = STATUS_ERROR;
      final_cause  = JOB_CAUSE_RESULTS;
    end else if (failing_q != '0) begin
      final_status = STATUS_FAIL;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_status_q <= STATUS_OK;
      final_cause_q  <= JOB_CAUSE_NONE;
    end else if (state_q == RING_FETCH && desc_valid_i) begin
      final_status_q <= STATUS_ERROR;
      final_cause_q  <= (desc_verdict_i == DESC_AXI_ERROR) ? JOB_CAUSE_AXI_DESC
                                                            : JOB_CAUSE_MALFORMED;
    end else if (state_q == RING_ENDING) begin
      final_status_q <= final_status;
      final_cause_q  <= final_cause;
    end
  end

  // ==========================================================================
  // Status write and job end
  // ==========================================================================

  pdma_desc_status_t status_word;

  always_comb begin
    status_word         = '0;
    status_word.status  = final_status_q;
    status_word.done    = 1'b1;
    status_word.cause   = final_cause_q;
    status_word.failing = failing_q;
  end

  assign status_req_o  = (state_q == RING_STATUS);
  assign status_word_o = {results_q, RegDataWidth'(status_word)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_q       <= 1'b0;
      finish_error_q <= 1'b0;
      finish_irq_q   <= 1'b0;
    end else begin
      finish_q       <= (state_q == RING_WAIT_B) && status_done_i;
      finish_error_q <= status_write_failed || (final_status_q == STATUS_ERROR);
      finish_irq_q   <= !status_write_failed && (final_status_q != STATUS_ERROR) && job_q.ctrl.irq;
    end
  end

  assign finish_o       = finish_q;
  assign finish_error_o = finish_q && finish_error_q;
  assign finish_irq_o   = finish_q && finish_irq_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT(RingFetchAddress_A, fetch_req_o |-> desc_addr_q == base_q + DescBaseWidth'(head_q))
  `HW_ASSERT(RingAdmitWhenReady_A, job_admit_i |-> state_q == RING_READY)
  `HW_ASSERT(RingJobValidHeld_A, job_valid_o && !job_admit_i |=> job_valid_o || end_held_i)
  `HW_ASSERT(RingJobCostStable_A, job_valid_o && !job_admit_i |=> $stable(job_cost_o))
  `HW_ASSERT(RingJobValidDropsAtEnd_A, end_held_i |-> !job_valid_o)
  `HW_ASSERT(RingEndOfJob_A, end_i |-> (state_q == RING_READY) || (state_q == RING_RUN))
  `HW_ASSERT(RingTakeWhenValid_A, take_i |-> offered_q)
  `HW_ASSERT(RingTakeWhileRunning_A, take_i |-> state_q == RING_RUN)
  `HW_ASSERT(RingNoTakeAtDiscard_A, take_i |-> !discard_q)
  `HW_ASSERT(RingNoTakeAfterStop_A, stop_sent_q |-> !take_i)
  `HW_ASSERT(RingOneStop_A, stop_now |-> !stop_sent_q)
  `HW_ASSERT(RingAnswersOfAdmittedJob_A, answer_i |-> (state_q == RING_RUN))
  `HW_ASSERT(RingNoOfferAfterError_A, dma_error_q |-> !pkt_valid_o && !read_req_o)
  `HW_ASSERT(RingStopNotWithOffer_A, job_stop_o |-> !pkt_valid_o)
  `HW_ASSERT(RingReadsWithinJob_A, read_grant_i |-> read_req_o)
  `HW_ASSERT(RingTakesWithinJob_A, take_i && !setup_pending_q |-> takes_left_q != '0)
  `HW_ASSERT(RingHeadInRange_A, {1'b0, head_q} < size_q && {1'b0, tail_q} < size_q)
  `HW_ASSERT(RingSizeInRange_A,
             size_q >= RingSizeWidth'(MinRingSize) && size_q <= RingSizeWidth'(MaxRingSize))
  `HW_ASSERT(RingWindowInRange_A,
             long_window_q && running_o |-> window_left_q - 1'b1 <= {1'b0, job_q.setup.length_m1})
  `HW_ASSERT(
      RingLastPacketEndsRun_A,
      data_take && last_take && long_window_q |-> window_left_q == WindowLeftWidth'(next_slices))
  `HW_ASSERT(RingLastPacketAnswers_A, data_take && last_take && long_window_q |-> !first_window_q)
  `HW_ASSERT(RingAnswersWithinBound_A,
             pkt_valid_o && !setup_pending_q |-> pkt_info_o.answers <= answers_bound)
  `HW_ASSERT(RingWritesWhenIdle_A,
             base_write_i || size_write_i |-> !enabled_q && (state_q == RING_IDLE))

endmodule
