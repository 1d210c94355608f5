// ============================================================================
// hw_scanhost_issue.sv  Scan packet unpacker and shift sequencer
// ============================================================================

module hw_scanhost_issue
  import hw_pkg::*;
  import hw_scanhost_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        abort_i,
    // Flits from input queue
    input  logic                        flit_valid_i,
    output logic                        flit_ready_o,
    input  pkt_flit_t                   flit_i,
    // Event room, pipeline empty
    input  logic                        room_i,
    input  logic                        drained_i,
    // Scan port
    output scan_req_t                   scan_req_o,
    input  logic                        scan_ready_i,
    // To the compare pipeline
    output logic                        op_valid_o,
    output scan_op_t                    op_o,
    output logic        [NumChains-1:0] expected_o,
    output logic        [NumChains-1:0] mask_o,
    output logic                        op_pending_o,
    // Set-up answers to events
    output logic                        setup_valid_o,
    output scan_event_t                 setup_event_o,
    output logic                        run_start_o,
    output logic                        run_active_o,
    output logic                        waiting_o,
    // Shift taken
    output logic                        shifted_o
);

  `include "hw_assert.svh"

  // ==========================================================================
  // State
  // ==========================================================================

  scan_issue_t issue_q, issue_d;

  logic at_head_q, at_head_d;
  logic packet_data_q, packet_data_d;
  logic packet_error_q, packet_error_d;
  logic packet_quiet_q, packet_quiet_d;
  logic [TagWidth-1:0] packet_tag_q, packet_tag_d;

  logic run_active_q, run_active_d;
  logic capture_pending_q, capture_pending_d;
  logic [ChainLengthWidth-1:0] length_m1_q, length_m1_d;
  logic [PatternWidth-1:0] patterns_q, patterns_d;
  logic [ChainLengthWidth-1:0] cell_q, cell_d;
  logic [PatternWidth-1:0] window_q, window_d;
  logic [TagWidth-1:0] run_tag_q, run_tag_d;

  // ==========================================================================
  // Issue register handshake
  // ==========================================================================

  logic port_op;
  logic port_fire;
  logic marker_fire;
  logic issue_free;

  assign port_op      = (issue_q.kind == ISSUE_SHIFT) || (issue_q.kind == ISSUE_CAPTURE);
  assign port_fire    = port_op && scan_ready_i && !abort_i;
  assign marker_fire  = (issue_q.kind == ISSUE_MARKER);
  assign issue_free   = (issue_q.kind == ISSUE_NONE) || port_fire || marker_fire;

  assign op_valid_o   = marker_fire || (port_fire && (issue_q.kind == ISSUE_SHIFT));
  assign op_o         = issue_q.op;
  assign expected_o   = issue_q.expected;
  assign mask_o       = issue_q.mask;
  assign op_pending_o = (issue_q.kind == ISSUE_SHIFT) || (issue_q.kind == ISSUE_MARKER);
  assign shifted_o    = port_fire && (issue_q.kind == ISSUE_SHIFT);

  // Idle port by default
  always_comb begin
    scan_req_o         = '0;
    scan_req_o.shift   = (issue_q.kind == ISSUE_SHIFT) && !abort_i;
    scan_req_o.capture = (issue_q.kind == ISSUE_CAPTURE) && !abort_i;
    if (scan_req_o.shift) begin
      scan_req_o.data = issue_q.stimulus;
    end
  end

  // ==========================================================================
  // Unpack and sequence
  // ==========================================================================

  scan_slice_t        slice;
  head_t              head;
  scan_setup_fields_t setup;
  logic               setup_ok;
  logic               window_end;
  logic               run_last;

  assign slice      = scan_slice_t'(flit_i.payload);
  assign head       = head_t'(flit_i.payload);
  assign setup      = scan_setup_fields_t'(head.fields);
  assign window_end = (cell_q == '0);
  assign run_last   = window_end && (window_q == patterns_q);
  assign setup_ok   = (setup.patterns != '0);

  function automatic scan_issue_t marker(logic error, logic [TagWidth-1:0] tag);
    scan_issue_t entry;
    entry               = '0;
    entry.kind          = ISSUE_MARKER;
    entry.op.packet_end = 1'b1;
    entry.op.error      = error;
    entry.op.tag        = tag;
    return entry;
  endfunction

  always_comb begin
    issue_d           = issue_q;
    at_head_d         = at_head_q;
    packet_data_d     = packet_data_q;
    packet_error_d    = packet_error_q;
    packet_quiet_d    = packet_quiet_q;
    packet_tag_d      = packet_tag_q;
    run_active_d      = run_active_q;
    capture_pending_d = capture_pending_q;
    length_m1_d       = length_m1_q;
    patterns_d        = patterns_q;
    cell_d            = cell_q;
    window_d          = window_q;
    run_tag_d         = run_tag_q;

    flit_ready_o      = 1'b0;
    setup_valid_o     = 1'b0;
    setup_event_o     = '0;
    run_start_o       = 1'b0;

    if (issue_free) begin
      issue_d.kind = ISSUE_NONE;
    end

    if (abort_i) begin
      // Shifts and captures are withdrawn, but a packet end still travels.
      if (port_op) begin
        issue_d = issue_q.op.packet_end ? marker(1'b0, issue_q.op.tag) : '0;
      end
      run_active_d      = 1'b0;
      capture_pending_d = 1'b0;
      if (!at_head_q) begin
        packet_quiet_d = 1'b1;
      end
    end

    // Capture between windows
    if (capture_pending_q && !abort_i) begin
      if (issue_free) begin
        issue_d.kind      = ISSUE_CAPTURE;
        issue_d.stimulus  = '0;
        issue_d.expected  = '0;
        issue_d.mask      = '0;
        issue_d.op        = '0;
        capture_pending_d = 1'b0;
      end
    end else if (flit_valid_i && at_head_q) begin
      // Head flit
      if (head.mtype == MSG_SCAN_SETUP) begin
        // Set-up waits for drain
        if ((issue_q.kind == ISSUE_NONE) && drained_i && room_i) begin
          flit_ready_o             = 1'b1;
          setup_valid_o            = 1'b1;
          setup_event_o.tag        = head.tag;
          setup_event_o.packet_end = flit_i.tail;
          if (abort_i) begin
            setup_event_o.kind   = EVENT_COMPL;
            setup_event_o.status = STATUS_ABORTED;
          end else if (run_active_q || !setup_ok) begin
            setup_event_o.kind   = EVENT_COMPL;
            setup_event_o.status = STATUS_ERROR;
          end
          if (!abort_i) begin
            run_active_d = setup_ok;
            run_start_o  = 1'b1;
          end
          length_m1_d       = setup.length_m1;
          patterns_d        = setup.patterns;
          cell_d            = setup.length_m1;
          window_d          = '0;
          run_tag_d         = head.tag;
          capture_pending_d = 1'b0;
          at_head_d         = flit_i.tail;
          packet_data_d     = 1'b0;
          packet_error_d    = 1'b0;
          packet_quiet_d    = 1'b0;
          packet_tag_d      = head.tag;
        end
      end else begin
        // Data or dropped unknown
        if (!flit_i.tail || (issue_free && room_i)) begin
          flit_ready_o   = 1'b1;
          at_head_d      = flit_i.tail;
          packet_data_d  = (head.mtype == MSG_SCAN_DATA);
          packet_error_d = (head.mtype != MSG_SCAN_DATA) || !run_active_q || abort_i;
          packet_quiet_d = 1'b0;
          packet_tag_d   = head.tag;
          if (flit_i.tail) begin
            issue_d = marker(packet_error_d, head.tag);
          end
        end
      end
    end else if (flit_valid_i) begin
      // Slice flit
      if (packet_data_q && run_active_q && !abort_i) begin
        if (issue_free && room_i) begin
          flit_ready_o          = 1'b1;
          at_head_d             = flit_i.tail;
          issue_d.kind          = ISSUE_SHIFT;
          issue_d.stimulus      = slice.stimulus;
          issue_d.op.compare    = (window_q != '0);
          issue_d.op.window_end = window_end;
          issue_d.op.cell_index = cell_q;
          issue_d.expected      = slice.expected;
          issue_d.mask          = slice.mask;
          issue_d.op.packet_end = flit_i.tail;
          issue_d.op.error      = 1'b0;
          issue_d.op.tag        = run_tag_q;
          cell_d                = window_end ? length_m1_q : cell_q - 1'b1;
          if (window_end) begin
            window_d          = window_q + 1'b1;
            run_active_d      = !run_last;
            capture_pending_d = !run_last;
          end
        end
      end else begin
        // Outside a run
        if (!flit_i.tail || (issue_free && room_i)) begin
          flit_ready_o = 1'b1;
          at_head_d    = flit_i.tail;
          if (packet_data_q && !packet_quiet_d) begin
            packet_error_d = 1'b1;
          end
          if (flit_i.tail) begin
            issue_d = marker(packet_error_d && !packet_quiet_d, packet_tag_q);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q           <= '0;
      at_head_q         <= 1'b1;
      packet_data_q     <= 1'b0;
      packet_error_q    <= 1'b0;
      packet_quiet_q    <= 1'b0;
      packet_tag_q      <= '0;
      run_active_q      <= 1'b0;
      capture_pending_q <= 1'b0;
      length_m1_q       <= '0;
      patterns_q        <= '0;
      cell_q            <= '0;
      window_q          <= '0;
      run_tag_q         <= '0;
    end else begin
      issue_q           <= issue_d;
      at_head_q         <= at_head_d;
      packet_data_q     <= packet_data_d;
      packet_error_q    <= packet_error_d;
      packet_quiet_q    <= packet_quiet_d;
      packet_tag_q      <= packet_tag_d;
      run_active_q      <= run_active_d;
      capture_pending_q <= capture_pending_d;
      length_m1_q       <= length_m1_d;
      patterns_q        <= patterns_d;
      cell_q            <= cell_d;
      window_q          <= window_d;
      run_tag_q         <= run_tag_d;
    end
  end

  // Ignored fields
  logic unused_fields;
  assign unused_fields = ^{flit_i.head, slice.spare, head.dst, head.src, head.len, head.la_port,
                           setup.zero};

  assign run_active_o = run_active_q;
  assign waiting_o = run_active_q && !capture_pending_q && !flit_valid_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT(ScanShiftCaptureExclusive_A, !(scan_req_o.shift && scan_req_o.capture))
  `HW_ASSERT(ScanIdleData_A, !scan_req_o.shift |-> scan_req_o.data == '0)
  `HW_ASSERT(ScanIdleInAbort_A, abort_i |-> !scan_req_o.shift && !scan_req_o.capture)
  `HW_ASSERT(ScanOfferHeld_A, port_op && !scan_ready_i && !abort_i |=> issue_q == $past(issue_q))
  `HW_ASSERT(ScanCellInRange_A, run_active_q |-> cell_q <= length_m1_q)
  `HW_ASSERT(ScanWindowInRange_A, run_active_q |-> window_q <= patterns_q)
  `HW_ASSERT(ScanSetupOnDrained_A, setup_valid_o |-> drained_i && issue_q.kind == ISSUE_NONE)
  `HW_ASSERT(ScanCaptureAfterWindow_A, scan_req_o.capture |-> !capture_pending_q)
  `HW_ASSERT(ScanFlitKnown_A, flit_valid_i |-> !$isunknown(flit_i))
  `HW_ASSERT(ScanHeadFlag_A, flit_valid_i |-> flit_i.head == at_head_q)
  `HW_ASSERT_KNOWN(ScanShiftKnown_A, scan_req_o.shift)
  `HW_ASSERT_KNOWN(ScanCaptureKnown_A, scan_req_o.capture)

endmodule
