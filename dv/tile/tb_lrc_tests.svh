// ============================================================================
// tb_lrc_tests.svh  Test bodies of the local repair cache testbench
// ============================================================================

// ==========================================================================
// Helpers
// ==========================================================================

task automatic wait_requests(int unsigned count, int unsigned bound = 4000);
  int unsigned waited;
  waited = 0;
  while (requests_seen < count && waited < bound) begin
    @(posedge clk_i);
    waited++;
  end
  if (requests_seen < count) fail($sformatf("%0d requests seen, want %0d", requests_seen, count));
endtask

task automatic wait_compl(logic [7:0] tag, status_e want, int unsigned bound = 20000);
  int unsigned   waited;
  int            found;
  compl_fields_t fields;
  waited = 0;
  found  = -1;
  while (found < 0 && waited < bound) begin
    @(posedge clk_i);
    waited++;
    foreach (compls[i]) if (compls[i].tag == tag) found = i;
  end
  if (found < 0) begin
    fail($sformatf("no COMPL for tag %02h within %0d cycles", tag, bound));
    return;
  end
  fields = compls[found].fields;
  if (fields.status != want) begin
    fail($sformatf("COMPL tag %02h status %0d, want %0d", tag, fields.status, want));
  end
  compls.delete(found);
  repeat (20) @(posedge clk_i);
  foreach (compls[i]) if (compls[i].tag == tag) fail($sformatf("second COMPL for tag %02h", tag));
endtask

task automatic wait_cycles(int unsigned count);
  repeat (count) @(posedge clk_i);
endtask

// Waits until a load has shifted about half of the chain
task automatic wait_mid_shift();
  int unsigned start;
  int unsigned waited;
  start  = u_chain.shifts_total;
  waited = 0;
  while (u_chain.shifts_total < start + ChainBits / 2 && waited < 20000) begin
    @(posedge clk_i);
    waited++;
  end
  if (waited >= 20000) fail("no load in progress");
endtask

task automatic set_power(bit on);
  @(posedge clk_i);
  pwr <= on;
endtask

// Default boot: a few fuse records, then the marker
task automatic standard_boot(int unsigned count = 5);
  repair_t records[$];
  random_records(count, records);
  boot(records);
  check_state();
endtask

