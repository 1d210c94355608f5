// ============================================================================
// tb_lrc.sv  Local repair cache unit testbench
// ============================================================================

module tb_lrc #(
    parameter int unsigned Srams = hw_pkg::SmallSrams
);

  import hw_pkg::*;
  import hw_reg_pkg::*;

  localparam longint unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned QuietBound = 40_000;
  localparam int unsigned RspStallLimit = 32;
  localparam logic [CoordWidth-1:0] OwnX = 2'd1;
  localparam logic [CoordWidth-1:0] OwnY = 2'd1;
  localparam logic [ClusterWidth-1:0] OwnCluster = 4'd3;
  localparam logic [RegAddrWidth-1:0] LrcBase = 12'h300;
  localparam int unsigned ChainBits = Srams * RepairWordWidth;

  // ==========================================================================
  // Clock, reset, power and the unit
  // ==========================================================================

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  logic pwr = 1'b1;
  logic [1:0] pwr_sync = 2'b11;
  logic pwr_ok;

  always #5 clk_i = !clk_i;

  // The unit sees power through a two-flop synchronizer
  always @(posedge clk_i) pwr_sync <= {pwr_sync[0], pwr};
  assign pwr_ok = pwr_sync[1];

  logic                 cmd_valid;
  logic                 cmd_ready;
  cmd_t                 cmd;
  logic                 msg_valid;
  logic                 msg_ready;
  msg_t                 msg;
  reg_req_t             reg_req;
  reg_rsp_t             reg_rsp;
  logic                 rsp_valid;
  logic                 rsp_ready;
  pkt_flit_t            rsp_flit;
  logic                 req_valid;
  logic                 req_ready;
  pkt_flit_t            req_flit;
  logic [SramWidth-1:0] bira_sram;
  logic [3:0]           spare_used;
  logic                 result_valid;
  logic                 result_ready;
  bira_result_t         result;
  logic                 lrc_busy;
  logic                 bira_discard;
  logic                 bira_busy;
  repair_req_t          repair_req;
  repair_req_t          chain_req;
  logic                 repair_data;
  logic                 chain_loaded;
  logic                 repair_ready;
  logic                 mbist_run = 1'b0;
  logic                 report_credit = 1'b0;

  hw_lrc #(
      .Srams(Srams)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .x_i           (OwnX),
      .y_i           (OwnY),
      .cluster_i     (OwnCluster),
      .cmd_valid_i   (cmd_valid),
      .cmd_ready_o   (cmd_ready),
      .cmd_i         (cmd),
      .msg_valid_o   (msg_valid),
      .msg_ready_i   (msg_ready),
      .msg_o         (msg),
      .reg_req_i     (reg_req),
      .reg_rsp_o     (reg_rsp),
      .rsp_valid_i   (rsp_valid),
      .rsp_ready_o   (rsp_ready),
      .rsp_flit_i    (rsp_flit),
      .req_valid_o   (req_valid),
      .req_ready_i   (req_ready),
      .req_flit_o    (req_flit),
      .pwr_ok_i      (pwr_ok),
      .bira_sram_i   (bira_sram),
      .spare_used_o  (spare_used),
      .result_valid_i(result_valid),
      .result_ready_o(result_ready),
      .result_i      (result),
      .lrc_busy_o    (lrc_busy),
      .bira_discard_i(bira_discard),
      .bira_busy_i   (bira_busy),
      .repair_req_o  (repair_req),
      .repair_data_i (repair_data),
      .chain_loaded_o(chain_loaded),
      .repair_ready_o(repair_ready),
      .mbist_run_i   (mbist_run),
      .report_credit_i(report_credit)
  );

  // The tile holds the chain pins at zero while power is low
  assign chain_req = pwr_ok ? repair_req : '0;

  hw_repair_chain_model #(
      .Srams(Srams)
  ) u_chain (
      .clk_i        (clk_i),
      .pwr_i        (pwr),
      .repair_req_i (chain_req),
      .repair_data_o(repair_data)
  );

  // ==========================================================================
  // Failure bookkeeping
  // ==========================================================================

  string           test_name = "lrc";
  string           phase = "start";
  int unsigned     failures = 0;
  longint unsigned cycle = 0;

  // The first failure ends the test, so its line is the final one in both simulators
  function automatic void fail(string reason);
    failures++;
    if (failures > 1) return;
    $display("FAIL %s: %s: %s", test_name, phase, reason);
    $error("%s: %s", phase, reason);
    $finish;
  endfunction

  always @(posedge clk_i) begin
    cycle++;
    if (cycle > WatchdogCycles) fail("watchdog expired");
    if (u_chain.errors != 0) fail(u_chain.last_error);
  end

  // ==========================================================================
  // Reference state of the cache
  // ==========================================================================

  typedef struct packed {
    repair_t          repair;
    lrc_entry_state_e state;
  } entry_t;

  typedef struct packed {
    lrc_event_e           event_code;
    logic [SramWidth-1:0] sram;
    logic [7:0]           seq;
    logic [2:0]           reason;
  } report_t;

  entry_t      entries[LrcEntries];
  int unsigned entries_version = 0;
  repair_t     pending[$];
  report_t     reports_expected[$];
  report_t     reports_seen[$];
  bit          boot_done;
  bit          end_seen;
  int unsigned boot_count;
  int unsigned records_seen;
  bit          outstanding;
  bit          out_soft;
  bit          soft_enable;
  repair_t     out_repair;
  logic [7:0]  seq;
  bit          busy;
  bit          protocol_error;
  bit          boot_mismatch;
  bit          retry_limit_hit;
  bit          no_entry;
  logic [63:0] unrepaired;
  int unsigned dropped;
  int unsigned resends;
  int unsigned discards;
  logic [31:0] last_word;
  int unsigned retry_timeout;
  int unsigned retry_limit;

  // Request timing of the outstanding request
  longint unsigned last_send;
  int unsigned     retries;
  bit              limit_reached;
  bit              restart_sent;

  task automatic reset_reference();
    foreach (entries[i]) entries[i] = '0;
    entries_version++;
    pending.delete();
    reports_expected.delete();
    reports_seen.delete();
    boot_done       = 1'b0;
    end_seen        = 1'b0;
    boot_count      = 0;
    records_seen    = 0;
    outstanding     = 1'b0;
    out_soft        = 1'b0;
    soft_enable     = 1'b0;
    out_repair      = '0;
    seq             = 8'h00;
    busy            = 1'b0;
    protocol_error  = 1'b0;
    boot_mismatch   = 1'b0;
    retry_limit_hit = 1'b0;
    no_entry        = 1'b0;
    unrepaired      = '0;
    dropped         = 0;
    resends         = 0;
    discards        = 0;
    last_word       = '0;
    retry_timeout   = 1024;
    retry_limit     = 3;
    retries         = 0;
    limit_reached   = 1'b0;
    restart_sent    = 1'b0;
  endtask

  function automatic int unsigned saturate(int unsigned value, int unsigned limit);
    return (value > limit) ? limit : value;
  endfunction

  function automatic void expect_report(lrc_event_e event_code, int unsigned sram,
                                        logic [7:0] report_seq, logic [2:0] reason);
    report_t report;
    report.event_code = event_code;
    report.sram       = SramWidth'(sram);
    report.seq        = report_seq;
    report.reason     = reason;
    reports_expected.push_back(report);
  endfunction

  function automatic int entry_of(repair_t repair, lrc_entry_state_e state);
    foreach (entries[i]) if (entries[i].repair == repair && entries[i].state == state) return i;
    return -1;
  endfunction

  // A new repair takes the lowest free entry
  function automatic int free_entry();
    foreach (entries[i]) if (entries[i].state == ENTRY_FREE) return i;
    return -1;
  endfunction

  function automatic int unsigned entries_used();
    int unsigned count;
    count = 0;
    foreach (entries[i]) if (entries[i].state != ENTRY_FREE) count++;
    return count;
  endfunction

  // Chosen spares of one SRAM, in the order they are requested
  function automatic void spares_of(bira_result_t chosen, ref repair_t list[$]);
    for (int k = 0; k < SparesPerKind; k++) begin
      if (chosen.row_en[k]) begin
        repair_t repair;
        repair.sram    = chosen.sram;
        repair.kind    = REPAIR_ROW;
        repair.spare   = 1'(k);
        repair.address = chosen.row[k];
        list.push_back(repair);
      end
    end
    for (int k = 0; k < SparesPerKind; k++) begin
      if (chosen.col_en[k]) begin
        repair_t repair;
        repair.sram    = chosen.sram;
        repair.kind    = REPAIR_COL;
        repair.spare   = 1'(k);
        repair.address = {2'b00, chosen.col[k]};
        list.push_back(repair);
      end
    end
  endfunction

  // Next chosen spare: an entry is set aside and a request becomes due. With
  // no spare pending, the lowest soft queued entry is requested.
  function automatic void next_spare();
    while (!outstanding && pending.size() != 0) begin
      repair_t repair;
      int      index;
      repair = pending.pop_front();
      index  = free_entry();
      if (index < 0) begin
        no_entry = 1'b1;
        unrepaired[repair.sram] = 1'b1;
        expect_report(LRC_EV_NO_ENTRY, repair.sram, seq, '0);
        continue;
      end
      entries[index].repair = repair;
      entries[index].state  = ENTRY_RESERVED;
      outstanding   = 1'b1;
      out_soft      = 1'b0;
      out_repair    = repair;
      retries       = 0;
      limit_reached = 1'b0;
      last_send     = 0;
    end
    if (!outstanding && pending.size() == 0) begin
      foreach (entries[i]) begin
        if (entries[i].state == ENTRY_SOFT_QUEUED) begin
          entries[i].state = ENTRY_SOFT_REQUESTED;
          entries_version++;
          outstanding   = 1'b1;
          out_soft      = 1'b1;
          out_repair    = entries[i].repair;
          retries       = 0;
          limit_reached = 1'b0;
          last_send     = 0;
          break;
        end
      end
    end
    busy = (pending.size() != 0) || (outstanding && !out_soft);
  endfunction

  function automatic bit applied(lrc_entry_state_e state);
    return state != ENTRY_FREE && state != ENTRY_RESERVED;
  endfunction

  function automatic void take_result(bira_result_t chosen);
    repair_t list[$];
    spares_of(chosen, list);
    last_word = '0;
    last_word[5:0] = chosen.sram;
    last_word[9:8] = chosen.row_en;
    last_word[11:10] = chosen.col_en;
    if (chosen.unrepairable) begin
      last_word[7:6] = 2'd3;
      unrepaired[chosen.sram] = 1'b1;
      expect_report(LRC_EV_UNREPAIRABLE, chosen.sram, seq, '0);
      return;
    end
    if (list.size() == 0) begin
      last_word[7:6] = 2'd1;
      return;
    end
    last_word[7:6] = 2'd2;
    if (soft_enable) begin
      // A soft result is entered whole, lowest free entries first, or not at all
      if (LrcEntries - entries_used() < list.size()) begin
        no_entry = 1'b1;
        unrepaired[chosen.sram] = 1'b1;
        expect_report(LRC_EV_NO_ENTRY, chosen.sram, seq, '0);
        return;
      end
      foreach (list[k]) begin
        int index;
        index = free_entry();
        entries[index].repair = list[k];
        entries[index].state  = ENTRY_SOFT_QUEUED;
      end
      entries_version++;
      next_spare();
      return;
    end
    pending = list;
    next_spare();
  endfunction

  // ==========================================================================
  // Chain expectation
  // ==========================================================================

  function automatic repair_word_t expected_word(int unsigned sram);
    repair_word_t word;
    word = '0;
    foreach (entries[i]) begin
      repair_t repair;
      repair = entries[i].repair;
      if (!applied(entries[i].state)) continue;
      if (repair.sram != SramWidth'(sram)) continue;
      // Of two entries for one spare the lower one is used
      if (repair.kind == REPAIR_ROW && repair.spare == 1'b0) begin
        if (!word.row0_en) word.row0 = repair.address;
        word.row0_en = 1'b1;
      end else if (repair.kind == REPAIR_ROW) begin
        if (!word.row1_en) word.row1 = repair.address;
        word.row1_en = 1'b1;
      end else if (repair.spare == 1'b0) begin
        if (!word.col0_en) word.col0 = repair.address[PhysColWidth-1:0];
        word.col0_en = 1'b1;
      end else begin
        if (!word.col1_en) word.col1 = repair.address[PhysColWidth-1:0];
        word.col1_en = 1'b1;
      end
    end
    return word;
  endfunction

  function automatic logic [3:0] expected_used(int unsigned sram);
    logic [3:0] used;
    used = '0;
    foreach (entries[i]) begin
      if (entries[i].state == ENTRY_FREE || entries[i].repair.sram != SramWidth'(sram)) continue;
      used[{entries[i].repair.kind, entries[i].repair.spare}] = 1'b1;
    end
    return used;
  endfunction

  // ==========================================================================
  // Mailbox packets
  // ==========================================================================

  function automatic pkt_flit_t rsp_packet(msg_type_e mtype, logic [7:0] tag,
                                           logic [31:0] fields);
    head_t     head;
    pkt_flit_t flit;
    head            = '0;
    head.dst.x      = OwnX;
    head.dst.y      = OwnY;
    head.dst.port   = EP_CLUSTER;
    head.src.port   = EP_ALLOC;
    head.mtype      = mtype;
    head.len        = 4'd1;
    head.tag        = tag;
    head.fields     = fields;
    flit.head       = 1'b1;
    flit.tail       = 1'b1;
    flit.payload    = head;
    return flit;
  endfunction

  function automatic pkt_flit_t grant_packet(logic [7:0] tag, repair_t repair,
                                             int unsigned record);
    spare_grant_fields_t fields;
    fields         = '0;
    fields.record  = RecordWidth'(record);
    fields.cluster = OwnCluster;
    fields.repair  = repair;
    return rsp_packet(MSG_SPARE_GRANT, tag, fields);
  endfunction

  function automatic pkt_flit_t refuse_packet(logic [7:0] tag, repair_t repair,
                                              refuse_reason_e reason);
    spare_refuse_fields_t fields;
    fields         = '0;
    fields.reason  = reason;
    fields.cluster = OwnCluster;
    fields.repair  = repair;
    return rsp_packet(MSG_SPARE_REFUSE, tag, fields);
  endfunction

  function automatic pkt_flit_t record_packet(repair_t repair, int unsigned record);
    spare_grant_fields_t fields;
    fields         = '0;
    fields.record  = RecordWidth'(record);
    fields.cluster = OwnCluster;
    fields.repair  = repair;
    return rsp_packet(MSG_BOOT_RECORD, 8'h00, fields);
  endfunction

  function automatic pkt_flit_t end_packet(int unsigned count);
    boot_end_fields_t fields;
    fields         = '0;
    fields.count   = RecordWidth'(count);
    fields.cluster = OwnCluster;
    return rsp_packet(MSG_BOOT_END, 8'h00, fields);
  endfunction

  function automatic repair_t make_repair(int unsigned sram, bit column, int unsigned spare,
                                          int unsigned address);
    repair_t repair;
    repair.sram    = SramWidth'(sram);
    repair.kind    = column ? REPAIR_COL : REPAIR_ROW;
    repair.spare   = 1'(spare);
    repair.address = column ? RowWidth'(address % 256) : RowWidth'(address);
    return repair;
  endfunction

  // ==========================================================================
  // RSP stream: the testbench's allocator network interface
  // ==========================================================================

  pkt_flit_t   rsp_fifo[$];
  int unsigned rsp_rate = 100;
  bit          rsp_preload = 1'b0;
  pkt_flit_t   rsp_preload_flit;
  int unsigned rsp_stall = 0;

  function automatic void rsp_push(pkt_flit_t flit);
    rsp_fifo.push_back(flit);
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_valid <= rsp_preload;
      rsp_flit  <= rsp_preload_flit;
    end else begin
      if (!rsp_valid || rsp_ready) begin
        if (rsp_fifo.size() != 0 && $urandom_range(99) < rsp_rate) begin
          rsp_valid <= 1'b1;
          rsp_flit  <= rsp_fifo.pop_front();
        end else begin
          rsp_valid <= 1'b0;
          rsp_flit  <= pkt_flit_t'({$urandom, $urandom, $urandom});
        end
      end
      rsp_preload <= 1'b0;
    end
  end

  // The cache's answer to every mailbox message
  task automatic receive_rsp(pkt_flit_t flit);
    head_t head;
    head = flit.payload;
    unique case (head.mtype)
      MSG_BOOT_RECORD: begin
        spare_grant_fields_t fields;
        int                  index;
        fields = head.fields;
        if (boot_done) begin
          protocol_error = 1'b1;
        end else begin
          // A record that finds no free entry is dropped but still counts
          index = free_entry();
          if (index < 0) begin
            protocol_error = 1'b1;
          end else begin
            entries[index].repair = fields.repair;
            entries[index].state  = ENTRY_FUSE;
            entries_version++;
          end
          records_seen++;
          check_boot_end();
        end
      end
      MSG_BOOT_END: begin
        boot_end_fields_t fields;
        fields = head.fields;
        if (boot_done || end_seen) begin
          protocol_error = 1'b1;
        end else begin
          end_seen   = 1'b1;
          boot_count = fields.count;
          check_boot_end();
        end
      end
      MSG_SPARE_GRANT, MSG_SPARE_REFUSE: begin
        if (!outstanding || head.tag != seq) begin
          dropped++;
        end else begin
          int index;
          index = entry_of(out_repair, out_soft ? ENTRY_SOFT_REQUESTED : ENTRY_RESERVED);
          if (index < 0) begin
            fail($sformatf("no entry for the answered repair %05h", out_repair));
          end else if (head.mtype == MSG_SPARE_GRANT) begin
            entries[index].state = ENTRY_GRANTED;
            entries_version++;
          end else if (out_soft) begin
            spare_refuse_fields_t fields;
            fields = head.fields;
            entries[index].state = ENTRY_SOFT_REFUSED;
            entries_version++;
            expect_report(LRC_EV_SOFT_REFUSED, out_repair.sram, seq, fields.reason);
          end else begin
            spare_refuse_fields_t fields;
            fields = head.fields;
            entries[index] = '0;
            entries_version++;
            unrepaired[out_repair.sram] = 1'b1;
            expect_report(LRC_EV_REFUSED, out_repair.sram, seq, fields.reason);
          end
          outstanding = 1'b0;
          out_soft    = 1'b0;
          seq++;
          next_spare();
        end
      end
      default: protocol_error = 1'b1;
    endcase
  endtask

  function automatic void check_boot_end();
    if (!end_seen) return;
    if (records_seen == boot_count) begin
      boot_done = 1'b1;
    end else if (records_seen > boot_count) begin
      // A marker below the records received ends the boot at once
      boot_done     = 1'b1;
      boot_mismatch = 1'b1;
      expect_report(LRC_EV_BOOT_COUNT, 0, seq, '0);
    end
  endfunction

  // No chain load under an MBIST run
  always @(posedge clk_i) begin
    if (rst_ni && mbist_run && (repair_req.shift || repair_req.update)) begin
      fail("repair chain shifted or updated under an MBIST run");
    end
  end

  // The RSP stream is held only in the first cycle after reset
  logic rsp_awake = 1'b0;

  always @(posedge clk_i) begin
    rsp_awake <= rst_ni;
    if (rst_ni && rsp_awake && !rsp_ready) fail("rsp_ready low after the first cycle out of reset");
    if (rst_ni && rsp_valid && rsp_ready) receive_rsp(rsp_flit);
    if (rst_ni && rsp_valid && !rsp_ready) begin
      rsp_stall++;
      if (rsp_stall > RspStallLimit) fail("rsp_ready low for too long");
    end else begin
      rsp_stall = 0;
    end
  end

  // ==========================================================================
  // REQ stream and the allocator model
  // ==========================================================================

  typedef enum int unsigned {
    ALLOC_SILENT,
    ALLOC_GRANT,
    ALLOC_REFUSE
  } alloc_mode_e;

  typedef struct {
    longint unsigned due;
    pkt_flit_t       flit;
  } answer_t;

  alloc_mode_e    alloc_mode = ALLOC_GRANT;
  int unsigned    alloc_latency = 20;
  refuse_reason_e alloc_reason = REFUSE_POOL;
  int unsigned    req_rate = 100;
  answer_t        answers[$];
  logic [7:0]     alloc_last_tag;
  bit             alloc_answer_valid;
  pkt_flit_t      alloc_answer;
  int unsigned    alloc_records;
  int unsigned    requests_seen;
  head_t          last_request;
  logic           req_valid_before = 1'b0;
  longint unsigned req_rise;

  function automatic void reset_allocator();
    answers.delete();
    alloc_last_tag     = 8'hFF;
    alloc_answer_valid = 1'b0;
    alloc_records      = 0;
  endfunction

  function automatic void schedule(pkt_flit_t flit, int unsigned delay);
    answer_t answer;
    answer.due  = cycle + delay;
    answer.flit = flit;
    answers.push_back(answer);
  endfunction

  // Classification by sequence number as the allocator does it
  function automatic void allocate(head_t head);
    spare_req_fields_t fields;
    fields = head.fields;
    if (alloc_mode == ALLOC_SILENT) return;
    if (head.tag == alloc_last_tag + 8'd1) begin
      alloc_last_tag = head.tag;
      alloc_answer_valid = 1'b1;
      if (alloc_mode == ALLOC_GRANT) begin
        alloc_answer = grant_packet(head.tag, fields.repair, alloc_records);
        alloc_records++;
      end else begin
        alloc_answer = refuse_packet(head.tag, fields.repair, alloc_reason);
      end
      schedule(alloc_answer, alloc_latency);
    end else if (head.tag == alloc_last_tag && alloc_answer_valid) begin
      schedule(alloc_answer, alloc_latency);
    end
  endfunction

  always @(posedge clk_i) begin
    for (int i = 0; i < answers.size(); i++) begin
      if (answers[i].due <= cycle) begin
        rsp_push(answers[i].flit);
        answers.delete(i);
        i--;
      end
    end
  end

  always @(posedge clk_i) begin
    req_ready <= rst_ni && ($urandom_range(99) < req_rate);
  end

  // The expiry at the retry limit needs room for one report beside the
  // claim of its request in the three-entry queue
  function automatic bit report_room();
    int queued;
    queued = reports_expected.size() - reports_seen.size();
    if (msg_valid && msg.mtype == MSG_LRC_REPORT) queued--;
    return queued + 2 <= 3;
  endfunction

  // Packet format, order and retry timing of every request
  task automatic receive_req(pkt_flit_t flit);
    head_t             head;
    spare_req_fields_t fields;
    head   = flit.payload;
    fields = head.fields;
    requests_seen++;
    last_request = head;
    if (!flit.head || !flit.tail || head.dst.x != 0 || head.dst.y != 0 ||
        head.dst.port != EP_ALLOC || head.src.x != OwnX || head.src.y != OwnY ||
        head.src.port != EP_CLUSTER || head.mtype != MSG_SPARE_REQ || head.len != 4'd1 ||
        head.la_port != PORT_LOCAL || fields.zero != '0 || fields.cluster != OwnCluster) begin
      fail($sformatf("malformed request %016h head %0b tail %0b", flit.payload, flit.head,
                     flit.tail));
    end
    if (!outstanding) begin
      fail($sformatf("request tag %02h repair %05h with no spare outstanding", head.tag,
                     fields.repair));
    end else if (head.tag != seq || fields.repair != out_repair) begin
      fail($sformatf("request tag %02h repair %05h, want tag %02h repair %05h", head.tag,
                     fields.repair, seq, out_repair));
    end else if (restart_sent) begin
      // RESTART clears the retry count; its resend is counted
      restart_sent  = 1'b0;
      retries       = 0;
      limit_reached = 1'b0;
      resends++;
    end else if (last_send != 0) begin
      if (limit_reached) fail("request sent again after the retry limit");
      retries++;
      resends++;
      if (req_rise < last_send + retry_timeout) begin
        fail($sformatf("request resent %0d cycles after the last, timeout %0d",
                       req_rise - last_send, retry_timeout));
      end
    end
    last_send = cycle;
    allocate(head);
  endtask

  always @(posedge clk_i) begin
    if (req_valid && !req_valid_before) req_rise = cycle;
    req_valid_before <= rst_ni && req_valid && !req_ready;
    if (rst_ni && req_valid && req_ready) receive_req(req_flit);

    // A resend is due at the timeout after the last hand-over
    if (rst_ni && outstanding && last_send != 0 && !req_valid && !limit_reached &&
        cycle > last_send + retry_timeout + 3) begin
      if (retries < retry_limit) begin
        fail($sformatf("no resend %0d cycles after the last request", cycle - last_send));
      end else if (report_room()) begin
        limit_reached   = 1'b1;
        retry_limit_hit = 1'b1;
        expect_report(LRC_EV_RETRY_LIMIT, out_repair.sram, seq, '0);
      end
    end
  end

  // ==========================================================================
  // BIRA side
  // ==========================================================================

  bira_result_t result_fifo[$];
  int unsigned  results_taken;
  head_t        rsp_head;

  assign rsp_head = rsp_flit.payload;

  function automatic void offer_result(bira_result_t chosen);
    result_fifo.push_back(chosen);
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      result_valid <= 1'b0;
    end else if (!result_valid || result_ready) begin
      if (result_fifo.size() != 0) begin
        result_valid <= 1'b1;
        result       <= result_fifo.pop_front();
      end else begin
        result_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && result_valid && result_ready) begin
      if (!boot_done) fail("result taken before the boot finished");
      if (busy) fail("result taken while an earlier result is requested");
      if (rsp_valid && rsp_ready && outstanding && rsp_head.tag == seq &&
          rsp_head.mtype inside {MSG_SPARE_GRANT, MSG_SPARE_REFUSE}) begin
        fail("result taken in the cycle of an accepted answer");
      end
      results_taken++;
      take_result(result);
    end
    if (rst_ni && result_ready && lrc_busy) fail("result_ready high while lrc_busy");
  end

  function automatic bira_result_t make_result(int unsigned sram, logic [1:0] rows,
                                               logic [1:0] cols, bit unrepairable = 1'b0);
    bira_result_t chosen;
    chosen              = '0;
    chosen.sram         = SramWidth'(sram);
    chosen.unrepairable = unrepairable;
    chosen.row_en       = rows;
    chosen.col_en       = cols;
    for (int k = 0; k < SparesPerKind; k++) begin
      chosen.row[k] = RowWidth'($urandom);
      chosen.col[k] = PhysColWidth'($urandom);
    end
    return chosen;
  endfunction

  // ==========================================================================
  // Commands and messages
  // ==========================================================================

  cmd_t        cmd_fifo[$];
  msg_t        compls[$];
  int unsigned msg_rate = 100;
  msg_t        msg_held;
  logic        msg_waiting = 1'b0;

  function automatic void send_cmd(lrc_op_e op, logic [7:0] tag, logic [3:0] raw_op = 4'h0,
                                   bit use_raw = 1'b0);
    cmd_t            command;
    lrc_cmd_fields_t fields;
    fields         = '0;
    fields.op      = use_raw ? lrc_op_e'(raw_op) : op;
    command.mtype  = MSG_LRC_CMD;
    command.tag    = tag;
    command.fields = fields;
    cmd_fifo.push_back(command);
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      cmd_valid <= 1'b0;
    end else if (!cmd_valid || cmd_ready) begin
      if (cmd_fifo.size() != 0) begin
        cmd_valid <= 1'b1;
        cmd       <= cmd_fifo.pop_front();
      end else begin
        cmd_valid <= 1'b0;
        cmd       <= cmd_t'({$urandom, $urandom});
      end
    end
  end

  always @(posedge clk_i) begin
    msg_ready <= rst_ni && ($urandom_range(99) < msg_rate);
  end

  // Controller side of the report credit
  int unsigned     credit_delay_max = 20;
  bit              credit_hold = 1'b0;
  bit              report_in_queue = 1'b0;
  longint unsigned credit_due = 0;

  always @(posedge clk_i) begin
    report_credit <= 1'b0;
    if (!rst_ni) begin
      report_in_queue <= 1'b0;
    end else begin
      if (report_in_queue && !credit_hold && cycle >= credit_due) begin
        report_credit   <= 1'b1;
        report_in_queue <= 1'b0;
      end
      if (msg_valid && msg_ready && msg.mtype == MSG_LRC_REPORT) begin
        if (report_in_queue) fail("second report sent before the credit returned");
        report_in_queue <= 1'b1;
        credit_due      <= cycle + $urandom_range(credit_delay_max);
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && msg_waiting && (!msg_valid || msg != msg_held)) begin
      fail("message dropped or changed before msg_ready");
    end
    msg_waiting <= rst_ni && msg_valid && !msg_ready;
    msg_held    <= msg;
    if (rst_ni && msg_valid && msg_ready) begin
      if (msg.has_data) fail("LRC message with data");
      if (msg.mtype == MSG_COMPL) begin
        compl_fields_t fields;
        fields = msg.fields;
        if (fields.unit != UNIT_LRC || fields.zero != '0 || fields.info != '0) begin
          fail($sformatf("COMPL fields %08h", msg.fields));
        end
        compls.push_back(msg);
      end else if (msg.mtype == MSG_LRC_REPORT) begin
        lrc_report_fields_t fields;
        report_t            report;
        fields = msg.fields;
        if (msg.tag != '0 || fields.zero_hi != '0 || fields.zero_lo != '0) begin
          fail($sformatf("LRC_REPORT tag %02h fields %08h", msg.tag, msg.fields));
        end
        report.event_code = fields.event_code;
        report.sram       = fields.sram;
        report.seq        = fields.seq;
        report.reason     = fields.reason;
        reports_seen.push_back(report);
      end else begin
        fail($sformatf("message type %02h from the LRC", msg.mtype));
      end
    end
  end

  // ==========================================================================
  // Port rules in and out of reset
  // ==========================================================================

  logic pwr_ok_before = 1'b1;
  logic shift_before = 1'b0;
  logic lrc_busy_before = 1'b1;
  logic result_taken_before = 1'b0;
  logic rst_before = 1'b0;

  // lrc_busy before the boot is checked in the boot and register tests only,
  // so the other tests report their own checks
  bit check_boot_busy = 1'b0;
  int unsigned updates;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (rsp_ready || req_valid || msg_valid || cmd_ready || result_ready ||
          repair_req != '0) begin
        fail("a port accepts or offers a transfer in reset");
      end
    end else begin
      if (repair_req.shift && !pwr_ok && !pwr_ok_before) fail("chain shifted while pwr_ok low");
      if (chain_loaded && !pwr_ok && !pwr_ok_before) fail("chain_loaded high while pwr_ok low");
      if (chain_loaded && repair_req.shift && shift_before) fail("chain_loaded high in a load");
      if (pwr_ok && repair_req.update) updates++;
    end
    if (check_boot_busy && rst_ni && !boot_done && !lrc_busy && rst_before) begin
      fail("lrc_busy low before the boot finished");
    end

    // Every spare taken for an earlier result shows once lrc_busy is low
    if (rst_ni && boot_done && !lrc_busy && !lrc_busy_before && !result_taken_before &&
        !(result_valid && result_ready) && (expected_used(bira_sram) & ~spare_used) != '0) begin
      fail($sformatf("spare_used_o %04b for SRAM %0d with lrc_busy low, want %04b", spare_used,
                     bira_sram, expected_used(bira_sram)));
    end
    pwr_ok_before       <= pwr_ok;
    shift_before        <= repair_req.shift;
    lrc_busy_before     <= lrc_busy;
    result_taken_before <= result_valid && result_ready;
    rst_before          <= rst_ni;
  end

  // ==========================================================================
  // Every load
  // ==========================================================================

  // A word may be read before or after an entry changes in mid-load, so each
  // word must match the entries as they stood at some point from a few
  // cycles before the first shift to the update
  localparam int unsigned LoadLead = 8;

  typedef logic [ChainBits-1:0] chain_image_t;

  typedef struct {
    longint unsigned since;
    chain_image_t    image;
  } chain_state_t;

  chain_state_t history[$];
  chain_image_t load_images[$];
  bit           in_load = 1'b0;
  int unsigned  image_version = 0;
  bit           load_check_due = 1'b0;

  function automatic chain_image_t expected_chain();
    chain_image_t image;
    for (int s = 0; s < Srams; s++) image[s*RepairWordWidth+:RepairWordWidth] = expected_word(s);
    return image;
  endfunction

  always @(posedge clk_i) begin
    if (load_check_due) begin
      for (int s = 0; s < Srams; s++) begin
        bit matched;
        matched = 1'b0;
        foreach (load_images[k]) begin
          if (u_chain.active(s) == load_images[k][s*RepairWordWidth+:RepairWordWidth]) begin
            matched = 1'b1;
          end
        end
        if (!matched) begin
          fail($sformatf("load gave SRAM %0d the word %010h, which no entry state gives", s,
                         u_chain.active(s)));
        end
      end
      load_check_due = 1'b0;
    end
    if (entries_version != image_version || history.size() == 0) begin
      chain_state_t state;
      image_version = entries_version;
      state.since   = cycle;
      state.image   = expected_chain();
      history.push_back(state);
      if (in_load) load_images.push_back(state.image);
      while (history.size() > 1 && history[1].since + LoadLead < cycle) void'(history.pop_front());
    end
    if (!rst_ni || !pwr_ok) begin
      in_load = 1'b0;
    end else begin
      if (repair_req.shift && !in_load) begin
        in_load = 1'b1;
        load_images.delete();
        foreach (history[k]) load_images.push_back(history[k].image);
      end
      if (repair_req.update) begin
        load_check_due = in_load && pwr;
        in_load        = 1'b0;
      end
    end
  end


  // ==========================================================================
  // Register access
  // ==========================================================================

  // A Verilator build copies a task into every call site, so register accesses and
  // the state check run in one server process each and a call only hands
  // over its arguments and waits
  reg_req_t    access_request;
  logic [31:0] access_data;
  logic        access_error;
  int unsigned accesses_asked = 0;
  int unsigned accesses_done = 0;

  initial begin
    forever begin
      wait (accesses_done != accesses_asked);
      @(posedge clk_i);
      reg_req <= access_request;
      @(posedge clk_i);
      reg_req <= '0;
      @(posedge clk_i);
      access_data  = reg_rsp.rdata;
      access_error = reg_rsp.error;
      accesses_done++;
    end
  end

  task automatic reg_access(logic write, logic [7:0] offset, logic [31:0] wdata,
                            output logic [31:0] data, output logic error);
    access_request       = '0;
    access_request.valid = 1'b1;
    access_request.write = write;
    access_request.host  = HOST_APB;
    access_request.addr  = LrcBase + RegAddrWidth'(offset);
    access_request.wdata = wdata;
    accesses_asked++;
    wait (accesses_done == accesses_asked);
    data  = access_data;
    error = access_error;
  endtask

  task automatic read_reg(logic [7:0] offset, output logic [31:0] data);
    logic error;
    reg_access(1'b0, offset, '0, data, error);
    if (error) fail($sformatf("read of LRC offset %02h answered with an error", offset));
  endtask

  task automatic write_reg(logic [7:0] offset, logic [31:0] wdata, logic want_error);
    logic [31:0] data;
    logic        error;
    reg_access(1'b1, offset, wdata, data, error);
    if (error !== want_error) begin
      fail($sformatf("write of %08h to LRC offset %02h answered error %0b, want %0b", wdata,
                     offset, error, want_error));
    end
    if (!error && offset == CREG_LRC_RETRY_TIMEOUT) retry_timeout = wdata[15:0];
    if (!error && offset == CREG_LRC_RETRY_LIMIT) retry_limit = wdata[3:0];
  endtask

  // ==========================================================================
  // Quiet points and the full state check
  // ==========================================================================

  // Waits until no packet, result, command, message, chain shift or power
  // change has been seen for a while and no request is due
  task automatic wait_quiet(int unsigned idle = 40);
    int unsigned waited;
    int unsigned calm;
    waited = 0;
    calm   = 0;
    forever begin
      @(posedge clk_i);
      waited++;
      if (waited > QuietBound) begin
        fail("no quiet point within the bound");
        return;
      end
      if (rsp_fifo.size() != 0 || rsp_valid || answers.size() != 0 || result_fifo.size() != 0 ||
          result_valid || req_valid || cmd_fifo.size() != 0 || cmd_valid || msg_valid ||
          repair_req.shift || repair_req.update || pwr != pwr_sync[0] ||
          pwr_sync[0] != pwr_sync[1] || (outstanding && last_send == 0)) begin
        calm = 0;
      end else begin
        calm++;
      end
      if (calm >= idle) break;
    end
  endtask

  function automatic bit report_matches(report_t want, report_t seen);
    if (want.event_code != seen.event_code) return 1'b0;
    if (want.event_code != LRC_EV_BOOT_COUNT && want.sram != seen.sram) return 1'b0;
    if (want.event_code == LRC_EV_REFUSED && want.reason != seen.reason) return 1'b0;
    if (want.seq != seen.seq) return 1'b0;
    return 1'b1;
  endfunction

  task automatic check_reports();
    report_t missing[$];
    report_t extra[$];
    extra = reports_seen;
    foreach (reports_expected[i]) begin
      int found;
      found = -1;
      foreach (extra[k]) begin
        if (report_matches(reports_expected[i], extra[k])) begin
          found = k;
          break;
        end
      end
      if (found < 0) missing.push_back(reports_expected[i]);
      else extra.delete(found);
    end
    if (missing.size() != 0 || extra.size() != 0) begin
      fail($sformatf("reports missing %p, unexpected %p", missing, extra));
    end
  endtask

  // Reads every register and the chain and compares with the reference
  bit          check_loaded;
  bit          check_ones;
  int unsigned checks_asked = 0;
  int unsigned checks_done = 0;

  task automatic check_state(bit loaded = 1'b1, bit ones_known = 1'b1);
    check_loaded = loaded;
    check_ones   = ones_known;
    checks_asked++;
    wait (checks_done == checks_asked);
  endtask

  initial begin
    forever begin
      wait (checks_done != checks_asked);
      run_check(check_loaded, check_ones);
      checks_done++;
    end
  end

  task automatic run_check(bit loaded, bit ones_known);
    logic [31:0] data;
    lrc_status_t status;

    wait_quiet();
    check_reports();

    read_reg(CREG_LRC_STATUS, data);
    status = data;
    if (status.boot_done != boot_done || status.outstanding != outstanding ||
        status.busy != (busy || outstanding || bira_busy) ||
        status.retry_limit_hit != retry_limit_hit ||
        status.protocol_error != protocol_error || status.boot_mismatch != boot_mismatch ||
        status.seq != seq || status.entries != 6'(entries_used()) ||
        status.no_entry != no_entry || status.zero != '0 || status.load_held ||
        status.report_waiting) begin
      fail({$sformatf("LRC_STATUS %08h, want boot %0b outstanding %0b busy %0b limit %0b", data,
                      boot_done, outstanding, busy, retry_limit_hit),
            $sformatf(" protocol %0b mismatch %0b seq %02h entries %0d no_entry %0b",
                      protocol_error, boot_mismatch, seq, entries_used(), no_entry)});
    end
    if (loaded && pwr_ok && (status.chain_loaded != boot_done || status.reload_pending)) begin
      fail($sformatf("LRC_STATUS %08h: chain loaded %0b, load pending %0b", data,
                     status.chain_loaded, status.reload_pending));
    end
    if (status.chain_loaded != chain_loaded) begin
      fail($sformatf("chain_loaded_o %0b, LRC_STATUS %08h", chain_loaded, data));
    end
    if (status.repair_ready != repair_ready ||
        repair_ready != (boot_done && chain_loaded &&
                         ((outstanding && limit_reached) || (!busy && !bira_busy)))) begin
      fail($sformatf("repair_ready_o %0b, LRC_STATUS %08h, limit %0b", repair_ready, data,
                     limit_reached));
    end
    if (lrc_busy != (busy || !boot_done) && (boot_done || check_boot_busy)) begin
      fail($sformatf("lrc_busy_o %0b, want %0b", lrc_busy, busy || !boot_done));
    end

    read_reg(CREG_LRC_COUNTS, data);
    if (data != {8'h00, 8'(saturate(discards, 255)), 8'(saturate(resends, 255)),
                 8'(saturate(dropped, 255))}) begin
      fail($sformatf("LRC_COUNTS %08h: want dropped %0d resends %0d discards %0d", data,
                     dropped, resends, discards));
    end

    read_reg(CREG_LRC_UNREPAIRED, data);
    if (data != unrepaired[31:0]) fail($sformatf("LRC_UNREPAIRED0 %08h, want %08h", data,
                                                 unrepaired[31:0]));
    read_reg(CREG_LRC_UNREPAIRED + 8'h4, data);
    if (data != unrepaired[63:32]) fail($sformatf("LRC_UNREPAIRED1 %08h, want %08h", data,
                                                  unrepaired[63:32]));
    read_reg(CREG_LRC_LAST, data);
    if (data != last_word) fail($sformatf("LRC_LAST %08h, want %08h", data, last_word));

    read_reg(CREG_LRC_CHAIN, data);
    if (loaded && data[15:0] != 16'(saturate(updates, 65535))) begin
      fail($sformatf("LRC_CHAIN loads %0d, want %0d", data[15:0], updates));
    end
    if (loaded && ones_known && data[31:16] != 16'(u_chain.last_ones)) begin
      fail($sformatf("LRC_CHAIN ones %0d, want %0d", data[31:16], u_chain.last_ones));
    end

    // Entries in place, a free one reading zero
    for (int i = 0; i < LrcEntries; i++) begin
      logic [31:0] want_word;
      read_reg(CREG_LRC_ENTRY + 8'(4 * i), data);
      want_word = {11'h000, 3'(entries[i].state), 18'(entries[i].repair)};
      if (data != want_word) fail($sformatf("LRC_ENTRY[%0d] %08h, want %08h", i, data, want_word));
    end

    // Spare lookup for the analyser, every SRAM
    for (int s = 0; s < Srams; s++) begin
      @(posedge clk_i);
      bira_sram <= SramWidth'(s);
      @(posedge clk_i);
      if (spare_used != expected_used(s)) begin
        fail($sformatf("spare_used_o %04b for SRAM %0d, want %04b", spare_used, s,
                       expected_used(s)));
      end
    end

    if (loaded && boot_done && pwr_ok) begin
      for (int s = 0; s < Srams; s++) begin
        if (u_chain.active(s) != expected_word(s)) begin
          fail($sformatf("repair register of SRAM %0d holds %010h, want %010h", s,
                         u_chain.active(s), expected_word(s)));
        end
      end
    end
  endtask

  // ==========================================================================
  // Reset and boot
  // ==========================================================================

  task automatic drive_idle();
    cmd_valid    <= 1'b0;
    cmd          <= '0;
    reg_req      <= '0;
    bira_sram    <= '0;
    bira_discard <= 1'b0;
    bira_busy    <= 1'b0;
    rsp_fifo.delete();
    result_fifo.delete();
    cmd_fifo.delete();
  endtask

  task automatic apply_reset();
    @(negedge clk_i);
    rst_ni = 1'b0;
    drive_idle();
    reset_reference();
    reset_allocator();
    compls.delete();
    updates = 0;
    u_chain.forget_partial();
    repeat (4) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  task automatic boot(repair_t records[$], bit end_first = 1'b0);
    if (end_first) rsp_push(end_packet(records.size()));
    foreach (records[i]) rsp_push(record_packet(records[i], i));
    if (!end_first) rsp_push(end_packet(records.size()));
  endtask

  // Records of distinct SRAM spares, at most one a spare slot
  function automatic void random_records(int unsigned count, ref repair_t records[$]);
    records.delete();
    while (records.size() < count) begin
      repair_t repair;
      bit      clash;
      repair = make_repair($urandom_range(Srams - 1), 1'($urandom), $urandom_range(1),
                           $urandom_range(1023));
      clash = 1'b0;
      foreach (records[i]) begin
        if (records[i].sram == repair.sram && records[i].kind == repair.kind &&
            records[i].spare == repair.spare) begin
          clash = 1'b1;
        end
      end
      if (!clash) records.push_back(repair);
    end
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================

  `include "tb_lrc_tests.svh"

  // Each test body runs in a process of its own, which keeps every
  // coroutine of a Verilator build small
  string selected = "";
  bit    finished = 1'b0;

`define TB_LRC_TEST(label, body) \
  initial begin \
    wait (selected != ""); \
    if (selected == label) begin \
      body; \
      finished = 1'b1; \
    end \
  end

  `TB_LRC_TEST("boot", test_boot())
  `TB_LRC_TEST("boot_overtake", test_boot_overtake())
  `TB_LRC_TEST("requests", test_requests())
  `TB_LRC_TEST("late_answer", test_late_answer())
  `TB_LRC_TEST("retry_limit", test_retry_limit())
  `TB_LRC_TEST("retry_cross", test_retry_cross())
  `TB_LRC_TEST("refuse", test_refuse())
  `TB_LRC_TEST("unrepairable", test_unrepairable())
  `TB_LRC_TEST("no_entry", test_no_entry())
  `TB_LRC_TEST("power_idle", test_power_idle())
  `TB_LRC_TEST("power_shift", test_power_shift())
  `TB_LRC_TEST("power_request", test_power_request())
  `TB_LRC_TEST("commands", test_commands())
  `TB_LRC_TEST("regs", test_regs())
  `TB_LRC_TEST("protocol", test_protocol())
  `TB_LRC_TEST("first_cycle", test_first_cycle())
  `TB_LRC_TEST("reset_request", test_reset_request())
  `TB_LRC_TEST("random", test_random())
  `TB_LRC_TEST("soft", test_soft())
  `TB_LRC_TEST("soft_refuse", test_soft_refuse())
  `TB_LRC_TEST("soft_no_entry", test_soft_no_entry())
  `TB_LRC_TEST("soft_power", test_soft_power())
  `TB_LRC_TEST("run_hold", test_run_hold())
  `TB_LRC_TEST("report_credit", test_report_credit())
  `TB_LRC_TEST("run_edge", test_run_edge())
  `TB_LRC_TEST("report_limit", test_report_limit())

  initial begin
    int unsigned seed;
    string       name;

    #1 rst_ni = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", name)) name = "boot";
    void'($urandom(seed));
    test_name = {"lrc_", name};
    reset_reference();
    reset_allocator();
    results_taken       = 0;
    requests_seen       = 0;
    updates             = 0;
    req_rise            = 0;
    drive_idle();
    repeat (5) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (2) @(posedge clk_i);

    check_boot_busy = name inside {"boot", "boot_overtake", "regs"};
    if (!(name inside {"boot", "boot_overtake", "requests", "late_answer", "retry_limit",
                       "retry_cross", "refuse", "unrepairable", "no_entry", "power_idle",
                       "power_shift", "power_request", "commands", "regs", "protocol",
                       "first_cycle", "reset_request", "random", "soft", "soft_refuse",
                       "soft_no_entry", "soft_power", "run_hold", "report_credit",
                       "run_edge", "report_limit"})) begin
      fail($sformatf("unknown test %s", name));
    end
    selected = name;
    wait (finished);

    phase = "end";
    if (failures == 0) $display("PASS %s", test_name);
    $finish;
  end

endmodule
