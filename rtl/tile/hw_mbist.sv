// ============================================================================
// hw_mbist.sv  Programmable MBIST controller of a cluster tile
// ============================================================================

module hw_mbist
  import hw_pkg::*;
  import hw_reg_pkg::*;
  import hw_mbist_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           cmd_valid_i,
    output logic                           cmd_ready_o,
    input  cmd_t                           cmd_i,
    output logic                           msg_valid_o,
    input  logic                           msg_ready_i,
    output msg_t                           msg_o,
    input  reg_req_t                       reg_req_i,
    output reg_rsp_t                       reg_rsp_o,
    input  logic                           abort_i,
    input  logic                           pwr_ok_i,
    output sram_req_t                      sram_req_o,
    input  logic       [SramDataWidth-1:0] sram_rdata_i,
    output logic                           bira_start_o,
    output logic       [    SramWidth-1:0] bira_sram_o,
    output logic                           bira_fail_valid_o,
    output fail_word_t                     bira_fail_o,
    output logic                           bira_end_o,
    output logic                           bira_usable_o,
    input  logic                           repair_ready_i,
    output logic                           run_o
);

  `include "hw_assert.svh"

  // ==========================================================================
  // Command buffer
  // ==========================================================================

  logic cmd_full_q;
  cmd_t cmd_q;
  logic cmd_take;
  logic awake_q;

  // Ready after first edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awake_q <= 1'b0;
    end else begin
      awake_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_full_q <= 1'b0;
      cmd_q      <= '0;
    end else if (cmd_valid_i && cmd_ready_o) begin
      cmd_full_q <= 1'b1;
      cmd_q      <= cmd_i;
    end else if (cmd_take) begin
      cmd_full_q <= 1'b0;
    end
  end

  assign cmd_ready_o = awake_q && !cmd_full_q;

  // ==========================================================================
  // Run control
  // ==========================================================================

  mbist_run_fields_t run_fields;
  logic              run_error;
  logic              start;
  logic              stop;
  logic              waiting;
  logic              waited_q;
  logic              wait_expire;
  logic              seq_start;
  logic              running;
  logic              drained;
  logic              compl_load;

  mbist_state_e state_q, state_d;
  logic [TagWidth-1:0] tag_q, tag_d;
  logic [SramWidth-1:0] sram_q, sram_d;
  logic [1:0] latency_m1_q, latency_m1_d;
  status_e status_q, status_d;
  status_e last_status_q, last_status_d;
  logic aborted_q, aborted_d;
  logic [$clog2(HoldCycles)-1:0] hold_q, hold_d;
  logic test_en_q, test_en_d;
  logic bira_start_q, bira_start_d;
  logic bira_end_q, bira_end_d;
  logic bira_usable_q, bira_usable_d;

  march_program_t                      program_q;
  logic                                fail_valid;
  fail_word_t                          fail_word;
  logic           [FailTotalWidth-1:0] fail_count_q;

  assign run_fields = mbist_run_fields_t'(cmd_q.fields);

  // Run set-up errors
  always_comb begin
    run_error = (cmd_q.mtype != MSG_MBIST_RUN);
    if ((run_fields.row_bits == '0) && (run_fields.col_bits == '0)) begin
      run_error = 1'b1;
    end
    if (run_fields.row_bits > 4'(MaxRowBits)) begin
      run_error = 1'b1;
    end
    if (run_fields.algo == MARCH_PROGRAMMED) begin
      if (!program_q[0][ElementValidBit]) begin
        run_error = 1'b1;
      end
    end else if ((run_fields.algo != MARCH_C_MINUS) && (run_fields.algo != MARCH_CHECKER)) begin
      run_error = 1'b1;
    end
  end

  logic mbist_busy;

  assign stop    = abort_i || !pwr_ok_i;
  assign drained = !running && !mbist_busy;

  // Wait for loaded chain
  assign waiting = (state_q == MBIST_IDLE) && cmd_full_q && !run_error && !repair_ready_i &&
                   !stop;

  always_comb begin
    state_d       = state_q;
    tag_d         = tag_q;
    sram_d        = sram_q;
    latency_m1_d  = latency_m1_q;
    status_d      = status_q;
    last_status_d = last_status_q;
    aborted_d     = aborted_q || (state_q != MBIST_IDLE && state_q != MBIST_REPORT && stop);
    hold_d        = hold_q;
    test_en_d     = test_en_q;
    bira_start_d  = 1'b0;
    bira_end_d    = 1'b0;
    bira_usable_d = 1'b0;
    cmd_take      = 1'b0;
    start         = 1'b0;

    unique case (state_q)
      MBIST_IDLE: begin
        if (wait_expire) begin
          cmd_take = 1'b1;
          tag_d    = cmd_q.tag;
          status_d = STATUS_BUSY;
          state_d  = MBIST_REPORT;
        end else if (cmd_full_q && !waiting) begin
          cmd_take = 1'b1;
          tag_d    = cmd_q.tag;
          if (run_error) begin
            status_d = STATUS_ERROR;
            state_d  = MBIST_REPORT;
          end else begin
            start        = 1'b1;
            sram_d       = run_fields.sram;
            latency_m1_d = run_fields.latency_m1;
            aborted_d    = stop;
            test_en_d    = !stop;
            bira_start_d = 1'b1;
            state_d      = MBIST_RUN;
          end
        end
      end

      MBIST_RUN: begin
        hold_d = '0;
        if (drained) begin
          state_d = MBIST_HOLD;
        end
      end

      // Power good is synchronized, so a fall can trail the last reads.
      MBIST_HOLD: begin
        hold_d = hold_q + 1'b1;
        if (hold_q == $clog2(HoldCycles)'(HoldCycles - 1)) begin
          if (aborted_d) begin
            status_d = STATUS_ABORTED;
          end else if (fail_count_q != '0) begin
            status_d = STATUS_FAIL;
          end else begin
            status_d = STATUS_OK;
          end
          bira_end_d    = 1'b1;
          bira_usable_d = !aborted_d;
          test_en_d     = 1'b0;
          state_d       = aborted_d ? MBIST_REPORT : MBIST_SETTLE;
        end
      end

      // The analysis and the chain load that its repair causes end before the
      // COMPL. Power loss or an abort ends the wait, because no load runs
      // without power.
      MBIST_SETTLE: begin
        if (repair_ready_i || stop) begin
          state_d = MBIST_REPORT;
        end
      end

      MBIST_REPORT: begin
        if (compl_load) begin
          last_status_d = status_q;
          state_d       = MBIST_IDLE;
        end
      end

      default: state_d = MBIST_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= MBIST_IDLE;
      tag_q         <= '0;
      sram_q        <= '0;
      latency_m1_q  <= '0;
      status_q      <= STATUS_OK;
      last_status_q <= STATUS_OK;
      aborted_q     <= 1'b0;
      hold_q        <= '0;
      test_en_q     <= 1'b0;
      bira_start_q  <= 1'b0;
      bira_end_q    <= 1'b0;
      bira_usable_q <= 1'b0;
    end else begin
      state_q       <= state_d;
      tag_q         <= tag_d;
      sram_q        <= sram_d;
      latency_m1_q  <= latency_m1_d;
      status_q      <= status_d;
      last_status_q <= last_status_d;
      aborted_q     <= aborted_d;
      hold_q        <= hold_d;
      test_en_q     <= test_en_d;
      bira_start_q  <= bira_start_d;
      bira_end_q    <= bira_end_d;
      bira_usable_q <= bira_usable_d;
    end
  end

  // ==========================================================================
  // Sequencer and compare
  // ==========================================================================

  mbist_probe_t probe;
  logic         compare_busy;

  // No bus drive when stopped
  assign seq_start = start && !stop;

  hw_mbist_seq u_seq (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (seq_start),
      .algo_i    (run_fields.algo),
      .sram_i    (run_fields.sram),
      .row_bits_i(run_fields.row_bits),
      .col_bits_i(run_fields.col_bits),
      .program_i (program_q),
      .stop_i    (stop),
      .test_en_i (test_en_q),
      .sram_req_o(sram_req_o),
      .probe_o   (probe),
      .running_o (running)
  );

  hw_mbist_cmp u_cmp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .latency_m1_i(latency_m1_q),
      .sram_i      (sram_q),
      .probe_i     (probe),
      .rdata_i     (sram_rdata_i),
      .fail_valid_o(fail_valid),
      .fail_o      (fail_word),
      .busy_o      (compare_busy)
  );

  assign mbist_busy = compare_busy;

  // ==========================================================================
  // Fail count, log and reports
  // ==========================================================================

  fail_word_t                  log_q          [MbistFailReports];
  logic       [LogSlotWidth:0] log_count_q;
  logic       [LogSlotWidth:0] sent_q;
  logic                        report_load;
  logic                        report_pending;

  assign report_pending = (sent_q != log_count_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_count_q <= '0;
      log_count_q  <= '0;
      sent_q       <= '0;
    end else if (start) begin
      fail_count_q <= '0;
      log_count_q  <= '0;
      sent_q       <= '0;
    end else begin
      if (fail_valid) begin
        fail_count_q <= fail_count_q + 1'b1;
        if (log_count_q != (LogSlotWidth + 1)'(MbistFailReports)) begin
          log_count_q <= log_count_q + 1'b1;
        end
      end
      if (report_load) begin
        sent_q <= sent_q + 1'b1;
      end
    end
  end

  // The log doubles as the report queue, so a report is never dropped.
  always_ff @(posedge clk_i) begin
    if (fail_valid && (log_count_q != (LogSlotWidth + 1)'(MbistFailReports))) begin
      log_q[log_count_q[LogSlotWidth-1:0]] <= fail_word;
    end
  end

  // ==========================================================================
  // Heartbeat
  // ==========================================================================

  logic [HeartbeatWidth-1:0] beat_count_q;
  logic                      beat_pending_q;
  logic                      beat_load;
  logic                      beat_due;
  logic                      beat_restart;
  logic                      active;
  logic                      counted;
  logic [ WaitBeatWidth-1:0] wait_beats_q;

  // Wait count carries into run
  assign active = (state_q == MBIST_RUN) || (state_q == MBIST_HOLD) || (state_q == MBIST_SETTLE);
  assign counted = active || waiting || (start && waited_q);
  assign beat_restart = (start || waiting) && !waited_q;
  assign beat_due = counted && !beat_restart && (beat_count_q == '1);

  // The command gives up in the cycle of the last heartbeat of its wait, which
  // is beat_due of a wait without the start term.
  assign wait_expire = waiting && waited_q && (beat_count_q == '1) && (wait_beats_q == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_count_q   <= '0;
      beat_pending_q <= 1'b0;
      waited_q       <= 1'b0;
      wait_beats_q   <= '0;
    end else begin
      if (beat_restart) begin
        wait_beats_q <= '0;
      end else if (waiting && beat_due) begin
        wait_beats_q <= wait_beats_q + 1'b1;
      end
      if (beat_restart) begin
        beat_count_q <= '0;
      end else if (counted) begin
        beat_count_q <= beat_count_q + 1'b1;
      end
      beat_pending_q <= (beat_pending_q && !beat_load) || beat_due;
      waited_q       <= waiting;
    end
  end

  // ==========================================================================
  // Message register
  // ==========================================================================

  logic msg_valid_q, msg_valid_d;
  msg_t msg_q, msg_d;
  logic               msg_free;
  fail_word_t         report;
  mbist_fail_fields_t report_fields;
  compl_fields_t      compl_fields;

  assign msg_free = !msg_valid_q || msg_ready_i;
  assign report   = log_q[sent_q[LogSlotWidth-1:0]];

  always_comb begin
    report_fields       = '0;
    report_fields.sram  = report.sram;
    report_fields.row   = report.row;
    report_fields.col   = report.col;

    compl_fields        = '0;
    compl_fields.unit   = UNIT_MBIST;
    compl_fields.status = status_q;
    if ((status_q != STATUS_ERROR) && (status_q != STATUS_BUSY)) begin
      compl_fields.info = (fail_count_q[FailTotalWidth-1:16] != '0) ? '1 : fail_count_q[15:0];
    end
  end

  always_comb begin
    msg_valid_d = msg_valid_q && !msg_ready_i;
    msg_d       = msg_q;
    report_load = 1'b0;
    beat_load   = 1'b0;
    compl_load  = 1'b0;

    if (msg_free) begin
      if (beat_pending_q) begin
        beat_load    = 1'b1;
        msg_valid_d  = 1'b1;
        msg_d        = '0;
        msg_d.mtype  = MSG_HEARTBEAT;
        msg_d.fields = FieldsWidth'(UNIT_MBIST);
      end else if (report_pending) begin
        report_load    = 1'b1;
        msg_valid_d    = 1'b1;
        msg_d          = '0;
        msg_d.mtype    = MSG_MBIST_FAIL;
        msg_d.tag      = tag_q;
        msg_d.fields   = report_fields;
        msg_d.has_data = 1'b1;
        msg_d.data     = PayloadWidth'(report.bits);
      end else if (state_q == MBIST_REPORT) begin
        compl_load   = 1'b1;
        msg_valid_d  = 1'b1;
        msg_d        = '0;
        msg_d.mtype  = MSG_COMPL;
        msg_d.tag    = tag_q;
        msg_d.fields = compl_fields;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_valid_q <= 1'b0;
      msg_q       <= '0;
    end else begin
      msg_valid_q <= msg_valid_d;
      msg_q       <= msg_d;
    end
  end

  assign msg_valid_o = msg_valid_q;
  assign msg_o       = msg_q;

  // ==========================================================================
  // Registers
  // ==========================================================================

  logic                               reg_hit;
  logic                               busy;
  logic       [                  7:0] reg_offset;
  logic       [     LogSlotWidth-1:0] log_index;
  logic       [ElementIndexWidth-1:0] element_index;
  logic                               program_write;
  fail_word_t                         log_entry;
  reg_rsp_t reg_rsp_q, reg_rsp_d;

  assign reg_hit       = reg_req_i.valid && (reg_req_i.addr[11:8] == 4'(UNIT_MBIST));
  assign reg_offset    = reg_req_i.addr[7:0];
  assign busy          = (state_q != MBIST_IDLE) || cmd_full_q;
  assign log_index     = reg_offset[5:3];
  assign element_index = reg_offset[5:2];
  assign log_entry     = ((LogSlotWidth + 1)'(log_index) < log_count_q) ? log_q[log_index] : '0;

  always_comb begin
    reg_rsp_d     = '0;
    program_write = 1'b0;
    if (reg_hit) begin
      reg_rsp_d.error = 1'b1;
      if (reg_offset[1:0] == 2'b00) begin
        if (reg_offset[7:6] == CREG_MBIST_PROGRAM[7:6]) begin
          if (!reg_req_i.write) begin
            reg_rsp_d.error = 1'b0;
            reg_rsp_d.rdata = 32'(program_q[element_index]);
          end else if (!busy) begin
            reg_rsp_d.error = 1'b0;
            program_write   = 1'b1;
          end
        end else if (!reg_req_i.write) begin
          reg_rsp_d.error = 1'b0;
          if (reg_offset == CREG_MBIST_STATUS) begin
            reg_rsp_d.rdata = {28'b0, last_status_q, busy};
          end else if (reg_offset == CREG_MBIST_FAILS) begin
            reg_rsp_d.rdata = 32'(fail_count_q);
          end else if (reg_offset[7:6] == CREG_MBIST_LOG[7:6]) begin
            if (!reg_offset[2]) begin
              reg_rsp_d.rdata = 32'(mbist_fail_fields_t'({
                log_entry.sram, log_entry.row, log_entry.col
              }));
            end else begin
              reg_rsp_d.rdata = log_entry.bits;
            end
          end else begin
            reg_rsp_d.error = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rsp_q <= '0;
      program_q <= '0;
    end else begin
      reg_rsp_q <= reg_rsp_d;
      if (program_write) begin
        program_q[element_index] <= reg_req_i.wdata[ElementWidth-1:0];
      end
    end
  end

  assign reg_rsp_o = reg_rsp_q;

  logic unused_fields;
  assign unused_fields     = ^{reg_req_i.host, reg_req_i.wdata[31:ElementWidth], run_fields.zero};

  // ==========================================================================
  // Redundancy analyser interface
  // ==========================================================================

  assign bira_start_o      = bira_start_q;
  assign bira_sram_o       = sram_q;
  assign bira_fail_valid_o = fail_valid;
  assign bira_fail_o       = fail_word;
  assign bira_end_o        = bira_end_q;
  assign bira_usable_o     = bira_usable_q;

  // Driven from flops so that the LRC's load start sees no path from
  // this unit's inputs.
  assign run_o             = test_en_q || sram_req_o.test_en;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT_HANDSHAKE(MbistCmdHandshake_A, cmd_valid_i, cmd_ready_o, cmd_i)
  `HW_ASSERT_HANDSHAKE(MbistMsgHandshake_A, msg_valid_o, msg_ready_i, msg_o)
  `HW_ASSERT(MbistCmdOneDeep_A, cmd_valid_i && cmd_ready_o |-> !cmd_full_q)
  `HW_ASSERT(MbistCmdTakeFull_A, cmd_take |-> cmd_full_q)
  `HW_ASSERT(MbistStartIdle_A, start |-> state_q == MBIST_IDLE && !running && !mbist_busy)
  `HW_ASSERT(MbistTestEnRun_A, running |-> test_en_q)
  `HW_ASSERT(MbistFailInRun_A, fail_valid |-> state_q == MBIST_RUN)
  `HW_ASSERT(MbistReportsBounded_A, sent_q <= log_count_q)
  `HW_ASSERT(MbistComplAfterReports_A, compl_load |-> !report_pending)
  `HW_ASSERT(MbistProgramIdle_A, program_write |-> !busy)
  `HW_ASSERT(MbistBiraEndUsable_A, bira_usable_o |-> bira_end_o)
  `HW_ASSERT(MbistRegKnown_A, reg_hit |-> !$isunknown(reg_req_i))
  `HW_ASSERT(MbistBeatInRun_A, beat_due |-> counted)
  `HW_ASSERT(MbistStartReady_A, start |-> repair_ready_i || stop)
  `HW_ASSERT(MbistWaitIdle_A,
             waiting && !wait_expire |-> state_q == MBIST_IDLE && !running && !cmd_take)
  `HW_ASSERT(MbistBusyAfterWait_A, cmd_take && !start && !run_error |-> wait_expire)
  `HW_ASSERT(MbistBusyNoRun_A, wait_expire |-> !start && !seq_start)
  `HW_ASSERT(MbistQuietAbortStart_A, start && stop |=> !test_en_q && !running)
  `HW_ASSERT(MbistRunCoversBus_A, sram_req_o.test_en || sram_req_o.req |-> run_o)
  `HW_ASSERT(MbistSettleAfterEnd_A, bira_end_o && bira_usable_o |-> state_q == MBIST_SETTLE)
  `HW_ASSERT(MbistReportReady_A,
             state_q == MBIST_SETTLE && state_d == MBIST_REPORT |-> repair_ready_i || stop)
  `HW_ASSERT(MbistBeatWhenFree_A, beat_pending_q && msg_free |-> beat_load)
  `HW_ASSERT(MbistBeatBeforeCompl_A, compl_load |-> !beat_pending_q)
  `HW_ASSERT(MbistBeatMessage_A, beat_load |-> msg_d.mtype == MSG_HEARTBEAT && !msg_d.has_data)
  `HW_ASSERT(MbistBeatFields_A,
             beat_load |-> (msg_d.tag == '0) && (msg_d.fields == FieldsWidth'(UNIT_MBIST)))
  `HW_ASSERT_KNOWN(MbistMsgValidKnown_A, msg_valid_o)
  `HW_ASSERT_KNOWN(MbistCmdReadyKnown_A, cmd_ready_o)

`ifndef HW_NO_ASSERT
  // Independent run counters
  logic [31:0] run_cycles_q;
  logic [31:0] run_beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_cycles_q <= '0;
      run_beats_q  <= '0;
    end else if (beat_restart) begin
      run_cycles_q <= '0;
      run_beats_q  <= '0;
    end else begin
      run_cycles_q <= run_cycles_q + 32'(counted);
      run_beats_q  <= run_beats_q + 32'(beat_due);
    end
  end

  `HW_ASSERT(MbistBeatPeriod_A, run_beats_q == (run_cycles_q >> $clog2(HeartbeatPeriod)))
`endif

endmodule