// A result choosing the given spares of an SRAM that holds no entry yet
function automatic int unsigned unused_sram();
  for (int attempt = 0; attempt < 1000; attempt++) begin
    int unsigned sram;
    sram = $urandom_range(Srams - 1);
    if (expected_used(sram) == '0 && !unrepaired[sram]) return sram;
  end
  return 0;
endfunction

// ==========================================================================
// Boot
// ==========================================================================

task automatic test_boot();
  repair_t records[$];

  phase = "boot with records";
  rsp_rate = 60;
  msg_rate = 70;
  random_records(6, records);
  boot(records);
  check_state();

  phase = "boot without records";
  apply_reset();
  records.delete();
  boot(records);
  check_state();

  phase = "boot with 28 records";
  apply_reset();
  random_records(RecordCeiling, records);
  boot(records);
  check_state();
endtask

// Mailbox Protocol test 1
task automatic test_boot_overtake();
  repair_t     records[$];
  logic [31:0] data;
  lrc_status_t status;

  phase = "BOOT_END before its records";
  random_records(2, records);
  rsp_push(end_packet(2));
  wait_cycles(60);
  read_reg(CREG_LRC_STATUS, data);
  status = data;
  if (status.boot_done) fail("boot finished on the marker alone");

  phase = "first record";
  rsp_push(record_packet(records[0], 3));
  wait_cycles(60);
  read_reg(CREG_LRC_STATUS, data);
  status = data;
  if (status.boot_done) fail("boot finished after one of two records");

  phase = "second record";
  rsp_push(record_packet(records[1], 9));
  check_state();
endtask

// ==========================================================================
// Requests
// ==========================================================================

task automatic test_requests();
  standard_boot(4);
  alloc_mode    = ALLOC_GRANT;
  alloc_latency = 30;
  req_rate      = 50;
  msg_rate      = 60;

  phase = "one row spare";
  offer_result(make_result(unused_sram(), 2'b01, 2'b00));
  check_state();

  phase = "all four spares";
  offer_result(make_result(unused_sram(), 2'b11, 2'b11));
  wait_requests(requests_seen + 2);
  if (!lrc_busy) fail("lrc_busy_o low while requests of a result are pending");
  check_state();

  phase = "spare 1 only";
  offer_result(make_result(unused_sram(), 2'b10, 2'b10));
  check_state();

  // Results queued back to back: the next is taken only when the last
  // request of the earlier one is answered
  phase = "results back to back";
  begin
    int unsigned first;
    int unsigned second;
    first  = unused_sram();
    second = (first + 1) % Srams;
    while (expected_used(second) != '0 || second == first) second = (second + 1) % Srams;
    offer_result(make_result(first, 2'b11, 2'b01));
    offer_result(make_result(second, 2'b01, 2'b11));
  end
  check_state();
endtask

// Mailbox Protocol test 2
task automatic test_late_answer();
  repair_t first;
  standard_boot(3);
  alloc_mode = ALLOC_SILENT;

  phase = "late duplicate of answer n";
  offer_result(make_result(unused_sram(), 2'b11, 2'b00));
  wait_requests(1);
  first = out_repair;
  rsp_push(grant_packet(seq, first, 40));
  wait_requests(2);
  wait_cycles(30);
  rsp_push(grant_packet(seq - 8'd1, first, 40));
  wait_cycles(200);
  if (!outstanding) fail("request n+1 no longer outstanding");
  check_state();

  phase = "answer n+1";
  rsp_push(grant_packet(seq, out_repair, 41));
  check_state();
endtask

// Mailbox Protocol test 12
task automatic test_retry_limit();
  standard_boot(2);
  alloc_mode = ALLOC_SILENT;
  write_reg(CREG_LRC_RETRY_TIMEOUT, 32'd60, 1'b0);
  write_reg(CREG_LRC_RETRY_LIMIT, 32'd3, 1'b0);

  phase = "no answer up to the limit";
  offer_result(make_result(unused_sram(), 2'b01, 2'b00));
  wait_requests(1);
  while (!limit_reached) @(posedge clk_i);
  wait_cycles(400);
  if (requests_seen != 4) fail($sformatf("%0d sends, want 4", requests_seen));
  check_state();

  phase = "late answer after the limit";
  rsp_push(grant_packet(seq, out_repair, 5));
  check_state();

  phase = "retry limit 0";
  write_reg(CREG_LRC_RETRY_LIMIT, 32'd0, 1'b0);
  offer_result(make_result(unused_sram(), 2'b00, 2'b01));
  wait_requests(requests_seen + 1);
  while (!limit_reached) @(posedge clk_i);
  wait_cycles(300);
  check_state();

  phase = "restart after the limit";
  restart_sent = 1'b1;
  send_cmd(LRC_OP_RESTART, 8'h51);
  wait_compl(8'h51, STATUS_OK);
  if (requests_seen != 6) fail($sformatf("%0d sends, want 6 after the restart", requests_seen));
  rsp_push(refuse_packet(seq, out_repair, REFUSE_CAP));
  check_state();

  phase = "clear";
  send_cmd(LRC_OP_CLEAR, 8'h52);
  wait_compl(8'h52, STATUS_OK);
  retry_limit_hit = 1'b0;
  no_entry        = 1'b0;
  protocol_error  = 1'b0;
  boot_mismatch   = 1'b0;
  unrepaired      = '0;
  check_state();
endtask

// A retry crosses its own late grant
task automatic test_retry_cross();
  standard_boot(2);
  write_reg(CREG_LRC_RETRY_TIMEOUT, 32'd40, 1'b0);
  alloc_mode    = ALLOC_GRANT;
  alloc_latency = 100;

  phase = "answer slower than the timeout";
  offer_result(make_result(unused_sram(), 2'b00, 2'b11));
  check_state();
  if (dropped == 0 || resends == 0) fail("no retry crossed its answer");

  phase = "answer just after the timeout";
  alloc_latency = 45;
  offer_result(make_result(unused_sram(), 2'b01, 2'b00));
  check_state();
endtask

task automatic test_refuse();
  standard_boot(3);

  phase = "refusal";
  alloc_mode   = ALLOC_REFUSE;
  alloc_reason = REFUSE_POOL;
  offer_result(make_result(unused_sram(), 2'b01, 2'b00));
  check_state();

  phase = "refusal of every spare of a result";
  alloc_reason = REFUSE_CEILING;
  offer_result(make_result(unused_sram(), 2'b01, 2'b01));
  check_state();

  phase = "grant after refusals";
  alloc_mode = ALLOC_GRANT;
  offer_result(make_result(unused_sram(), 2'b11, 2'b00));
  check_state();
endtask

task automatic test_unrepairable();
  standard_boot(2);

  phase = "unrepairable";
  offer_result(make_result(Srams - 1, 2'b00, 2'b00, 1'b1));
  check_state();

  phase = "no fail";
  offer_result(make_result(1, 2'b00, 2'b00));
  check_state();

  phase = "unrepairable SRAM 0";
  offer_result(make_result(0, 2'b00, 2'b00, 1'b1));
  check_state();
endtask

task automatic test_no_entry();
  repair_t records[$];
  int unsigned sram;

  phase = "boot with 31 records";
  random_records(LrcEntries - 1, records);
  boot(records);
  check_state();

  phase = "two spares, one free entry";
  alloc_mode = ALLOC_GRANT;
  sram = 0;
  for (int s = Srams - 1; s >= 0; s--) begin
    logic [3:0] used;
    used = expected_used(s);
    if (used[1:0] == 2'b00) sram = s;
  end
  offer_result(make_result(sram, 2'b11, 2'b00));
  check_state();
  if (!no_entry) fail("reference saw no full cache");
endtask

// ==========================================================================
// Power
// ==========================================================================

task automatic test_power_idle();
  standard_boot(6);

  phase = "power cycle while idle";
  for (int round = 0; round < 3; round++) begin
    int unsigned loads_before;
    loads_before = updates;
    set_power(1'b0);
    wait_cycles(30 + 40 * round);
    if (chain_loaded) fail("chain_loaded high with power off");
    set_power(1'b1);
    check_state();
    if (updates != loads_before + 1) fail("no reload after power returned");
  end
endtask

task automatic test_power_shift();
  repair_t records[$];

  phase = "power falls in mid-shift of the boot load";
  random_records(8, records);
  boot(records);
  wait_mid_shift();
  set_power(1'b0);
  wait_cycles(50);
  if (chain_loaded) fail("chain_loaded high with power off");
  set_power(1'b1);
  check_state();

  phase = "power falls in mid-shift twice";
  send_cmd(LRC_OP_RELOAD, 8'h21);
  wait_mid_shift();
  set_power(1'b0);
  wait_compl(8'h21, STATUS_ABORTED);
  set_power(1'b1);
  wait_mid_shift();
  set_power(1'b0);
  wait_cycles(20);
  set_power(1'b1);
  check_state();

endtask

task automatic test_power_request();
  standard_boot(3);
  alloc_mode = ALLOC_SILENT;

  phase = "grant while power is off";
  offer_result(make_result(unused_sram(), 2'b01, 2'b00));
  wait_requests(1);
  set_power(1'b0);
  wait_cycles(30);
  rsp_push(grant_packet(seq, out_repair, 12));
  wait_cycles(200);
  if (outstanding) fail("grant not taken while power is off");
  if (chain_loaded) fail("chain_loaded high with power off");

  phase = "reload at power-up";
  set_power(1'b1);
  check_state();
endtask

// ==========================================================================
// Commands and registers
// ==========================================================================

task automatic test_commands();
  standard_boot(4);

  phase = "RESTART without a request";
  send_cmd(LRC_OP_RESTART, 8'h10);
  wait_compl(8'h10, STATUS_ERROR);

  phase = "CLEAR";
  send_cmd(LRC_OP_CLEAR, 8'h11);
  wait_compl(8'h11, STATUS_OK);

  phase = "unknown operations";
  send_cmd(LRC_OP_NONE, 8'h12, 4'd0, 1'b1);
  wait_compl(8'h12, STATUS_ERROR);
  send_cmd(LRC_OP_NONE, 8'h13, 4'd4, 1'b1);
  wait_compl(8'h13, STATUS_ERROR);
  send_cmd(LRC_OP_NONE, 8'h14, 4'd15, 1'b1);
  wait_compl(8'h14, STATUS_ERROR);

  phase = "RELOAD";
  begin
    int unsigned loads_before;
    loads_before = updates;
    send_cmd(LRC_OP_RELOAD, 8'h15);
    wait_compl(8'h15, STATUS_OK);
    if (updates != loads_before + 1) fail("RELOAD answered without a load");
  end
  check_state();

  phase = "RELOAD with power low";
  set_power(1'b0);
  wait_cycles(10);
  send_cmd(LRC_OP_RELOAD, 8'h16);
  wait_compl(8'h16, STATUS_ABORTED);
  set_power(1'b1);
  check_state();

  phase = "RELOAD and power falls";
  send_cmd(LRC_OP_RELOAD, 8'h17);
  wait_mid_shift();
  set_power(1'b0);
  wait_compl(8'h17, STATUS_ABORTED);
  set_power(1'b1);
  check_state();

  phase = "RESTART of an outstanding request";
  alloc_mode = ALLOC_SILENT;
  offer_result(make_result(unused_sram(), 2'b00, 2'b01));
  wait_requests(1);
  wait_cycles(100);
  restart_sent = 1'b1;
  send_cmd(LRC_OP_RESTART, 8'h18);
  wait_compl(8'h18, STATUS_OK);
  if (requests_seen != 2) fail($sformatf("%0d sends after RESTART, want 2", requests_seen));
  rsp_push(grant_packet(seq, out_repair, 3));
  check_state();

  phase = "CLEAR of sticky bits";
  rsp_push(end_packet(0));
  offer_result(make_result(unused_sram(), 2'b00, 2'b00, 1'b1));
  check_state();
  send_cmd(LRC_OP_CLEAR, 8'h19);
  wait_compl(8'h19, STATUS_OK);
  protocol_error = 1'b0;
  unrepaired     = '0;
  check_state();
endtask

task automatic test_regs();
  logic [31:0] data;
  logic        error;

  phase = "reset values";
  read_reg(CREG_LRC_RETRY_TIMEOUT, data);
  if (data[15:0] != 16'd1024) fail($sformatf("LRC_RETRY_TIMEOUT %08h after reset", data));
  read_reg(CREG_LRC_RETRY_LIMIT, data);
  if (data[3:0] != 4'd3) fail($sformatf("LRC_RETRY_LIMIT %08h after reset", data));
  check_state(1'b0);

  phase = "read-write registers";
  write_reg(CREG_LRC_RETRY_TIMEOUT, 32'h0000_5A3C, 1'b0);
  read_reg(CREG_LRC_RETRY_TIMEOUT, data);
  if (data[15:0] != 16'h5A3C) fail($sformatf("LRC_RETRY_TIMEOUT reads %08h", data));
  write_reg(CREG_LRC_RETRY_LIMIT, 32'h0000_0009, 1'b0);
  read_reg(CREG_LRC_RETRY_LIMIT, data);
  if (data[3:0] != 4'h9) fail($sformatf("LRC_RETRY_LIMIT reads %08h", data));
  write_reg(CREG_LRC_RETRY_TIMEOUT, 32'd1024, 1'b0);
  write_reg(CREG_LRC_RETRY_LIMIT, 32'd3, 1'b0);

  phase = "read-only registers";
  write_reg(CREG_LRC_STATUS, 32'hFFFF_FFFF, 1'b1);
  write_reg(CREG_LRC_COUNTS, 32'h0, 1'b1);
  write_reg(CREG_LRC_UNREPAIRED, 32'hFFFF_FFFF, 1'b1);
  write_reg(CREG_LRC_UNREPAIRED + 8'h4, 32'hFFFF_FFFF, 1'b1);
  write_reg(CREG_LRC_LAST, 32'h0, 1'b1);
  write_reg(CREG_LRC_CHAIN, 32'h0, 1'b1);
  write_reg(CREG_LRC_ENTRY, 32'h000F_FFFF, 1'b1);
  write_reg(CREG_LRC_ENTRY + 8'h7C, 32'h000F_FFFF, 1'b1);

  phase = "unmapped addresses";
  for (int k = 0; k < 4; k++) begin
    logic [7:0] offset;
    offset = (k == 0) ? 8'h24 : (k == 1) ? 8'h3C : (k == 2) ? 8'h40 : 8'h7C;
    reg_access(1'b0, offset, '0, data, error);
    if (!error) fail($sformatf("read of unmapped LRC offset %02h answered without error", offset));
    reg_access(1'b1, offset, 32'h1, data, error);
    if (!error) fail($sformatf("write of unmapped LRC offset %02h answered without error",
                               offset));
  end
  check_state(1'b0);

  phase = "busy from the analyser";
  bira_busy <= 1'b1;
  check_state(1'b0);
  bira_busy <= 1'b0;

  phase = "discard count saturates";
  for (int k = 0; k < 300; k++) begin
    @(posedge clk_i);
    bira_discard <= 1'b1;
    @(posedge clk_i);
    bira_discard <= 1'b0;
    discards++;
  end
  check_state(1'b0);

  phase = "dropped-answer count saturates";
  standard_boot(2);
  for (int k = 0; k < 300; k++) rsp_push(grant_packet(8'(k), make_repair(1, 0, 0, k), 1));
  check_state();
endtask

task automatic test_protocol();
  repair_t records[$];

  standard_boot(3);

  phase = "BOOT_RECORD after boot";
  rsp_push(record_packet(make_repair(2, 1, 1, 99), 17));
  check_state();

  phase = "BOOT_END after boot";
  rsp_push(end_packet(3));
  check_state();

  phase = "unknown message type";
  rsp_push(rsp_packet(MSG_SPARE_REQ, 8'h00, 32'h0));
  rsp_push(rsp_packet(msg_type_e'(5'h15), 8'h00, 32'h0));
  check_state();

  phase = "more records than the count";
  apply_reset();
  random_records(3, records);
  foreach (records[i]) rsp_push(record_packet(records[i], i));
  rsp_push(end_packet(2));
  check_state();

  phase = "a record that finds no free entry";
  apply_reset();
  random_records(LrcEntries + 1, records);
  foreach (records[i]) rsp_push(record_packet(records[i], i));
  rsp_push(end_packet(LrcEntries + 1));
  check_state();
endtask

// ==========================================================================
// Reset
// ==========================================================================

// A BOOT_END and a register read in the first cycle after reset
task automatic test_first_cycle();
  reg_req_t request;

  // Power good in the first cycle after reset counts as a rise
  phase = "load after reset without a boot";
  while (updates == 0 && cycle < 2 * ChainBits + 200) @(posedge clk_i);
  if (updates == 0) fail("no load after reset with power good");
  wait_cycles(10);
  for (int s = 0; s < Srams; s++) begin
    if (u_chain.active(s) != '0) fail($sformatf("SRAM %0d loaded with %010h before any record",
                                               s, u_chain.active(s)));
  end

  phase = "first cycle after reset";
  @(negedge clk_i);
  rst_ni = 1'b0;
  drive_idle();
  reset_reference();
  reset_allocator();
  updates = 0;
  rsp_preload      = 1'b1;
  rsp_preload_flit = end_packet(0);
  repeat (3) @(posedge clk_i);
  @(negedge clk_i);
  request       = '0;
  request.valid = 1'b1;
  request.host  = HOST_JTAG;
  request.addr  = LrcBase + RegAddrWidth'(CREG_LRC_RETRY_TIMEOUT);
  reg_req       = request;
  rst_ni        = 1'b1;
  @(posedge clk_i);
  reg_req <= '0;
  @(posedge clk_i);
  if (reg_rsp.error || reg_rsp.rdata[15:0] != 16'd1024) begin
    fail($sformatf("LRC_RETRY_TIMEOUT in the first cycle after reset reads %08h error %0b",
                   reg_rsp.rdata, reg_rsp.error));
  end
  repeat (8) @(posedge clk_i);
  if (!boot_done) fail("BOOT_END offered in the first cycle after reset was not taken");
  check_state();

  phase = "request after the first-cycle boot";
  offer_result(make_result(3, 2'b01, 2'b10));
  check_state();
endtask

task automatic test_reset_request();
  repair_t records[$];

  phase = "reset with a request outstanding";
  random_records(3, records);
  boot(records);
  check_state();
  alloc_mode = ALLOC_SILENT;
  offer_result(make_result(unused_sram(), 2'b11, 2'b00));
  wait_requests(1);
  wait_cycles(5);
  apply_reset();
  check_state(1'b0);

  phase = "boot again after reset";
  boot(records);
  check_state();

  phase = "first request after reset";
  alloc_mode = ALLOC_GRANT;
  requests_seen = 0;
  offer_result(make_result(unused_sram(), 2'b01, 2'b00));
  wait_requests(1);
  if (last_request.tag != 8'h00) fail($sformatf("first request after reset has tag %02h",
                                                last_request.tag));
  check_state();

  phase = "reset in mid-shift";
  send_cmd(LRC_OP_RELOAD, 8'h30);
  wait_mid_shift();
  apply_reset();
  boot(records);
  check_state();
endtask

// ==========================================================================
// Random traffic
// ==========================================================================

task automatic test_random();
  logic [7:0] reload_tags[$];
  bit         soft_mix;
  soft_mix = $test$plusargs("SOFT");
  standard_boot($urandom_range(10));

  for (int epoch = 0; epoch < 30; epoch++) begin
    int unsigned timeout;
    int unsigned limit;
    phase = $sformatf("random epoch %0d", epoch);
    timeout = $urandom_range(300, 30);
    limit   = $urandom_range(6, 1);
    write_reg(CREG_LRC_RETRY_TIMEOUT, timeout, 1'b0);
    write_reg(CREG_LRC_RETRY_LIMIT, limit, 1'b0);

    // The enable changes only at the quiet point between epochs
    if (soft_mix) set_soft(1'($urandom_range(1)));

    // Answers keep 25 cycles clear of every timer expiry, so the outcome of
    // each request does not depend on a race with its timer
    alloc_mode   = ($urandom_range(3) == 0) ? ALLOC_REFUSE : ALLOC_GRANT;
    alloc_reason = refuse_reason_e'($urandom_range(3));
    if (timeout >= 60 && $urandom_range(2) == 0) begin
      alloc_latency = $urandom_range(limit + 1, 1) * timeout + $urandom_range(timeout - 25, 25);
    end else begin
      alloc_latency = $urandom_range(timeout - 25, 5);
    end
    rsp_rate = $urandom_range(100, 50);
    req_rate = $urandom_range(100, 50);
    msg_rate = $urandom_range(100, 20);
    reload_tags.delete();

    for (int event_index = 0; event_index < 8; event_index++) begin
      int unsigned pick;
      pick = $urandom_range(9);
      // Results only while the cache is idle, so the chosen spares are free
      while (busy || result_fifo.size() != 0 || result_valid) @(posedge clk_i);
      case (pick)
        0, 1, 2, 3: begin
          int unsigned sram;
          logic [3:0]  free;
          logic [1:0]  rows;
          logic [1:0]  cols;
          sram = $urandom_range(Srams - 1);
          free = ~expected_used(sram);
          rows = free[1:0] & 2'($urandom);
          cols = free[3:2] & 2'($urandom);
          offer_result(make_result(sram, rows, cols));
        end
        4: offer_result(make_result($urandom_range(Srams - 1), 2'b00, 2'b00,
                                    1'($urandom_range(1))));
        5: begin
          set_power(1'b0);
          wait_cycles($urandom_range(60, 5));
          set_power(1'b1);
        end
        6: begin
          reload_tags.push_back(8'(8'h80 + reload_tags.size()));
          send_cmd(LRC_OP_RELOAD, reload_tags[reload_tags.size()-1]);
        end
        7: rsp_push(grant_packet(seq + 8'($urandom_range(200, 20)), make_repair(0, 0, 0, 0), 1));
        8: begin
          @(posedge clk_i);
          bira_discard <= 1'b1;
          @(posedge clk_i);
          bira_discard <= 1'b0;
          discards++;
        end
        default: begin
          wait_quiet();
          send_cmd(LRC_OP_CLEAR, 8'h7F);
          wait_compl(8'h7F, STATUS_OK);
          retry_limit_hit = 1'b0;
          no_entry        = 1'b0;
          protocol_error  = 1'b0;
          boot_mismatch   = 1'b0;
          unrepaired      = '0;
        end
      endcase
      wait_cycles($urandom_range(80));
    end

    // Every RELOAD answered once, OK or ABORTED by a power drop
    wait_quiet(200);
    foreach (reload_tags[i]) begin
      int found;
      found = 0;
      foreach (compls[k]) begin
        compl_fields_t fields;
        fields = compls[k].fields;
        if (compls[k].tag != reload_tags[i]) continue;
        found++;
        if (fields.status != STATUS_OK && fields.status != STATUS_ABORTED) begin
          fail($sformatf("RELOAD answered with status %0d", fields.status));
        end
      end
      if (found != 1) fail($sformatf("RELOAD tag %02h answered %0d times", reload_tags[i], found));
    end
    compls.delete();
    check_state();
  end
endtask

// ==========================================================================
// Soft repair
// ==========================================================================

task automatic set_soft(bit on);
  logic [31:0] data;
  write_reg(CREG_LRC_CONFIG, 32'(on), 1'b0);
  soft_enable = on;
  read_reg(CREG_LRC_CONFIG, data);
  if (data != 32'(on)) fail($sformatf("LRC_CONFIG reads %08h, want %0b", data, on));
endtask

// Waits for the next chain update and fails if repair_ready_o is high in any
// cycle before it. Both are sampled at the edge that ends each cycle.
task automatic wait_update_not_ready(int unsigned bound = 20000);
  int unsigned waited;
  bit          done;
  waited = 0;
  done   = 1'b0;
  while (!done && waited < bound) begin
    @(posedge clk_i);
    waited++;
    if (pwr_ok && repair_req.update) done = 1'b1;
    else if (repair_ready) fail("repair_ready_o high before the soft load completed");
  end
  if (!done) fail("no chain load after a soft entry");
endtask

task automatic wait_taken(int unsigned count, int unsigned bound = 4000);
  int unsigned waited;
  waited = 0;
  while (results_taken < count && waited < bound) begin
    @(posedge clk_i);
    waited++;
  end
  if (results_taken < count) fail($sformatf("%0d results taken, want %0d", results_taken, count));
endtask

task automatic test_soft();
  int unsigned loads_before;
  int unsigned sram;
  logic [31:0] data;
  standard_boot(4);

  phase = "enable reset value and reserved bits";
  read_reg(CREG_LRC_CONFIG, data);
  if (data != '0) fail($sformatf("LRC_CONFIG %08h after reset", data));
  write_reg(CREG_LRC_CONFIG, 32'hFFFF_FFFF, 1'b0);
  read_reg(CREG_LRC_CONFIG, data);
  if (data != 32'h1) fail($sformatf("LRC_CONFIG reads %08h after writing ones", data));
  set_soft(1'b1);

  // The grants come long after the load, so the load cannot have waited
  phase = "soft entries loaded before their grants";
  alloc_mode    = ALLOC_GRANT;
  alloc_latency = ChainBits + 300;
  loads_before  = updates;
  sram          = unused_sram();
  offer_result(make_result(sram, 2'b11, 2'b01));
  wait_taken(1);
  wait_update_not_ready();
  wait_cycles(3);
  if (seq != 8'h00) fail("a grant was accepted before the soft load completed");
  if (u_chain.active(sram) != expected_word(sram)) begin
    fail($sformatf("repair register of SRAM %0d holds %010h after the soft load, want %010h",
                   sram, u_chain.active(sram), expected_word(sram)));
  end
  if (!repair_ready) fail("repair_ready_o low after the soft load with requests outstanding");
  check_state();
  if (updates != loads_before + 1) fail("a grant of a soft entry loaded the chain");

  phase = "soft result taken while soft requests are outstanding";
  alloc_mode = ALLOC_SILENT;
  offer_result(make_result(unused_sram(), 2'b01, 2'b00));
  wait_requests(requests_seen + 1);
  sram = unused_sram();
  offer_result(make_result(sram, 2'b00, 2'b11));
  wait_taken(3);
  check_state();
  rsp_push(grant_packet(seq, out_repair, 20));
  check_state();
  rsp_push(grant_packet(seq, out_repair, 21));
  check_state();
  rsp_push(grant_packet(seq, out_repair, 22));
  check_state();
  if (outstanding) fail("a soft request is still outstanding");

  phase = "enable clear again";
  set_soft(1'b0);
  alloc_mode    = ALLOC_GRANT;
  alloc_latency = 30;
  offer_result(make_result(unused_sram(), 2'b01, 2'b01));
  check_state();
endtask

task automatic test_soft_refuse();
  int unsigned sram;
  standard_boot(3);
  set_soft(1'b1);

  phase = "refused soft entries stay applied";
  alloc_mode   = ALLOC_REFUSE;
  alloc_reason = REFUSE_CEILING;
  sram         = unused_sram();
  offer_result(make_result(sram, 2'b01, 2'b10));
  check_state();
  if (unrepaired != '0) fail("a refused soft entry marked its SRAM unrepaired");

  phase = "grant after refusals";
  alloc_mode = ALLOC_GRANT;
  offer_result(make_result(unused_sram(), 2'b10, 2'b00));
  check_state();

  phase = "soft request at the retry limit";
  alloc_mode = ALLOC_SILENT;
  write_reg(CREG_LRC_RETRY_TIMEOUT, 60, 1'b0);
  write_reg(CREG_LRC_RETRY_LIMIT, 1, 1'b0);
  retry_timeout = 60;
  retry_limit   = 1;
  offer_result(make_result(unused_sram(), 2'b01, 2'b00));
  check_state();
  if (!limit_reached) fail("retry limit not reached");

  phase = "soft result queued behind a stalled request";
  offer_result(make_result(unused_sram(), 2'b00, 2'b01));
  wait_taken(4);
  check_state();

  phase = "RESTART and the answers";
  alloc_mode    = ALLOC_GRANT;
  alloc_latency = 20;
  restart_sent  = 1'b1;
  send_cmd(LRC_OP_RESTART, 8'h31);
  wait_compl(8'h31, STATUS_OK);
  check_state();
  if (outstanding) fail("soft requests still outstanding");
endtask

task automatic test_soft_no_entry();
  repair_t records[$];

  // Records fill SRAMs 0 to 6 and two spares of SRAM 7, 30 entries in all
  phase = "boot with 30 records";
  for (int s = 0; s < 7; s++) begin
    for (int k = 0; k < 4; k++) records.push_back(make_repair(s, k[1], k[0], 3 * s + k));
  end
  records.push_back(make_repair(7, 0, 0, 1));
  records.push_back(make_repair(7, 0, 1, 2));
  boot(records);
  check_state();
  set_soft(1'b1);
  alloc_mode   = ALLOC_REFUSE;
  alloc_reason = REFUSE_CEILING;

  phase = "soft result larger than the free entries";
  offer_result(make_result(8, 2'b11, 2'b01));
  check_state();
  if (entries_used() != 30) fail("a soft result without room entered entries");

  phase = "soft result that fills the table";
  offer_result(make_result(9, 2'b01, 2'b01));
  check_state();

  phase = "soft result with the table full";
  offer_result(make_result(10, 2'b00, 2'b01));
  check_state();
  if (requests_seen != 2) fail($sformatf("%0d requests, want 2", requests_seen));
endtask

task automatic test_soft_power();
  int unsigned sram;
  standard_boot(4);
  set_soft(1'b1);
  alloc_mode    = ALLOC_GRANT;
  alloc_latency = 3 * ChainBits;

  phase = "power falls during the soft load";
  offer_result(make_result(unused_sram(), 2'b10, 2'b01));
  wait_taken(1);
  wait_mid_shift();
  set_power(1'b0);
  wait_cycles(40);
  if (repair_ready || chain_loaded) fail("repair ready with power off");
  set_power(1'b1);
  wait_update_not_ready();
  check_state();

  phase = "soft result while a load runs";
  send_cmd(LRC_OP_RELOAD, 8'h41);
  wait_mid_shift();
  sram = unused_sram();
  offer_result(make_result(sram, 2'b01, 2'b00));
  wait_taken(2);
  wait_update_not_ready();
  wait_update_not_ready();
  wait_cycles(3);
  if (u_chain.active(sram) != expected_word(sram)) fail("second load lacks the soft entry");
  wait_compl(8'h41, STATUS_OK);
  check_state();

  phase = "repair_ready follows the analyser";
  bira_busy <= 1'b1;
  wait_cycles(3);
  if (repair_ready) fail("repair_ready_o high while the analyser is busy");
  bira_busy <= 1'b0;
  wait_cycles(3);
  if (!repair_ready) fail("repair_ready_o low when idle");
  check_state();
endtask

// ==========================================================================
// Chain hold under an MBIST run
// ==========================================================================

// The MBIST raises its run signal only from a cycle with repair_ready high
task automatic start_mbist_run();
  while (!repair_ready) @(posedge clk_i);
  mbist_run <= 1'b1;
  @(posedge clk_i);
endtask

task automatic expect_load_held(string what);
  logic [31:0] data;
  lrc_status_t status;
  read_reg(CREG_LRC_STATUS, data);
  status = data;
  if (!status.load_held || !status.reload_pending || status.chain_loaded || status.repair_ready ||
      chain_loaded || repair_ready) begin
    fail($sformatf("%s: LRC_STATUS %08h, want a load held and the chain not loaded", what, data));
  end
endtask

// The run ends, and the held load must start within its fill time
task automatic end_mbist_run();
  int unsigned waited;
  mbist_run <= 1'b0;
  waited = 0;
  while (!repair_req.shift && waited < 10) begin
    @(posedge clk_i);
    waited++;
  end
  if (!repair_req.shift) fail("held load did not start when the run ended");
endtask

task automatic test_run_hold();
  int unsigned updates_before;
  standard_boot(3);

  phase = "RELOAD during a run";
  start_mbist_run();
  updates_before = updates;
  send_cmd(LRC_OP_RELOAD, 8'h61);
  wait_cycles(3 * ChainBits);
  foreach (compls[i]) if (compls[i].tag == 8'h61) fail("RELOAD answered during the run");
  if (updates != updates_before) fail("chain updated during the run");
  expect_load_held("RELOAD during a run");
  end_mbist_run();
  wait_compl(8'h61, STATUS_OK, 3 * ChainBits);
  if (updates != updates_before + 1) fail($sformatf("%0d updates, want 1", updates - updates_before));
  check_state();

  phase = "grant after RESTART during a run";
  alloc_mode = ALLOC_SILENT;
  write_reg(CREG_LRC_RETRY_TIMEOUT, 32'd60, 1'b0);
  write_reg(CREG_LRC_RETRY_LIMIT, 32'd1, 1'b0);
  offer_result(make_result(unused_sram(), 2'b01, 2'b00));
  wait_requests(requests_seen + 1);
  while (!limit_reached) @(posedge clk_i);
  start_mbist_run();
  alloc_mode   = ALLOC_GRANT;
  restart_sent = 1'b1;
  send_cmd(LRC_OP_RESTART, 8'h62);
  wait_compl(8'h62, STATUS_OK);
  while (outstanding) @(posedge clk_i);
  wait_cycles(100);
  expect_load_held("grant during a run");
  end_mbist_run();
  check_state();

  phase = "power rise during a run";
  start_mbist_run();
  set_power(1'b0);
  wait_cycles(40);
  set_power(1'b1);
  wait_cycles(2 * ChainBits);
  expect_load_held("power rise during a run");
  end_mbist_run();
  check_state();

  phase = "soft entries during a run";
  set_soft(1'b1);
  alloc_mode = ALLOC_GRANT;
  start_mbist_run();
  offer_result(make_result(unused_sram(), 2'b10, 2'b01));
  wait_taken(results_taken + 1);
  wait_cycles(2 * ChainBits);
  expect_load_held("soft entries during a run");
  end_mbist_run();
  check_state();
endtask

// ==========================================================================
// Report credit
// ==========================================================================

task automatic test_report_credit();
  logic [31:0] data;
  lrc_status_t status;
  int unsigned taken_before;
  standard_boot(2);

  phase = "reports wait for the credit";
  credit_hold  = 1'b1;
  alloc_mode   = ALLOC_REFUSE;
  alloc_reason = REFUSE_POOL;
  offer_result(make_result(unused_sram(), 2'b00, 2'b00, 1'b1));
  offer_result(make_result(unused_sram(), 2'b00, 2'b00, 1'b1));
  offer_result(make_result(unused_sram(), 2'b01, 2'b00));
  offer_result(make_result(unused_sram(), 2'b00, 2'b00, 1'b1));
  offer_result(make_result(unused_sram(), 2'b00, 2'b00, 1'b1));
  taken_before = results_taken;
  wait_cycles(2000);
  if (reports_seen.size() != 1) begin
    fail($sformatf("%0d reports sent with the credit held, want 1", reports_seen.size()));
  end
  if (result_fifo.size() + 32'(result_valid) != 2) begin
    fail($sformatf("%0d results waiting, want 2 behind the full report queue",
                   result_fifo.size() + 32'(result_valid)));
  end
  read_reg(CREG_LRC_STATUS, data);
  status = data;
  if (!status.report_waiting || status.outstanding) begin
    fail($sformatf("LRC_STATUS %08h with reports waiting for the credit", data));
  end

  phase = "a COMPL passes a report without the credit";
  send_cmd(LRC_OP_CLEAR, 8'h63);
  wait_compl(8'h63, STATUS_OK);
  retry_limit_hit = 1'b0;
  no_entry        = 1'b0;
  protocol_error  = 1'b0;
  boot_mismatch   = 1'b0;
  unrepaired      = '0;

  phase = "credits return";
  credit_hold = 1'b0;
  check_state();
  if (reports_seen.size() != 5) fail($sformatf("%0d reports, want 5", reports_seen.size()));
  if (results_taken != taken_before + 5) fail("results not taken after the credits returned");

  phase = "random credit delays";
  credit_delay_max = 300;
  alloc_mode = ALLOC_GRANT;
  for (int i = 0; i < 6; i++) begin
    offer_result(make_result(unused_sram(), 2'b00, 2'b00, 1'b1));
  end
  offer_result(make_result(unused_sram(), 2'b11, 2'b00));
  check_state();
endtask

// ==========================================================================
// Run end against a RELOAD
// ==========================================================================

// A run without failing words ends with edge m + 8, the last of mbist_run.
// The testbench stands in for the MBIST: its COMPL is offered from r + 1,
// r being the first edge from m + 8 on that ends a cycle with repair_ready
// high. Each edge below counts from the first edge after the RELOAD is
// queued, and every signal is sampled as it stood in the cycle ending there.
task automatic reload_at_run_end(int unsigned offset, logic [7:0] tag);
  longint unsigned edge_count;
  longint unsigned taken;
  longint unsigned run_end;
  longint unsigned run_ready;
  bit              run_ready_seen;
  longint unsigned update_edge;
  longint unsigned compl_edge;
  longint unsigned want_request;
  longint unsigned want_update;
  longint unsigned want_run_compl;
  msg_t            message;

  phase = $sformatf("RELOAD taken at m + %0d", offset);
  start_mbist_run();
  wait_cycles(30);
  @(negedge clk_i);
  send_cmd(LRC_OP_RELOAD, tag);

  // The driver offers the command from edge 0, so it is taken at edge 1 and
  // m + 8 is edge 9 - offset
  edge_count  = 0;
  taken       = 0;
  run_ready      = 0;
  run_ready_seen = 1'b0;
  update_edge    = 0;
  compl_edge     = 0;
  run_end        = 9 - offset;
  while (compl_edge == 0 && edge_count < 3 * ChainBits) begin
    @(posedge clk_i);
    message = msg;
    if (cmd_valid && cmd_ready) taken = edge_count;
    if (edge_count >= run_end && !run_ready_seen && repair_ready) begin
      run_ready      = edge_count;
      run_ready_seen = 1'b1;
    end
    if (repair_req.update && pwr_ok) update_edge = edge_count;
    if (msg_valid && message.mtype == MSG_COMPL && message.tag == tag) compl_edge = edge_count - 1;
    if (edge_count == run_end) mbist_run <= 1'b0;
    edge_count++;
  end
  wait_compl(tag, STATUS_OK, 10);

  // Expectation from the rules of the run hold with m = taken - offset
  want_request   = taken + 1;
  want_update    = ((want_request > run_end) ? want_request : run_end) + ChainBits + 5;
  want_run_compl = (want_request < run_end) ? want_update + 2 : run_end + 1;
  if (taken != 1) fail($sformatf("RELOAD taken at edge %0d, want 1", taken));
  if (update_edge != want_update) begin
    fail($sformatf("update sampled at m + %0d, want m + %0d", update_edge + offset - taken,
                   want_update + offset - taken));
  end
  if (run_ready + 1 != want_run_compl) begin
    fail($sformatf("run COMPL from m + %0d, want m + %0d", run_ready + 1 + offset - taken,
                   want_run_compl + offset - taken));
  end
  if (compl_edge != want_update + 2) begin
    fail($sformatf("RELOAD COMPL from m + %0d, want m + %0d", compl_edge + offset - taken,
                   want_update + 2 + offset - taken));
  end
  if ((offset <= 6) != (run_ready + 1 >= compl_edge)) begin
    fail($sformatf("run COMPL from edge %0d, RELOAD COMPL from edge %0d", run_ready + 1,
                   compl_edge));
  end
  check_state();
endtask

task automatic test_run_edge();
  standard_boot(3);
  for (int unsigned offset = 6; offset <= 9; offset++) begin
    reload_at_run_end(offset, 8'h70 + 8'(offset));
  end
endtask

// ==========================================================================
// Retry limit without report room
// ==========================================================================

// Two reports wait for the credit and a third request is outstanding, so the
// expiry at the retry limit finds no room. The run that produced the result
// ends first, and its COMPL, modelled as the first cycle with repair_ready
// high, must wait for a host pop or for the allocator's answer.
task automatic limit_without_room(bit by_answer);
  logic [31:0]     data;
  lrc_status_t     status;
  int unsigned     reports_before;
  int unsigned     sent;
  longint unsigned released;
  bira_result_t    chosen;

  phase = by_answer ? "limit without room, then the answer" : "limit without room, then a pop";
  send_cmd(LRC_OP_CLEAR, 8'h7D);
  wait_compl(8'h7D, STATUS_OK);
  retry_limit_hit = 1'b0;
  no_entry        = 1'b0;
  protocol_error  = 1'b0;
  boot_mismatch   = 1'b0;
  unrepaired      = '0;
  credit_hold  = 1'b1;
  alloc_mode   = ALLOC_REFUSE;
  alloc_reason = REFUSE_POOL;
  offer_result(make_result(unused_sram(), 2'b00, 2'b00, 1'b1));
  reports_before = reports_seen.size();
  while (reports_seen.size() == reports_before) @(posedge clk_i);

  start_mbist_run();
  wait_cycles(20);
  bira_busy <= 1'b1;
  mbist_run <= 1'b0;
  chosen = make_result(unused_sram(), 2'b11, 2'b01);
  offer_result(chosen);
  wait_taken(results_taken + 1);
  bira_busy <= 1'b0;

  // Two refusals fill the queue, then the third request gets no answer
  sent = requests_seen;
  wait_requests(sent + 2);
  alloc_mode = ALLOC_SILENT;
  wait_requests(sent + 3);
  wait_cycles((retry_limit + 2) * retry_timeout + 200);
  if (requests_seen != sent + 3 + retry_limit) begin
    fail($sformatf("%0d sends of the third request, want %0d", requests_seen - sent - 2,
                   retry_limit + 1));
  end
  if (reports_seen.size() != reports_before + 1) begin
    fail($sformatf("%0d reports sent, want 1", reports_seen.size() - reports_before));
  end
  read_reg(CREG_LRC_STATUS, data);
  status = data;
  if (!status.outstanding || status.retry_limit_hit || status.repair_ready ||
      !status.report_waiting || repair_ready || limit_reached) begin
    fail($sformatf("LRC_STATUS %08h with the limit report waiting for room", data));
  end

  // The release of the run's COMPL
  released = 0;
  if (by_answer) begin
    bit loaded;
    rsp_push(grant_packet(seq, out_repair, alloc_records));
    alloc_records++;
    loaded = 1'b0;
    while (!loaded && released < 2 * ChainBits) begin
      @(posedge clk_i);
      released++;
      if (pwr_ok && repair_req.update) loaded = 1'b1;
      else if (repair_ready) fail("repair_ready high before the answer's chain load");
    end
    if (outstanding) fail("answer not accepted");
  end else begin
    credit_hold = 1'b0;
    while (!report_credit) begin
      if (repair_ready) fail("repair_ready high before the pop");
      @(posedge clk_i);
    end
  end
  while (!repair_ready && released < 2 * ChainBits) begin
    @(posedge clk_i);
    released++;
  end
  if (!repair_ready) fail("run COMPL still held after the release");
  credit_hold = 1'b0;
  check_state();

  // A request left at its limit is resent and granted
  if (outstanding) begin
    alloc_mode   = ALLOC_GRANT;
    restart_sent = 1'b1;
    send_cmd(LRC_OP_RESTART, 8'h7E);
    wait_compl(8'h7E, STATUS_OK);
    check_state();
  end
endtask

task automatic test_report_limit();
  standard_boot(2);
  write_reg(CREG_LRC_RETRY_TIMEOUT, 32'd60, 1'b0);
  write_reg(CREG_LRC_RETRY_LIMIT, 32'd1, 1'b0);
  limit_without_room(1'b0);
  limit_without_room(1'b1);
endtask
