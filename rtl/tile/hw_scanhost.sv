// ============================================================================
// hw_scanhost.sv  Scan host of a cluster tile
// ============================================================================

module hw_scanhost
  import hw_pkg::*;
  import hw_reg_pkg::*;
  import hw_scanhost_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      scan_valid_i,
    output logic      scan_ready_o,
    input  pkt_flit_t scan_flit_i,
    output logic      scan_release_o,
    output logic      msg_valid_o,
    input  logic      msg_ready_i,
    output msg_t      msg_o,
    input  reg_req_t  reg_req_i,
    output reg_rsp_t  reg_rsp_o,
    input  logic      abort_i,
    output scan_req_t scan_req_o,
    input  scan_rsp_t scan_rsp_i
);

  `include "hw_assert.svh"

  localparam int unsigned InputDepth = 2;
  localparam int unsigned EventCountWidth = $clog2(EventDepth + 1);

  // ==========================================================================
  // Input queue
  // ==========================================================================

  logic                                   flit_valid;
  logic      [$clog2(InputDepth + 1)-1:0] input_count;
  logic                                   flit_ready;
  pkt_flit_t                              flit;
  logic                                   awake_q;
  logic                                   input_ready;

  // Ready after first edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awake_q <= 1'b0;
    end else begin
      awake_q <= 1'b1;
    end
  end

  assign scan_ready_o = awake_q && input_ready;

  hw_fifo #(
      .Width($bits(pkt_flit_t)),
      .Depth(InputDepth)
  ) u_input_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (scan_valid_i && awake_q),
      .in_ready_o (input_ready),
      .in_data_i  (scan_flit_i),
      .out_valid_o(flit_valid),
      .out_ready_i(flit_ready),
      .out_data_o (flit),
      .count_o    (input_count)
  );

  // ==========================================================================
  // Unpack, shift and compare
  // ==========================================================================

  logic                              room;
  logic                              drained;
  logic                              op_valid;
  scan_op_t                          op;
  logic        [      NumChains-1:0] expected;
  logic        [      NumChains-1:0] mask;
  logic                              op_pending;
  logic                              setup_valid;
  scan_event_t                       setup_event;
  logic                              run_start;
  logic                              run_active;
  logic                              waiting;
  logic                              shifted;
  logic                              result_valid;
  scan_event_t                       result_event;
  logic        [                1:0] in_flight;
  logic        [   PatternWidth-1:0] patterns;
  logic        [   PatternWidth-1:0] fails;
  logic        [   LogSlotWidth-1:0] log_index;
  scan_log_t                         log_entry;
  logic        [EventCountWidth-1:0] event_count;

  hw_scanhost_issue u_issue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .abort_i      (abort_i),
      .flit_valid_i (flit_valid),
      .flit_ready_o (flit_ready),
      .flit_i       (flit),
      .room_i       (room),
      .drained_i    (drained),
      .scan_req_o   (scan_req_o),
      .scan_ready_i (scan_rsp_i.ready),
      .op_valid_o   (op_valid),
      .op_o         (op),
      .expected_o   (expected),
      .mask_o       (mask),
      .op_pending_o (op_pending),
      .setup_valid_o(setup_valid),
      .setup_event_o(setup_event),
      .run_start_o  (run_start),
      .run_active_o (run_active),
      .waiting_o    (waiting),
      .shifted_o    (shifted)
  );

  hw_scanhost_cmp u_cmp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .run_start_i  (run_start),
      .op_valid_i   (op_valid),
      .op_i         (op),
      .expected_i   (expected),
      .mask_i       (mask),
      .response_i   (scan_rsp_i.data),
      .event_valid_o(result_valid),
      .event_o      (result_event),
      .in_flight_o  (in_flight),
      .drained_o    (drained),
      .patterns_o   (patterns),
      .fails_o      (fails),
      .log_index_i  (log_index),
      .log_entry_o  (log_entry)
  );

  // Event room for ops
  assign room = (EventCountWidth + 1)'(event_count) + (EventCountWidth + 1)'(in_flight)
              + (EventCountWidth + 1)'(op_pending) < (EventCountWidth + 1)'(EventDepth);

  // ==========================================================================
  // Event queue
  // ==========================================================================

  logic        event_push;
  logic        event_ready;
  scan_event_t event_in;
  logic        event_valid;
  logic        event_pop;
  scan_event_t event_head;

  assign event_push = result_valid || setup_valid;
  assign event_in   = setup_valid ? setup_event : result_event;

  hw_fifo #(
      .Width($bits(scan_event_t)),
      .Depth(EventDepth)
  ) u_event_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (event_push),
      .in_ready_o (event_ready),
      .in_data_i  (event_in),
      .out_valid_o(event_valid),
      .out_ready_i(event_pop),
      .out_data_o (event_head),
      .count_o    (event_count)
  );

  // ==========================================================================
  // Heartbeat
  // ==========================================================================

  logic [HeartbeatWidth-1:0] beat_count_q;
  logic                      beat_due;
  logic beat_pending_q, beat_pending_d;
  logic beat_load;

  // Only shifts count, so a cluster that holds ready low sends no heartbeat.
  assign beat_due = shifted && (beat_count_q == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_count_q <= '0;
    end else if (run_start) begin
      beat_count_q <= '0;
    end else if (shifted) begin
      beat_count_q <= beat_count_q + 1'b1;
    end
  end

  // One pending heartbeat
  assign beat_pending_d = (beat_pending_q && !beat_load) || beat_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_pending_q <= 1'b0;
    end else begin
      beat_pending_q <= beat_pending_d;
    end
  end

  // ==========================================================================
  // Message register and packet release
  // ==========================================================================

  logic msg_valid_q, msg_valid_d;
  msg_t msg_q, msg_d;
  logic msg_end_q, msg_end_d;
  logic release_q, release_d;
  logic msg_free;
  logic event_has_msg;

  assign msg_free      = !msg_valid_q || msg_ready_i;
  assign event_has_msg = (event_head.kind != EVENT_NONE);

  // The result that ends a packet carries the packet's SCAN credit, and the
  // release that would raise a CREDIT message is left out.
  function automatic msg_t event_msg(scan_event_t scan_event);
    msg_t                message;
    compl_fields_t       compl;
    scan_result_fields_t result;
    message       = '0;
    compl         = '0;
    result        = scan_event.result;
    result.credit = scan_event.packet_end;
    message.tag   = scan_event.tag;
    if (scan_event.kind == EVENT_RESULT) begin
      message.mtype  = MSG_SCAN_RESULT;
      message.fields = result;
    end else begin
      compl.unit     = UNIT_SCAN;
      compl.status   = scan_event.status;
      message.mtype  = MSG_COMPL;
      message.fields = compl;
    end
    return message;
  endfunction

  always_comb begin
    msg_valid_d = msg_valid_q;
    msg_d       = msg_q;
    msg_end_d   = msg_end_q;
    release_d   = msg_valid_q && msg_ready_i && msg_end_q;
    beat_load   = 1'b0;
    event_pop   = 1'b0;

    if (msg_valid_q && msg_ready_i) begin
      msg_valid_d = 1'b0;
      msg_end_d   = 1'b0;
    end

    if (msg_free) begin
      if (beat_pending_q) begin
        beat_load    = 1'b1;
        msg_valid_d  = 1'b1;
        msg_d        = '0;
        msg_d.mtype  = MSG_HEARTBEAT;
        msg_d.fields = FieldsWidth'(UNIT_SCAN);
        msg_end_d    = 1'b0;
      end else if (event_valid && event_has_msg) begin
        event_pop = 1'b1;
        msg_valid_d = 1'b1;
        msg_d = event_msg(event_head);
        msg_end_d = event_head.packet_end && (event_head.kind != EVENT_RESULT);
      end else if (event_valid && !msg_valid_q) begin
        // Release alone
        event_pop = 1'b1;
        release_d = event_head.packet_end;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_valid_q <= 1'b0;
      msg_q       <= '0;
      msg_end_q   <= 1'b0;
      release_q   <= 1'b0;
    end else begin
      msg_valid_q <= msg_valid_d;
      msg_q       <= msg_d;
      msg_end_q   <= msg_end_d;
      release_q   <= release_d;
    end
  end

  assign msg_valid_o    = msg_valid_q;
  assign msg_o          = msg_q;
  assign scan_release_o = release_q;

  // ==========================================================================
  // Registers
  // ==========================================================================

  logic       reg_hit;
  logic [7:0] reg_offset;
  reg_rsp_t reg_rsp_q, reg_rsp_d;

  assign reg_hit    = reg_req_i.valid && (reg_req_i.addr[11:8] == 4'(UNIT_SCAN));
  assign reg_offset = reg_req_i.addr[7:0];
  assign log_index  = reg_offset[5:3];

  always_comb begin
    reg_rsp_d = '0;
    if (reg_hit) begin
      reg_rsp_d.error = 1'b1;
      if (!reg_req_i.write && (reg_offset[1:0] == 2'b00)) begin
        reg_rsp_d.error = 1'b0;
        if (reg_offset == CREG_SCAN_STATUS) begin
          reg_rsp_d.rdata = {30'b0, waiting, run_active};
        end else if (reg_offset == CREG_SCAN_PATTERNS) begin
          reg_rsp_d.rdata = 32'(patterns);
        end else if (reg_offset == CREG_SCAN_FAILS) begin
          reg_rsp_d.rdata = 32'(fails);
        end else if (reg_offset[7:6] == CREG_SCAN_LOG[7:6]) begin
          if (!reg_offset[2]) begin
            reg_rsp_d.rdata = {1'b0, log_entry.cell_index, log_entry.chain, log_entry.pattern};
          end else begin
            reg_rsp_d.rdata = 32'(log_entry.fail_bits);
          end
        end else begin
          reg_rsp_d.error = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rsp_q <= '0;
    end else begin
      reg_rsp_q <= reg_rsp_d;
    end
  end

  assign reg_rsp_o = reg_rsp_q;

  // No writable registers
  logic unused_request;
  assign unused_request = ^{reg_req_i.host, reg_req_i.wdata};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  scan_result_fields_t msg_result;
  logic                msg_credit;

  assign msg_result = scan_result_fields_t'(msg_d.fields);
  assign msg_credit = (msg_d.mtype == MSG_SCAN_RESULT) && msg_result.credit;

  logic unused_msg_result;
  assign unused_msg_result = ^{msg_result.fail, msg_result.zero, msg_result.fail_bits,
                               msg_result.pattern};

  `HW_ASSERT_HANDSHAKE(ScanInHandshake_A, scan_valid_i, scan_ready_o, scan_flit_i)
  `HW_ASSERT_HANDSHAKE(ScanMsgHandshake_A, msg_valid_o, msg_ready_i, msg_o)
  `HW_ASSERT(ScanEventPushExclusive_A, !(result_valid && setup_valid))
  `HW_ASSERT(ScanEventNoOverflow_A, event_push |-> event_ready)
  `HW_ASSERT(ScanInputInRange_A, input_count <= 2'(InputDepth))
  `HW_ASSERT(ScanReleaseAlone_A, event_pop && !event_has_msg |-> !msg_valid_q)
  `HW_ASSERT(ScanReleaseAfterLast_A, release_q |-> $past(msg_valid_q && msg_ready_i && msg_end_q)
                                     || $past(event_pop && !event_has_msg))
  `HW_ASSERT(ScanRegKnown_A, reg_hit |-> !$isunknown(reg_req_i))
  `HW_ASSERT(ScanNoShiftAtStart_A, !(run_start && shifted))
  `HW_ASSERT(ScanBeatWhenFree_A, beat_pending_q && msg_free |-> beat_load)
  `HW_ASSERT(ScanBeatMessage_A, beat_load |-> msg_d.mtype == MSG_HEARTBEAT && !msg_end_d)
  `HW_ASSERT(ScanCreditInResult_A,
             event_pop && event_has_msg |-> (msg_end_d || msg_credit) == event_head.packet_end)
  `HW_ASSERT(ScanBeatFields_A,
             beat_load |-> (msg_d.tag == '0) && (msg_d.fields == FieldsWidth'(UNIT_SCAN)))
  `HW_ASSERT_KNOWN(ScanMsgValidKnown_A, msg_valid_o)
  `HW_ASSERT_KNOWN(ScanReleaseKnown_A, scan_release_o)
  `HW_ASSERT_KNOWN(ScanReadyKnown_A, scan_ready_o)

`ifndef HW_NO_ASSERT
  // Independent run counters
  logic [31:0] run_shifts_q;
  logic [31:0] run_beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_shifts_q <= '0;
      run_beats_q  <= '0;
    end else if (run_start) begin
      run_shifts_q <= '0;
      run_beats_q  <= '0;
    end else begin
      run_shifts_q <= run_shifts_q + 32'(scan_req_o.shift && scan_rsp_i.ready);
      run_beats_q  <= run_beats_q + 32'(beat_due);
    end
  end

  `HW_ASSERT(ScanBeatPeriod_A, run_beats_q == (run_shifts_q >> $clog2(HeartbeatPeriod)))
`endif

endmodule
