// ============================================================================
// hw_lrc_mailbox.sv  Boot load, spare requests, retry and answers
// ============================================================================

module hw_lrc_mailbox
  import hw_pkg::*;
  import hw_reg_pkg::*;
  import hw_lrc_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                [       CoordWidth-1:0] x_i,
    input  logic                [       CoordWidth-1:0] y_i,
    input  logic                [     ClusterWidth-1:0] cluster_i,
    // RSP stream from NI
    input  logic                                        rsp_valid_i,
    output logic                                        rsp_ready_o,
    input  pkt_flit_t                                   rsp_flit_i,
    // REQ stream to NI
    output logic                                        req_valid_o,
    input  logic                                        req_ready_i,
    output pkt_flit_t                                   req_flit_o,
    // Analysis results
    input  logic                                        result_valid_i,
    output logic                                        result_ready_o,
    input  bira_result_t                                result_i,
    // Entry table
    input  logic                                        free_valid_i,
    input  logic                [  EntryIndexWidth-1:0] free_index_i,
    input  logic                [  EntryCountWidth-1:0] used_i,
    input  logic                                        queued_valid_i,
    input  logic                [  EntryIndexWidth-1:0] queued_index_i,
    input  repair_t                                     queued_repair_i,
    output logic                                        fill_o,
    output lrc_entry_t                                  fill_entry_o,
    output logic                                        update_o,
    output logic                [  EntryIndexWidth-1:0] update_index_o,
    output lrc_entry_state_e                            update_state_o,
    // Settings and commands
    input  logic                                        soft_enable_i,
    input  logic                [RetryTimeoutWidth-1:0] retry_timeout_i,
    input  logic                [  RetryLimitWidth-1:0] retry_limit_i,
    input  logic                                        restart_i,
    output logic                                        restart_ok_o,
    input  logic                                        clear_i,
    // Reports and chain loads
    output logic                                        report_valid_o,
    output lrc_report_fields_t                          report_o,
    input  logic                [ ReportCountWidth-1:0] report_count_i,
    output logic                                        load_req_o,
    output lrc_mailbox_status_t                         status_o
);

  `include "hw_assert.svh"

  // ==========================================================================
  // Inbound answers and boot messages
  // ==========================================================================

  logic awake_q;

  // Ready after first edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awake_q <= 1'b0;
    end else begin
      awake_q <= 1'b1;
    end
  end

  head_t                               rsp_head;
  spare_refuse_fields_t                refuse_fields;
  boot_end_fields_t                    end_fields;
  spare_grant_fields_t                 record_fields;
  logic                                rsp_take;
  logic                                rsp_single;
  logic                                rsp_answer;
  logic                                accept;
  logic                                accept_grant;
  logic                                drop_answer;

  logic                                outstanding_q;
  logic                 [TagWidth-1:0] seq_q;

  assign rsp_head = head_t'(rsp_flit_i.payload);
  assign refuse_fields = spare_refuse_fields_t'(rsp_head.fields);
  assign end_fields = boot_end_fields_t'(rsp_head.fields);
  assign record_fields = spare_grant_fields_t'(rsp_head.fields);

  // An outstanding request keeps a report entry for its answer, so the RSP
  // stream never waits for the report queue.
  assign rsp_ready_o = awake_q;
  assign rsp_take = rsp_valid_i && rsp_ready_o;
  assign rsp_single = rsp_flit_i.head && rsp_flit_i.tail;
  assign rsp_answer = (rsp_head.mtype == MSG_SPARE_GRANT) || (rsp_head.mtype == MSG_SPARE_REFUSE);
  assign accept = rsp_take && rsp_single && rsp_answer && outstanding_q && (rsp_head.tag == seq_q);
  assign accept_grant = accept && (rsp_head.mtype == MSG_SPARE_GRANT);
  assign drop_answer = rsp_take && rsp_single && rsp_answer && !accept;

  // ==========================================================================
  // Report room
  // ==========================================================================

  localparam int unsigned ClaimWidth = ReportCountWidth + 1;
  localparam logic [ClaimWidth-1:0] ClaimLimit = ClaimWidth'(ReportDepth);

  // Report queue claims
  logic [ClaimWidth-1:0] report_claims;
  logic                  room_one;
  logic                  room_two;

  assign report_claims = ClaimWidth'(report_count_i) + ClaimWidth'(outstanding_q);
  assign room_one = (report_claims + ClaimWidth'(1)) <= ClaimLimit;
  assign room_two = (report_claims + ClaimWidth'(2)) <= ClaimLimit;

  // ==========================================================================
  // Boot load
  // ==========================================================================

  logic                   boot_done_q;
  logic                   end_seen_q;
  logic [RecordWidth-1:0] end_count_q;
  logic [RecordWidth-1:0] received_q;
  logic [RecordWidth-1:0] received_next;
  logic                   boot_record;
  logic                   boot_end;
  logic                   boot_finish;
  logic                   boot_short;
  logic                   rsp_error;

  assign received_next = (received_q == '1) ? received_q : received_q + 1'b1;
  assign boot_record   = rsp_take && rsp_single && (rsp_head.mtype == MSG_BOOT_RECORD) &&
                         !boot_done_q;
  assign boot_end      = rsp_take && rsp_single && (rsp_head.mtype == MSG_BOOT_END) &&
                         !boot_done_q && !end_seen_q;

  // The marker may overtake its records, so boot ends on the record count. A
  // marker that finds more records than it carries ends boot at once.
  always_comb begin
    boot_finish = 1'b0;
    boot_short  = 1'b0;
    if (boot_record && end_seen_q && (received_next == end_count_q)) begin
      boot_finish = 1'b1;
    end
    if (boot_end) begin
      if (received_q == end_fields.count) begin
        boot_finish = 1'b1;
      end else if (received_q > end_fields.count) begin
        boot_finish = 1'b1;
        boot_short  = 1'b1;
      end
    end
  end

  // Boot message errors
  always_comb begin
    rsp_error = 1'b0;
    if (rsp_take && rsp_flit_i.head) begin
      if (!rsp_flit_i.tail) begin
        rsp_error = 1'b1;
      end else begin
        unique case (rsp_head.mtype)
          MSG_SPARE_GRANT, MSG_SPARE_REFUSE: rsp_error = 1'b0;
          MSG_BOOT_RECORD:                   rsp_error = boot_done_q || !free_valid_i;
          MSG_BOOT_END:                      rsp_error = boot_done_q || end_seen_q;
          default:                           rsp_error = 1'b1;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_done_q <= 1'b0;
      end_seen_q  <= 1'b0;
      end_count_q <= '0;
      received_q  <= '0;
    end else begin
      if (boot_record) begin
        received_q <= received_next;
      end
      if (boot_end) begin
        end_seen_q  <= 1'b1;
        end_count_q <= end_fields.count;
      end
      if (boot_finish) begin
        boot_done_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Analysis results and request order
  // ==========================================================================

  bira_result_t                       result_q;
  logic         [       NumSlots-1:0] pending_q;
  logic         [       NumSlots-1:0] pending_d;
  logic         [       NumSlots-1:0] enter_q;
  logic         [       NumSlots-1:0] enter_d;
  logic         [       NumSlots-1:0] chosen;
  logic         [EntryCountWidth-1:0] chosen_count;
  logic         [      SlotWidth-1:0] slot;
  repair_t                            slot_repair;
  logic                               result_take;
  logic                               soft_take;
  logic                               soft_no_entry;
  logic                               enter;
  logic                               enter_last;
  logic                               step;
  logic                               step_request;
  logic                               step_no_entry;
  logic                               soft_step;
  logic                               held;
  logic                               expire;
  logic                               req_valid_q;
  logic                               out_soft_q;

  // Requests for reserved entries hold the next result back, soft requests do
  // not. A result never meets an answer or an expiry, so reports stay one a
  // cycle.
  assign held = (pending_q != '0) || (outstanding_q && !out_soft_q);
  assign result_ready_o = awake_q && boot_done_q && !held && (enter_q == '0) && room_two &&
                          !accept && !expire;
  assign result_take = result_valid_i && result_ready_o;

  // Soft result all or nothing
  assign chosen = {result_i.col_en, result_i.row_en};

  always_comb begin
    chosen_count = '0;
    for (int k = 0; k < NumSlots; k++) begin
      chosen_count = chosen_count + EntryCountWidth'(chosen[k]);
    end
  end

  assign soft_take     = result_take && soft_enable_i && !result_i.unrepairable && (chosen != '0);
  assign soft_no_entry = soft_take && (used_i > EntryCountWidth'(LrcEntries) - chosen_count);

  // Lowest pending slot first
  always_comb begin
    slot = '0;
    for (int k = NumSlots - 1; k >= 0; k--) begin
      if (pending_q[k] || enter_q[k]) begin
        slot = SlotWidth'(k);
      end
    end
  end

  always_comb begin
    slot_repair       = '0;
    slot_repair.sram  = result_q.sram;
    slot_repair.kind  = repair_kind_e'(slot[1]);
    slot_repair.spare = slot[0];
    if (slot[1]) begin
      slot_repair.address = RowWidth'(result_q.col[slot[0]]);
    end else begin
      slot_repair.address = result_q.row[slot[0]];
    end
  end

  // One spare at a time
  assign step = !outstanding_q && (pending_q != '0) && !req_valid_q && room_one;
  assign step_request = step && free_valid_i;
  assign step_no_entry = step && !free_valid_i;

  // Soft entries, one a cycle
  assign enter = (enter_q != '0);
  assign enter_last = enter && ((enter_q & (enter_q - NumSlots'(1))) == '0);

  // Soft requests, lowest first
  assign soft_step = !outstanding_q && (pending_q == '0) && !req_valid_q && queued_valid_i &&
                     room_one;

  always_comb begin
    pending_d = pending_q;
    enter_d   = enter_q;
    if (step) begin
      pending_d[slot] = 1'b0;
    end
    if (enter) begin
      enter_d[slot] = 1'b0;
    end
    if (result_take && !result_i.unrepairable) begin
      if (!soft_enable_i) begin
        pending_d = chosen;
      end else if (!soft_no_entry) begin
        enter_d = chosen;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      enter_q   <= '0;
      result_q  <= '0;
    end else begin
      pending_q <= pending_d;
      enter_q   <= enter_d;
      if (result_take) begin
        result_q <= result_i;
      end
    end
  end

  // ==========================================================================
  // Outstanding request and retry timer
  // ==========================================================================

  logic      [  EntryIndexWidth-1:0] reserved_q;
  logic      [        SramWidth-1:0] request_sram_q;
  logic                              stalled_q;
  logic      [RetryTimeoutWidth-1:0] timer_q;
  logic      [RetryTimeoutWidth-1:0] timeout_q;
  logic      [  RetryLimitWidth-1:0] limit_q;
  logic      [  RetryLimitWidth-1:0] retries_q;
  logic                              timer_run_q;
  logic                              handed;
  logic                              restart;
  logic                              resend;
  logic                              limit_reached;
  pkt_flit_t                         req_flit_q;

  assign handed = req_valid_q && req_ready_i;
  assign expire = timer_run_q && (timer_q >= timeout_q);
  assign restart_ok_o = outstanding_q && !accept;
  assign restart = restart_i && restart_ok_o;

  // An answer accepted in the cycle of expiry wins, and a restart replaces the
  // expiry of its cycle. A restart while the packet still waits in the register
  // sends nothing more unless the NI takes it in that cycle.
  assign resend        = (restart && (!req_valid_q || handed)) ||
                         (expire && !accept && !restart && (retries_q < limit_q));
  assign limit_reached = expire && !accept && !restart && (retries_q >= limit_q) && room_one;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q  <= 1'b0;
      out_soft_q     <= 1'b0;
      stalled_q      <= 1'b0;
      seq_q          <= '0;
      reserved_q     <= '0;
      request_sram_q <= '0;
      timer_run_q    <= 1'b0;
      timer_q        <= '0;
      timeout_q      <= RetryTimeoutReset;
      limit_q        <= RetryLimitReset;
      retries_q      <= '0;
    end else begin
      if (step_request) begin
        outstanding_q  <= 1'b1;
        out_soft_q     <= 1'b0;
        reserved_q     <= free_index_i;
        request_sram_q <= result_q.sram;
        retries_q      <= '0;
      end else if (soft_step) begin
        outstanding_q  <= 1'b1;
        out_soft_q     <= 1'b1;
        reserved_q     <= queued_index_i;
        request_sram_q <= queued_repair_i.sram;
        retries_q      <= '0;
      end

      // The timer starts when the NI takes the packet, with the settings of
      // that moment.
      if (handed && outstanding_q && !accept) begin
        timer_run_q <= 1'b1;
        timer_q     <= RetryTimeoutWidth'(1);
        timeout_q   <= retry_timeout_i;
        limit_q     <= retry_limit_i;
      end else if (timer_run_q && !expire) begin
        timer_q <= timer_q + 1'b1;
      end

      if (accept) begin
        outstanding_q <= 1'b0;
        stalled_q     <= 1'b0;
        seq_q         <= seq_q + 1'b1;
        timer_run_q   <= 1'b0;
        retries_q     <= '0;
      end else if (restart) begin
        stalled_q   <= 1'b0;
        timer_run_q <= 1'b0;
        retries_q   <= '0;
      end else if (resend) begin
        timer_run_q <= 1'b0;
        retries_q   <= retries_q + 1'b1;
      end else if (limit_reached) begin
        stalled_q   <= 1'b1;
        timer_run_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // REQ packet register
  // ==========================================================================

  head_t             req_head;
  spare_req_fields_t req_fields;

  always_comb begin
    req_fields         = '0;
    req_fields.cluster = cluster_i;
    req_fields.repair  = step_request ? slot_repair : queued_repair_i;

    req_head           = '0;
    req_head.dst       = '{x: '0, y: '0, port: EP_ALLOC};
    req_head.src       = '{x: x_i, y: y_i, port: EP_CLUSTER};
    req_head.mtype     = MSG_SPARE_REQ;
    req_head.len       = LengthWidth'(1);
    req_head.tag       = seq_q;
    req_head.la_port   = PORT_LOCAL;
    req_head.fields    = req_fields;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_flit_q  <= '0;
    end else begin
      if (step_request || soft_step) begin
        req_valid_q        <= 1'b1;
        req_flit_q.head    <= 1'b1;
        req_flit_q.tail    <= 1'b1;
        req_flit_q.payload <= req_head;
      end else if (resend) begin
        req_valid_q <= 1'b1;
      end else if (handed) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_flit_o  = req_flit_q;

  // ==========================================================================
  // Entry writes and chain loads
  // ==========================================================================

  always_comb begin
    fill_o       = 1'b0;
    fill_entry_o = '0;
    if (boot_record && free_valid_i) begin
      fill_o              = 1'b1;
      fill_entry_o.state  = ENTRY_FUSE;
      fill_entry_o.repair = record_fields.repair;
    end else if (step_request) begin
      fill_o              = 1'b1;
      fill_entry_o.state  = ENTRY_RESERVED;
      fill_entry_o.repair = slot_repair;
    end else if (enter) begin
      fill_o              = 1'b1;
      fill_entry_o.state  = ENTRY_SOFT_QUEUED;
      fill_entry_o.repair = slot_repair;
    end
  end

  // Refused soft entry stays applied
  always_comb begin
    update_o       = accept || soft_step;
    update_index_o = soft_step ? queued_index_i : reserved_q;
    if (soft_step) begin
      update_state_o = ENTRY_SOFT_REQUESTED;
    end else if (accept_grant) begin
      update_state_o = ENTRY_GRANTED;
    end else if (out_soft_q) begin
      update_state_o = ENTRY_SOFT_REFUSED;
    end else begin
      update_state_o = ENTRY_FREE;
    end
  end

  // Soft grants change no chain word
  assign load_req_o = boot_finish || (accept_grant && !out_soft_q) || enter_last;

  // ==========================================================================
  // Reports
  // ==========================================================================

  logic refused;
  logic soft_refused;
  logic unrepairable;

  assign refused      = accept && !accept_grant && !out_soft_q;
  assign soft_refused = accept && !accept_grant && out_soft_q;
  assign unrepairable = result_take && result_i.unrepairable;

  // The sources never meet in one cycle. Boot ends before the first result,
  // answers and expiries need an outstanding request, spare steps need none,
  // and a result waits out the cycles of answers and expiries.
  always_comb begin
    report_valid_o = 1'b1;
    report_o       = '0;
    report_o.seq   = seq_q;
    if (boot_short) begin
      report_o.event_code = LRC_EV_BOOT_COUNT;
    end else if (refused) begin
      report_o.event_code = LRC_EV_REFUSED;
      report_o.sram       = request_sram_q;
      report_o.reason     = refuse_fields.reason;
    end else if (soft_refused) begin
      report_o.event_code = LRC_EV_SOFT_REFUSED;
      report_o.sram       = request_sram_q;
      report_o.reason     = refuse_fields.reason;
    end else if (limit_reached) begin
      report_o.event_code = LRC_EV_RETRY_LIMIT;
      report_o.sram       = request_sram_q;
    end else if (unrepairable) begin
      report_o.event_code = LRC_EV_UNREPAIRABLE;
      report_o.sram       = result_i.sram;
    end else if (step_no_entry) begin
      report_o.event_code = LRC_EV_NO_ENTRY;
      report_o.sram       = result_q.sram;
    end else if (soft_no_entry) begin
      report_o.event_code = LRC_EV_NO_ENTRY;
      report_o.sram       = result_i.sram;
    end else begin
      report_valid_o = 1'b0;
    end
  end

  // ==========================================================================
  // Status and counts
  // ==========================================================================

  logic                       retry_limit_hit_q;
  logic                       protocol_error_q;
  logic                       boot_mismatch_q;
  logic                       no_entry_q;
  logic      [  MaxSrams-1:0] unrepaired_q;
  lrc_last_t                  last_q;
  logic      [CountWidth-1:0] dropped_q;
  logic      [CountWidth-1:0] resends_q;

  // Event wins over clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_limit_hit_q <= 1'b0;
      protocol_error_q  <= 1'b0;
      boot_mismatch_q   <= 1'b0;
      no_entry_q        <= 1'b0;
      unrepaired_q      <= '0;
    end else begin
      if (clear_i) begin
        retry_limit_hit_q <= 1'b0;
        protocol_error_q  <= 1'b0;
        boot_mismatch_q   <= 1'b0;
        no_entry_q        <= 1'b0;
        unrepaired_q      <= '0;
      end
      if (limit_reached) begin
        retry_limit_hit_q <= 1'b1;
      end
      if (rsp_error) begin
        protocol_error_q <= 1'b1;
      end
      if (boot_short) begin
        boot_mismatch_q <= 1'b1;
      end
      if (step_no_entry || soft_no_entry) begin
        no_entry_q <= 1'b1;
      end
      if (refused) begin
        unrepaired_q[request_sram_q] <= 1'b1;
      end
      if (unrepairable || soft_no_entry) begin
        unrepaired_q[result_i.sram] <= 1'b1;
      end
      if (step_no_entry) begin
        unrepaired_q[result_q.sram] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q    <= '0;
      dropped_q <= '0;
      resends_q <= '0;
    end else begin
      if (result_take) begin
        last_q.sram       <= result_i.sram;
        last_q.row_chosen <= result_i.row_en;
        last_q.col_chosen <= result_i.col_en;
        if (result_i.unrepairable) begin
          last_q.verdict <= VERDICT_UNREPAIRABLE;
        end else if ((result_i.row_en != '0) || (result_i.col_en != '0)) begin
          last_q.verdict <= VERDICT_REPAIR;
        end else begin
          last_q.verdict <= VERDICT_NO_FAIL;
        end
      end
      if (drop_answer && (dropped_q != '1)) begin
        dropped_q <= dropped_q + 1'b1;
      end
      if (resend && (resends_q != '1)) begin
        resends_q <= resends_q + 1'b1;
      end
    end
  end

  always_comb begin
    status_o                 = '0;
    status_o.boot_done       = boot_done_q;
    status_o.outstanding     = outstanding_q;
    status_o.requesting      = outstanding_q || (pending_q != '0) || enter;
    status_o.entering        = enter;
    status_o.held            = held;
    status_o.stalled         = stalled_q;
    status_o.retry_limit_hit = retry_limit_hit_q;
    status_o.protocol_error  = protocol_error_q;
    status_o.boot_mismatch   = boot_mismatch_q;
    status_o.no_entry        = no_entry_q;
    status_o.seq             = seq_q;
    status_o.unrepaired      = unrepaired_q;
    status_o.last            = last_q;
    status_o.dropped         = dropped_q;
    status_o.resends         = resends_q;
  end

  logic unused_fields;
  assign unused_fields = ^{rsp_head.dst, rsp_head.src, rsp_head.len, rsp_head.la_port,
                           refuse_fields.zero, refuse_fields.cluster, refuse_fields.repair,
                           end_fields.zero, end_fields.cluster, end_fields.zero_repair,
                           record_fields.zero, record_fields.record, record_fields.cluster,
                           result_q.unrepairable, result_q.row_en, result_q.col_en};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT_HANDSHAKE(LrcReqHandshake_A, req_valid_o, req_ready_i, req_flit_o)
  // The BIRA may withdraw a result that a fence, a power fall or a new run
  // discards, so only the data of a result still offered must hold.
  `HW_ASSERT(LrcResultStable_A, result_valid_i && !result_ready_o |=> !result_valid_i || $stable
                                (result_i))
  `HW_ASSERT(LrcOneOutstanding_A, step_request || soft_step |-> !outstanding_q)
  `HW_ASSERT(LrcOneRequest_A, !(step_request && soft_step))
  `HW_ASSERT(LrcPendingOrEnter_A, (pending_q == '0) || (enter_q == '0))
  `HW_ASSERT(LrcEnterFree_A, enter |-> free_valid_i)
  `HW_ASSERT(LrcEnterNoBoot_A, enter |-> boot_done_q && !boot_record)
  `HW_ASSERT(LrcSoftRoom_A,
             soft_take && !soft_no_entry |-> used_i + chosen_count <= EntryCountWidth'(LrcEntries))
  `HW_ASSERT(LrcStalledOutstanding_A, stalled_q |-> outstanding_q)
  `HW_ASSERT(LrcAcceptTag_A, accept |-> outstanding_q && rsp_head.tag == seq_q)
  `HW_ASSERT(LrcReportRoom_A, report_valid_o |-> report_count_i < ReportCountWidth'(ReportDepth))
  `HW_ASSERT(LrcReportClaims_A, report_claims <= ClaimLimit)
  `HW_ASSERT(LrcReportOneSource_A, $onehot0({boot_short, refused, soft_refused, limit_reached,
                                             unrepairable, step_no_entry, soft_no_entry}))
  `HW_ASSERT(LrcRequestsAfterBoot_A, step || soft_step |-> boot_done_q)
  `HW_ASSERT(LrcTimerOutstanding_A, timer_run_q |-> outstanding_q && !req_valid_q)
  `HW_ASSERT(LrcReqFlitSingle_A, req_valid_o |-> req_flit_o.head && req_flit_o.tail)
  `HW_ASSERT(LrcBootCount_A, boot_finish |-> !boot_done_q)
  `HW_ASSERT_KNOWN(LrcRspReadyKnown_A, rsp_ready_o)
  `HW_ASSERT_KNOWN(LrcReqValidKnown_A, req_valid_o)

endmodule
