// ============================================================================
// tb_alloc_tests.svh  Directed and random allocator tests
// ============================================================================

// ============================================================================
// Common steps
// ============================================================================

// Settings with every cluster at one quota and cap
task automatic stage_all(int unsigned quota, int unsigned cap);
  for (int c = 0; c < Clusters; c++) stage_setting(c, quota, cap);
endtask

// Cache state taken from the model after requests sent outside the emulation
task automatic lrc_sync();
  for (int c = 0; c < Clusters; c++) begin
    lrc_seq[c] = model.last_tag[c] + 8'd1;
    lrc_out[c] = 1'b0;
  end
endtask

task automatic send_repair(int unsigned cluster, logic [RepairWidth-1:0] repair,
                           int unsigned gap = 0);
  lrc_repair[cluster] = repair;
  lrc_tag[cluster]    = lrc_seq[cluster];
  lrc_out[cluster]    = 1'b1;
  lrc_sent[cluster]   = cycle;
  send(cluster, lrc_seq[cluster], repair, gap);
endtask

// Answers of one cluster since an index of the answer log
function automatic int unsigned count_answers(int unsigned from, int unsigned cluster,
                                              msg_type_e mtype, int reason = -1);
  int unsigned          count;
  spare_refuse_fields_t refusal;
  count = 0;
  for (int i = from; i < answer_log.size(); i++) begin
    if (answer_log[i].cluster != cluster || answer_log[i].mtype != mtype) continue;
    refusal = spare_refuse_fields_t'(answer_log[i].fields);
    if (reason >= 0 && refusal.reason != reason) continue;
    count++;
  end
  return count;
endfunction

// Owner records spread over the listed clusters, 28 at most each
function automatic void spread_owned(ref logic [31:0] raw[], input int unsigned first,
                                     input int unsigned count, input int unsigned skip);
  int unsigned c;
  c = 0;
  for (int r = first; r < first + count; r++) begin
    if (c == skip) c = (c + 1) % Clusters;
    raw[r] = owned_record(c);
    c = (c + 1) % Clusters;
    if (c == skip) c = (c + 1) % Clusters;
  end
endfunction

function automatic int unsigned target_bit(logic [31:0] value, bit want_one);
  int unsigned picks[$];
  for (int b = 0; b < 32; b++) begin
    if (AllocMarkerMask[b]) continue;
    if (value[b] == want_one) picks.push_back(b);
  end
  return picks[$urandom_range(picks.size()-1)];
endfunction

task automatic expect_boot_class(int unsigned record, alloc_boot_class_e kind, int ecc = -1);
  if (model.boot_class[record] != kind || (ecc >= 0 && model.boot_ecc[record] != ecc)) begin
    fail($sformatf(
         "record %0d boots as %s (%s), the case needs %s",
         record,
         model.boot_class[record].name(),
         model.boot_ecc[record].name(),
         kind.name()
         ));
  end
endtask

// ============================================================================
// Registers, lock and unmapped addresses
// ============================================================================

task automatic test_regs();
  logic [31:0] data;
  logic        error;
  logic [31:0] raw   [];

  phase = "reset values";
  random_die(raw);
  boot_die(raw);
  check_registers();

  phase = "setting fields";
  for (int c = 0; c < Clusters; c++) begin
    write_reg(REG_ALLOC_SETTING + RegAddrWidth'(4 * c), 32'hFFFF_FFFF);
    model.write_setting(c, 32'hFFFF_FFFF);
  end
  check_registers();
  commit(0);
  check_registers();
  clear_sticky();
  stage_all(1, 2);
  commit();
  check_registers();

  phase = "lock";
  write_reg(REG_ALLOC_SETTING, 32'h0000_0303, HOST_JTAG, 1'b1);
  write_reg(REG_ALLOC_CTRL, 32'h1, HOST_JTAG, 1'b1);
  check_registers();
  lock_owner = HOST_NONE;
  write_reg(REG_ALLOC_SETTING, 32'h0000_0303, HOST_APB, 1'b1);
  write_reg(REG_ALLOC_CTRL, 32'h3, HOST_APB, 1'b1);
  check_registers();
  lock_owner = HOST_JTAG;
  write_reg(REG_ALLOC_SETTING + 12'h4, 32'h0000_0402, HOST_JTAG);
  model.write_setting(1, 32'h0000_0402);
  write_reg(REG_ALLOC_SETTING, 32'h0000_0303, HOST_APB, 1'b1);
  check_registers();
  lock_owner = HOST_APB;
  commit();
  check_registers();

  // A write to a read-only register changes nothing; its answer is not specified
  phase = "read-only registers";
  reg_access(1'b1, REG_ALLOC_STATUS, 32'hFFFF_FFFF, HOST_APB, data, error);
  reg_access(1'b1, REG_ALLOC_COUNTS, 32'hFFFF_FFFF, HOST_APB, data, error);
  reg_access(1'b1, REG_ALLOC_ACTIVE, 32'hFFFF_FFFF, HOST_APB, data, error);
  reg_access(1'b1, REG_ALLOC_SHADOW, 32'hFFFF_FFFF, HOST_APB, data, error);
  reg_access(1'b1, REG_ALLOC_STATE, 32'hFFFF_FFFF, HOST_APB, data, error);
  check_registers();

  phase = "unmapped";
  expect_unmapped(12'h820);
  expect_unmapped(12'h83C);
  if (Clusters < 16) begin
    expect_unmapped(REG_ALLOC_SETTING + RegAddrWidth'(4 * Clusters));
    expect_unmapped(12'h87C);
  end
  expect_unmapped(REG_ALLOC_ACTIVE + RegAddrWidth'(4 * Clusters));
  expect_unmapped(12'h8FC);
  if (FuseRecords < LargeRecords)
    expect_unmapped(REG_ALLOC_SHADOW + RegAddrWidth'(4 * FuseRecords));
  expect_unmapped(REG_ALLOC_STATE + RegAddrWidth'(4 * StateWords));
  expect_unmapped(12'hBFC);
  expect_unmapped(12'hC00);
  expect_unmapped(12'hD44);
  expect_unmapped(12'hFFC);
  check_registers();

  phase = "clear";
  clear_sticky();
  check_registers();
  settle();
endtask

// ============================================================================
// First register access and REQ packet in the cycle after reset
// ============================================================================

task automatic test_first_cycle();
  logic [31:0] raw[];
  alloc_status_t status;
  int unsigned first;

  phase = "first boot";
  random_die(raw);
  boot_die(raw);
  stage_all(2, 2);
  commit();
  settle();

  phase = "reset";
  assert_reset();
  repeat (3) @(posedge clk_i);
  prepare_boot();
  offer_in_reset = 1'b1;
  send(0, 8'h00, random_repair());
  @(posedge clk_i);
  @(posedge clk_i);
  reg_req       = '0;
  reg_req.valid = 1'b1;
  reg_req.host  = HOST_JTAG;
  reg_req.addr  = REG_ALLOC_STATUS;
  release_reset();
  @(posedge clk_i);
  reg_req <= '0;
  @(posedge clk_i);
  offer_in_reset = 1'b0;
  status = alloc_status_t'(reg_rsp.rdata);
  if (reg_rsp.error !== 1'b0 || reg_rsp.rdata !== 32'h0) begin
    fail($sformatf(
         "ALLOC_STATUS in the first cycle after reset reads %08h error %0b",
         reg_rsp.rdata,
         reg_rsp.error
         ));
  end
  if (!req_valid) fail("the REQ packet offered at reset release was taken during the boot read");

  // Settings after reset are zero, and a commit during the boot read is rejected
  phase = "commit during boot";
  for (int c = 0; c < Clusters; c++)
    expect_reg(REG_ALLOC_ACTIVE + RegAddrWidth'(4 * c), 32'h0, 32'h1F1F);
  stage_setting(0, 3, 0);
  if (boot_reads >= FuseRecords) fail("boot read too short for the case");
  commit(0, 1'b1, 1'b0);
  expect_reg(REG_ALLOC_STATUS, 32'h0, 32'h1);
  first = answer_log.size();
  wait_boot();
  drain();
  expect_answer(answer_log[first], MSG_SPARE_REFUSE, REFUSE_CAP,
                "request before any accepted commit");
  expect_reg(REG_ALLOC_STATUS, model.status_word(), 32'h0000_000F);
  settle();

  phase = "after boot";
  clear_sticky();
  stage_all(2, 2);
  commit();
  lrc_sync();
  request_and_wait(0);
  settle();
endtask

// ============================================================================
// Boot read classification
// ============================================================================

task automatic test_boot_classes();
  logic    [           31:0] raw      [];
  logic    [RepairWidth-1:0] repair;
  repair_t                   bad_sram;

  phase = "classes";
  random_die(raw);
  repair = random_repair();
  raw[0] = owned_record(0);
  raw[1] = '0;
  raw[2] = owned_record(1) ^ (32'h1 << 18);
  raw[3] = (owned_record(2 % Clusters) & ~AllocMarkerMask) | (32'h1 << AllocMarkerLow);
  raw[4] = owned_record(0) ^ (32'h1 << 3) ^ (32'h1 << 9);
  raw[5] = hw_ref_alloc::encode({1'b1, 3'b111, 4'd1, repair});
  raw[6] = hw_ref_alloc::encode({1'b0, 3'b110, 4'd1, repair});
  if (Clusters < 16) raw[7] = hw_ref_alloc::encode({1'b0, 3'b111, 4'(Clusters), repair});
  else raw[7] = hw_ref_alloc::encode({1'b0, 3'b011, 4'd2, repair});
  bad_sram = random_repair();
  if (Srams < MaxSrams) begin
    bad_sram.sram = SramWidth'(Srams + $urandom_range(MaxSrams - Srams - 1));
    raw[8] = hw_ref_alloc::make_record(2 % Clusters, bad_sram);
  end else begin
    raw[8] = hw_ref_alloc::encode({1'b0, 3'b101, 4'd2, repair});
  end
  raw[9]  = owned_record(1) ^ (32'h1 << 23);
  raw[10] = owned_record(2 % Clusters) ^ (32'h1 << 28);
  raw[11] = owned_record(3 % Clusters) ^ (32'h1 << 31);
  raw[12] = owned_record(0) ^ (32'h1 << 24) ^ (32'h1 << 5);
  raw[13] = 32'hFFFF_FFFF;
  raw[14] = owned_record(Clusters - 1);
  raw[15] = 32'h8000_0000;
  boot_die(raw);

  expect_boot_class(0, BOOT_OWNED, ECC_CLEAN);
  expect_boot_class(1, BOOT_FREE);
  expect_boot_class(2, BOOT_OWNED, ECC_CORRECTED);
  expect_boot_class(3, BOOT_LOST_MARKERS);
  expect_boot_class(4, BOOT_LOST_UNCORRECTABLE);
  expect_boot_class(5, BOOT_LOST_FIELDS);
  expect_boot_class(6, BOOT_LOST_FIELDS);
  expect_boot_class(7, BOOT_LOST_FIELDS);
  expect_boot_class(8, BOOT_LOST_FIELDS);
  expect_boot_class(9, BOOT_OWNED, ECC_CORRECTED);
  expect_boot_class(10, BOOT_OWNED, ECC_CORRECTED);
  expect_boot_class(11, BOOT_OWNED, ECC_CORRECTED);
  expect_boot_class(12, BOOT_LOST_UNCORRECTABLE);
  expect_boot_class(14, BOOT_OWNED, ECC_CLEAN);
  expect_boot_class(15, BOOT_LOST_MARKERS);
  settle();

  phase = "reboot";
  fabric_reset();
  wait_boot();
  settle();

  // Every free record granted from the pool, never a lost one
  phase = "grants";
  stage_all(0, 31);
  commit(1);
  dup_percent       = 10;
  stale_percent     = 5;
  malformed_percent = 0;
  run_traffic(FuseRecords + 8);
  settle();

  phase = "programmed reboot";
  fabric_reset();
  wait_boot();
  settle();
endtask

// Single errors at every bit are corrected; double errors are lost; triple
// errors go wherever the decoder takes them
task automatic test_boot_ecc();
  logic [31:0] raw[];

  phase = "single errors";
  raw   = new[FuseRecords];
  for (int r = 0; r < FuseRecords; r++) raw[r] = owned_record(r % Clusters) ^ (32'h1 << (r % 32));
  boot_die(raw);
  for (int r = 0; r < FuseRecords; r++) expect_boot_class(r, BOOT_OWNED, ECC_CORRECTED);
  settle();

  phase = "double errors";
  for (int r = 0; r < FuseRecords; r++) begin
    int unsigned a;
    int unsigned b;
    a = $urandom_range(31);
    b = (a + 1 + $urandom_range(30)) % 32;
    raw[r] = owned_record($urandom_range(Clusters - 1)) ^ (32'h1 << a) ^ (32'h1 << b);
  end
  boot_die(raw);
  for (int r = 0; r < FuseRecords; r++) begin
    if (model.boot_class[r] != BOOT_LOST_UNCORRECTABLE && model.boot_class[r] != BOOT_LOST_MARKERS)
      expect_boot_class(r, BOOT_LOST_UNCORRECTABLE);
  end
  settle();

  phase = "triple errors";
  for (int r = 0; r < FuseRecords; r++) begin
    logic [31:0] flips;
    flips = '0;
    while ($countones(flips) < 3) flips[$urandom_range(31)] = 1'b1;
    raw[r] = owned_record($urandom_range(Clusters - 1)) ^ flips;
  end
  boot_die(raw);
  settle();
  stage_all(0, 31);
  commit(1);
  run_traffic(FuseRecords / 2);
  settle();
  fabric_reset();
  wait_boot();
  settle();
endtask

// An owner past 28 records loses the rest, and a cluster at 28 is refused
task automatic test_boot_ceiling();
  logic [31:0] raw[];
  int unsigned first;
  int unsigned full;

  phase = "ceiling at boot";
  full  = 3 % Clusters;
  raw   = new[FuseRecords];
  foreach (raw[r]) raw[r] = '0;
  for (int r = 0; r <= RecordCeiling; r++) raw[r] = owned_record(full);
  raw[5] = raw[5] ^ (32'h1 << 11);
  raw[RecordCeiling+1] = owned_record(0);
  if (FuseRecords > 64) begin
    for (int r = 32; r < 32 + RecordCeiling + 3; r++) raw[r] = owned_record(5);
  end
  boot_die(raw);
  expect_boot_class(RecordCeiling - 1, BOOT_OWNED);
  expect_boot_class(RecordCeiling, BOOT_LOST_CEILING);
  if (model.owned[full] != RecordCeiling) fail("the case needs an owner at 28 records");
  settle();

  phase = "cluster at its ceiling";
  for (int c = 0; c < Clusters; c++) stage_setting(c, (c == full) ? 28 : 0, (c == full) ? 31 : 3);
  commit(1);
  first = answer_log.size();
  request_and_wait(full);
  expect_answer(answer_log[first], MSG_SPARE_REFUSE, REFUSE_CEILING, "owner at 28 records");
  request_and_wait(full);
  expect_answer(last_answer(), MSG_SPARE_REFUSE, REFUSE_CEILING, "owner at 28 records");
  request_and_wait((full + 1) % Clusters);
  expect_answer(last_answer(), MSG_SPARE_GRANT, -1, "pool grant beside a full owner");
  settle();

  phase = "reboot";
  fabric_reset();
  wait_boot();
  settle();
endtask

// Requests offered during the boot read wait behind the boot distribution
task automatic test_boot_wait();
  logic [31:0] raw[];

  phase = "first boot";
  random_die(raw);
  boot_die(raw);
  stage_all(2, 3);
  commit();
  settle();

  phase = "requests during the boot read";
  assert_reset();
  repeat (3) @(posedge clk_i);
  prepare_boot();
  release_reset();
  repeat (5) @(posedge clk_i);
  rsp_ready_percent = 40;
  for (int c = 0; c < Clusters; c++) send_new(c, 0);
  repeat (20) @(posedge clk_i);
  if (boot_reads >= FuseRecords) fail("boot read too short for the case");
  wait_boot();
  drain();
  settle();

  phase = "requests during the boot distribution";
  assert_reset();
  repeat (3) @(posedge clk_i);
  prepare_boot();
  rsp_ready_percent = 5;
  release_reset();
  while (boot_reads < FuseRecords) @(posedge clk_i);
  for (int c = 0; c < Clusters; c++) send_new(c, 0);
  wait_boot();
  rsp_ready_percent = 100;
  drain();
  lrc_sync();
  stage_all(2, 3);
  commit();
  for (int c = 0; c < Clusters; c++) send_new(c, 0);
  drain();
  settle();
endtask

// ============================================================================
// Duplicates and retries
// ============================================================================

// Mailbox Protocol test 3: a request and the same packet after its answer
task automatic test_retry_twice();
  int unsigned first;
  boot_blank();
  stage_all(2, 0);
  commit(1);

  phase = "copy after the answer";
  first = answer_log.size();
  send_new(0);
  drain();
  send_again(0);
  drain();
  if (answer_log.size() != first + 2 || answer_log[first] != answer_log[first+1]) begin
    fail("the two answers to one request differ");
  end
  expect_answer(answer_log[first], MSG_SPARE_GRANT, 0, "first request");
  if (model.owned[0] != 1 || model.waiting_count() != 1) fail("the case needs one record taken");
  settle();

  phase = "copy after programming";
  send_again(0);
  drain();
  if (answer_log[answer_log.size()-1] != answer_log[first]) fail("late copy answered differently");
  settle();

  phase = "refusal copy";
  for (int i = 0; i < 3; i++) begin
    lrc_sync();
    first = answer_log.size();
    send_new(1);
    drain();
    send_again(1);
    send_again(1, 3);
    drain();
    if (answer_log[first] != answer_log[first+1] || answer_log[first] != answer_log[first+2]) begin
      fail("copies of one request answered differently");
    end
  end
  settle();
endtask

// Mailbox Protocol test 5 and counterexample 5: a copy in the next cycles
task automatic test_dup_close();
  int unsigned first;
  boot_blank();
  stage_all(4, 1);
  commit(1);

  for (int gap = 0; gap < 4; gap++) begin
    phase = $sformatf("copy %0d cycles behind", gap);
    lrc_sync();
    first = answer_log.size();
    send_new(gap % Clusters);
    send_again(gap % Clusters, gap);
    drain();
    if (answer_log.size() != first + 2 || answer_log[first] != answer_log[first+1]) begin
      fail("original and close copy answered differently");
    end
  end

  phase = "interleaved copies";
  lrc_sync();
  first = answer_log.size();
  send_new(1);
  send_new(2 % Clusters);
  send_again(1);
  send_again(2 % Clusters);
  send_again(1);
  drain();
  if (answer_log[first] != answer_log[first+2] || answer_log[first] != answer_log[first+4] ||
      answer_log[first+1] != answer_log[first+3]) begin
    fail("interleaved copies answered differently");
  end
  settle();
endtask

// A retry crossing its own late grant, and a late copy after the next request
task automatic test_retry_cross();
  int unsigned first;
  boot_blank();
  stage_all(3, 0);
  commit(1);

  phase = "copy after the grant was sent";
  first = answer_log.size();
  send_new(0);
  drain();
  send_again(0);
  drain();
  if (answer_log[first] != answer_log[first+1]) fail("grant and its repeat differ");

  phase = "copy while the grant waits";
  rsp_stall = 1'b1;
  first = answer_log.size();
  send_new(1);
  repeat (30) @(posedge clk_i);
  send_again(1);
  repeat (30) @(posedge clk_i);
  rsp_stall = 1'b0;
  drain();
  if (answer_log.size() != first + 2 || answer_log[first] != answer_log[first+1]) begin
    fail("grant and the crossing retry differ");
  end
  expect_answer(answer_log[first], MSG_SPARE_GRANT, -1, "crossing retry");

  phase = "late copy after the next request";
  first = answer_log.size();
  send_new(1);
  drain();
  send(1, lrc_seq[1] - 8'd2, lrc_repair[1]);
  send(1, lrc_seq[1] - 8'd1, lrc_repair[1]);
  drain();
  if (answer_log.size() != first + 2) fail("late copy of an older request answered");
  if (model.stale_count != 1) fail("the case needs one stale copy");
  settle();
endtask

// ============================================================================
// Pool and reserve
// ============================================================================

// Mailbox Protocol test 4 and counterexample 4
task automatic test_pool_reserve();
  int unsigned extra;
  int unsigned free;
  int unsigned unused;
  int unsigned first;
  int unsigned k;

  boot_blank();

  phase = "pool use of cluster 1";
  extra = (FuseRecords / 4 < 20) ? FuseRecords / 4 : 20;
  for (int c = 0; c < Clusters; c++) stage_setting(c, 2, (c == 1) ? extra : 0);
  commit(1);
  first = answer_log.size();
  for (int i = 0; i < extra + 3; i++) request_and_wait(1);
  if (count_answers(first, 1, MSG_SPARE_GRANT) != extra + 2)
    fail("the case needs 2 plus cap grants");
  expect_answer(last_answer(), MSG_SPARE_REFUSE, REFUSE_CAP, "cluster 1 at its cap");

  // Quotas raised so that two pool records remain beyond the reserve
  phase = "quotas raised";
  free = model.free_count();
  unused = free - 2;
  k = 0;
  for (int c = 0; c < Clusters; c++) begin
    int unsigned quota;
    if (c == 1) begin
      stage_setting(c, 2, 28);
      continue;
    end
    quota = unused / (Clusters - 1) + ((k < unused % (Clusters - 1)) ? 1 : 0);
    stage_setting(c, quota, 2);
    k++;
  end
  commit(1);
  if (model.unused_quota() != free - 2) fail("the case needs two pool records");

  phase = "pool grant against reserved records";
  first = answer_log.size();
  request_and_wait(1);
  request_and_wait(1);
  request_and_wait(1);
  expect_answer(answer_log[first], MSG_SPARE_GRANT, -1, "first pool record");
  expect_answer(answer_log[first+1], MSG_SPARE_GRANT, -1, "second pool record");
  expect_answer(answer_log[first+2], MSG_SPARE_REFUSE, REFUSE_POOL, "pool request at the reserve");

  phase = "requests inside quota";
  first = answer_log.size();
  for (int c = 0; c < Clusters; c++) begin
    if (c == 1) continue;
    for (int i = 0; i < model.quota[c]; i++) request_and_wait(c);
    if (count_answers(first, c, MSG_SPARE_GRANT) != model.quota[c])
      fail($sformatf("cluster %0d refused inside its quota", c));
    request_and_wait(c);
    expect_answer(last_answer(), MSG_SPARE_REFUSE, REFUSE_POOL, "request beyond quota");
  end
  settle();
endtask

// Mailbox Protocol test 7: quotas hold every usable record
task automatic test_pool_exhausted();
  logic        [31:0] raw    [];
  int unsigned        usable;
  int unsigned        left   [Clusters];
  int unsigned        first;
  bit                 busy;

  phase = "boot with a lost record";
  raw   = new[FuseRecords];
  foreach (raw[r]) raw[r] = '0;
  raw[FuseRecords/2] = 32'h0040_0001;
  boot_die(raw);
  if (model.lost_count() != 1) fail("the case needs one lost record");
  usable = FuseRecords - 1;
  for (int c = 0; c < Clusters; c++) begin
    stage_setting(c, usable / Clusters + ((c < usable % Clusters) ? 1 : 0), 3);
  end
  commit(1);

  phase = "all clusters back to back";
  first = answer_log.size();
  for (int c = 0; c < Clusters; c++) left[c] = model.quota[c] + 2;
  do begin
    busy = 1'b0;
    for (int c = 0; c < Clusters; c++) begin
      if (left[c] != 0) busy = 1'b1;
      if (left[c] != 0 && !lrc_out[c]) begin
        send_new(c, 0);
        left[c]--;
      end
    end
    @(posedge clk_i);
  end while (busy || lrc_any_out());
  drain();
  for (int c = 0; c < Clusters; c++) begin
    if (count_answers(
            first, c, MSG_SPARE_GRANT
        ) != model.quota[c] || count_answers(
            first, c, MSG_SPARE_REFUSE, REFUSE_POOL
        ) != 2) begin
      fail($sformatf(
           "cluster %0d: %0d grants and %0d POOL refusals, the case needs %0d and 2",
           c,
           count_answers(
               first, c, MSG_SPARE_GRANT
           ),
           count_answers(
               first, c, MSG_SPARE_REFUSE, REFUSE_POOL
           ),
           model.quota[c]
           ));
    end
  end
  if (model.free_count() != 0) fail("records left after the quotas were used");
  settle();
endtask

// Mailbox Protocol test 8: two clusters race for the last pool record
task automatic test_last_pool_race();
  logic [31:0] raw[];
  int unsigned first;
  int unsigned reserve;

  phase = "boot";
  reserve = 2 % Clusters;
  raw = new[FuseRecords];
  foreach (raw[r]) raw[r] = '0;
  spread_owned(raw, 0, FuseRecords - 9, Clusters);
  boot_die(raw);
  for (int c = 0; c < Clusters; c++) begin
    if (c == reserve) stage_setting(c, model.owned[c] + 4, 0);
    else stage_setting(c, 0, (c < 2) ? 28 : 0);
  end
  commit(1);

  phase = "pool filled to one record";
  while (model.free_count() > model.unused_quota() + 1) request_and_wait(0);

  phase = "race";
  lrc_sync();
  first = answer_log.size();
  send_new(0, 0);
  send_new(1, 0);
  drain();
  expect_answer(answer_log[first], MSG_SPARE_GRANT, -1, "first over-quota request");
  expect_answer(answer_log[first+1], MSG_SPARE_REFUSE, REFUSE_POOL, "second over-quota request");

  phase = "over-quota request beside a reserved one";
  lrc_sync();
  first = answer_log.size();
  send_new(1, 0);
  send_new(reserve, 0);
  drain();
  expect_answer(answer_log[first], MSG_SPARE_REFUSE, REFUSE_POOL, "over-quota request");
  expect_answer(answer_log[first+1], MSG_SPARE_GRANT, -1, "request inside quota");
  lrc_sync();
  first = answer_log.size();
  send_new(reserve, 0);
  send_new(0, 0);
  drain();
  expect_answer(answer_log[first], MSG_SPARE_GRANT, -1, "request inside quota");
  expect_answer(answer_log[first+1], MSG_SPARE_REFUSE, REFUSE_POOL, "over-quota request");

  phase = "race in the other order";
  for (int c = 0; c < Clusters; c++) begin
    if (c == reserve) stage_setting(c, model.owned[c] + 1, 0);
  end
  commit(1);
  lrc_sync();
  first = answer_log.size();
  send_new(1, 0);
  send_new(0, 0);
  drain();
  expect_answer(answer_log[first], MSG_SPARE_GRANT, -1, "first over-quota request");
  expect_answer(answer_log[first+1], MSG_SPARE_REFUSE, REFUSE_POOL, "second over-quota request");
  settle();
endtask

// Mailbox Protocol test 9: RSP held while requests stream in
task automatic test_rsp_backpressure();
  int unsigned total;
  int unsigned taken;
  boot_blank();
  stage_all(3, 2);
  commit(1);

  phase = "stalled";
  rsp_stall = 1'b1;
  total = 0;
  for (int round = 0; round < 4; round++) begin
    for (int c = 0; c < Clusters; c++) begin
      logic [RepairWidth-1:0] repair;
      repair = random_repair();
      send(c, 8'(round), repair);
      total++;
      if ($urandom_range(2) == 0) begin
        send(c, 8'(round), repair);
        total++;
      end
    end
  end
  repeat (600) @(posedge clk_i);
  taken = accepted_packets;
  $display("alloc back-pressure: %0d of %0d packets taken while RSP was held", taken, total);
  if (taken >= total) fail("every packet taken while RSP was held");
  if (rsp_valid !== 1'b1) fail("no answer offered while RSP was held");

  phase = "released";
  rsp_stall = 1'b0;
  rsp_ready_percent = 30;
  drain();
  settle();

  phase = "random back-pressure";
  lrc_sync();
  rsp_ready_percent = 10;
  dup_percent = 20;
  stale_percent = 5;
  run_traffic(20 * Clusters);
  rsp_ready_percent = 100;
  settle();
endtask

// Mailbox Protocol test 10: cap and ceiling, in the order of the grant rule
task automatic test_ceiling_cap();
  int unsigned first;
  boot_blank();

  phase = "settings at reset";
  request_and_wait(2 % Clusters);
  expect_answer(last_answer(), MSG_SPARE_REFUSE, REFUSE_CAP, "request before any commit");

  phase = "cap";
  for (int c = 0; c < Clusters; c++) begin
    if (c == 0) stage_setting(c, 0, 3);
    else if (c == 1) stage_setting(c, 28, 5);
    else stage_setting(c, 0, 0);
  end
  commit(1);
  first = answer_log.size();
  for (int i = 0; i < 5; i++) request_and_wait(0);
  if (count_answers(
          first, 0, MSG_SPARE_GRANT
      ) != 3 || count_answers(
          first, 0, MSG_SPARE_REFUSE, REFUSE_CAP
      ) != 2) begin
    fail("cluster 0 not refused with CAP at quota plus cap");
  end
  if (Clusters > 2) begin
    request_and_wait(2);
    expect_answer(last_answer(), MSG_SPARE_REFUSE, REFUSE_CAP, "cluster with cap zero");
  end

  phase = "ceiling";
  first = answer_log.size();
  for (int i = 0; i < 30; i++) request_and_wait(1);
  if (count_answers(
          first, 1, MSG_SPARE_GRANT
      ) != 28 || count_answers(
          first, 1, MSG_SPARE_REFUSE, REFUSE_CEILING
      ) != 2) begin
    fail("cluster 1 not refused with CEILING at 28 records");
  end

  phase = "ceiling before cap";
  stage_setting(1, 28, 0);
  commit(1);
  request_and_wait(1);
  expect_answer(last_answer(), MSG_SPARE_REFUSE, REFUSE_CEILING, "28 records and cap reached");
  settle();
endtask

// Mailbox Protocol test 11: over-quota owner and a lost record at boot
task automatic test_settings_reject();
  logic [31:0] raw[];
  int unsigned others;

  phase = "boot";
  raw   = new[FuseRecords];
  foreach (raw[r]) raw[r] = '0;
  for (int r = 0; r < 6; r++) raw[r] = owned_record(0);
  raw[6] = 32'h00C0_0000;
  boot_die(raw);
  if (model.owned[0] != 6 || model.lost_count() != 1) fail("the case needs 6 owned and 1 lost");

  phase  = "sum over the usable records";
  others = FuseRecords - 6;
  stage_setting(0, 2, 0);
  for (int c = 1; c < Clusters; c++) begin
    stage_setting(c, others / (Clusters - 1) + ((c - 1 < others % (Clusters - 1)) ? 1 : 0), 0);
  end
  commit(0);
  check_registers();

  phase = "quota over 28";
  clear_sticky();
  stage_setting(0, 29, 0);
  for (int c = 1; c < Clusters; c++) stage_setting(c, 0, 0);
  commit(0);
  check_registers();

  phase = "valid setting";
  clear_sticky();
  others = FuseRecords - 7;
  stage_setting(0, 2, 0);
  for (int c = 1; c < Clusters; c++) begin
    stage_setting(c, others / (Clusters - 1) + ((c - 1 < others % (Clusters - 1)) ? 1 : 0), 0);
  end
  commit(1);
  check_registers();
  request_and_wait(0);
  expect_answer(last_answer(), MSG_SPARE_REFUSE, REFUSE_CAP, "owner over its quota, cap zero");

  phase = "refused writes";
  write_reg(REG_ALLOC_SETTING, 32'h0000_0300, HOST_JTAG, 1'b1);
  write_reg(REG_ALLOC_CTRL, 32'h1, HOST_JTAG, 1'b1);
  check_registers();

  phase = "room for one pool record";
  stage_setting(0, 2, 6);
  stage_setting(1, model.staged_quota[1] - 1, 0);
  commit(1);
  request_and_wait(0);
  expect_answer(last_answer(), MSG_SPARE_GRANT, -1, "pool record beyond the reserve");
  request_and_wait(0);
  expect_answer(last_answer(), MSG_SPARE_REFUSE, REFUSE_POOL, "pool at the reserve");
  settle();
endtask

// ============================================================================
// Malformed and stale requests
// ============================================================================

task automatic test_malformed();
  head_t head;
  int unsigned first;
  boot_blank();
  stage_all(3, 0);
  commit(1);

  phase = "malformed packets";
  first = answer_log.size();
  for (int kind = 0; kind < 5; kind++) begin
    head = head_t'(model.req_payload(1, lrc_seq[1], random_repair()));
    case (kind)
      0: head.mtype = MSG_SPARE_GRANT;
      1: head.len = 4'd2;
      2: head.len = 4'd2;
      3: head.fields[21:18] = 4'(2 % Clusters);
      default: head.mtype = MSG_REG_RD;
    endcase
    push_flit(head, 1'b1, kind != 2, 0);
    if (kind == 2) push_flit({$urandom, $urandom}, 1'b0, 1'b1, 0);
    send_new(0, 0);
    drain();
  end
  if (answer_log.size() != first + 5) fail("a malformed packet was answered");
  if (!model.protocol_error) fail("the case needs the protocol error");
  settle();
  expect_reg(REG_ALLOC_STATUS, 32'h8, 32'h8);
  clear_sticky();
  settle();

  // Reserved fields and the lookahead field are ignored
  phase              = "reserved fields";
  head               = head_t'(model.req_payload(1, lrc_seq[1], random_repair()));
  head.fields[31:22] = 10'h2A5;
  head.la_port       = PORT_EAST;
  lrc_out[1]         = 1'b1;
  lrc_tag[1]         = lrc_seq[1];
  lrc_repair[1]      = head.fields[RepairWidth-1:0];
  push_flit(head, 1'b1, 1'b1, 0);
  drain();
  expect_answer(last_answer(), MSG_SPARE_GRANT, -1, "request with reserved bits set");
  if (model.protocol_error) fail("model flags reserved bits");
  settle();
endtask

task automatic test_stale();
  int unsigned first;
  boot_blank();
  stage_all(2, 0);
  commit(1);

  phase = "stale after reset";
  first = answer_log.size();
  send(0, 8'hFF, random_repair());
  send(0, 8'h05, random_repair());
  drain();
  if (answer_log.size() != first || model.stale_count != 2)
    fail("the case needs two stale packets");
  send_new(0);
  send_again(0);
  drain();
  send(0, 8'hFF, random_repair());
  send(0, 8'h02, random_repair());
  drain();
  if (answer_log.size() != first + 2 || model.stale_count != 4) fail("stale packets answered");
  settle();

  phase = "saturation";
  for (int i = 0; i < 300; i++) send(1, 8'h80 + 8'(i % 3), random_repair(), i % 2);
  drain();
  expect_reg(REG_ALLOC_COUNTS, 32'h00FF_0000, 32'h00FF_0000);
  lrc_sync();
  request_and_wait(1);
  expect_answer(last_answer(), MSG_SPARE_GRANT, -1, "first request after stale packets");
  settle();
endtask

// ============================================================================
// Resets
// ============================================================================

// Mailbox Protocol test 13: reset with a request in the pipeline and one offered
task automatic test_reset_request();
  int unsigned first;
  int unsigned taken;
  for (int delay = 0; delay < 4; delay++) begin
    phase = $sformatf("reset %0d cycles after a request was taken", delay);
    boot_blank();
    stage_all(4, 0);
    commit(1);
    request_and_wait(0);
    settle();
    taken = accepted_packets;
    send_new(0, 0);
    send_new(1, 0);
    while (accepted_packets == taken) @(posedge clk_i);
    repeat (delay) @(posedge clk_i);
    fabric_reset(4, 1'b1);
    wait_boot();
    if (model.owned[0] == 0) fail("the record programmed before the reset is missing");

    phase = $sformatf("after reset %0d", delay);
    first = answer_log.size();
    send(0, 8'hFF, random_repair());
    send_new(0);
    send_new(1);
    drain();
    if (answer_log.size() != first + 2) fail("the case needs two answers after the reset");
    expect_answer(answer_log[first], MSG_SPARE_REFUSE, REFUSE_CAP, "request 0 after reset");
    if (answer_log[first].tag != 8'h00 || answer_log[first+1].tag != 8'h00)
      fail("sequence did not restart");
    settle();
    stage_all(4, 0);
    commit(1);
    request_and_wait(0);
    settle();
  end
endtask

// Reset during programming and during the boot read
task automatic test_reset_programming();
  for (int round = 0; round < 3; round++) begin
    int unsigned stop;
    phase = $sformatf("programming round %0d", round);
    if (round == 0) boot_blank();
    stage_all(3, 4);
    commit();
    for (int c = 0; c < Clusters; c++) send_new(c, 0);
    drain();
    for (int c = 0; c < Clusters; c++) send_new(c, 0);
    stop = 5 + $urandom_range(40);
    while (prog_ops.size() < stop) @(posedge clk_i);
    repeat ($urandom_range(6)) @(posedge clk_i);
    assert_reset(1'b1);
    repeat (10) @(posedge clk_i);
    prepare_boot();
    release_reset();

    phase = $sformatf("boot read round %0d", round);
    while (boot_reads < 3 + round) @(posedge clk_i);
    fabric_reset(2);
    wait_boot();
    settle();
  end
  phase = "reboot";
  fabric_reset();
  wait_boot();
  settle();
endtask

// A reset at each step of one record's programming, then the next boot, with
// the cut pulse lost and with it blown
task automatic test_half_programmed();
  for (int mode = 0; mode < 2; mode++) begin
    u_fuse.set_cut_blows(mode[0]);
    for (int step = 0; step < 5; step++) begin
      logic [31:0] want;
      int unsigned data_bits;
      int unsigned stop;
      int unsigned markers;
      phase = $sformatf("cut pulse %s, step %0d", mode ? "blown" : "lost", step);
      boot_blank();
      stage_setting(0, 2, 0);
      commit(1);
      send_new(0);
      drain();
      want      = model.target[0];
      data_bits = $countones(want & ~AllocMarkerMask);
      stop      = (step == 0) ? data_bits / 2 : data_bits + step;
      while (prog_ops.size() < stop) @(posedge clk_i);
      @(posedge clk_i);
      while (!fuse_req.strobe) @(posedge clk_i);
      fabric_reset(4, 1'b1);

      // Markers blown: those acknowledged, and the cut one when it blows
      markers = (step == 0) ? 0 : step - 1;
      if (mode == 1 && step >= 1 && step <= 3) markers++;
      if (step == 0) expect_boot_class(0, (stop == 0 && mode == 0) ? BOOT_FREE : BOOT_LOST_MARKERS);
      else if (markers < 2) expect_boot_class(0, BOOT_LOST_MARKERS);
      else if (markers == 2) expect_boot_class(0, BOOT_OWNED, ECC_CORRECTED);
      else expect_boot_class(0, BOOT_OWNED, ECC_CLEAN);
      wait_boot();
      settle();

      phase = $sformatf("cut pulse %s, after step %0d", mode ? "blown" : "lost", step);
      stage_setting(0, 2, 0);
      commit(1);
      request_and_wait(0);
      expect_answer(last_answer(), MSG_SPARE_GRANT, (model.boot_class[0] == BOOT_FREE) ? 0 : 1,
                    "request after reboot");
      settle();
      fabric_reset();
      wait_boot();
      settle();
    end
  end
  u_fuse.set_cut_blows(1'b0);
endtask

// ============================================================================
// Verify failures
// ============================================================================

// Fault on the record the next grant of a cluster takes
task automatic plant_fault(int unsigned record, logic [31:0] want, int kind);
  int unsigned b;
  case (kind)
    0: begin
      b = target_bit(want, 1'b1);
      u_fuse.add_stuck0(record, b);
      image.stuck0[record][b] = 1'b1;
    end
    1: begin
      b = target_bit(want, 1'b0);
      u_fuse.add_stuck1(record, b);
      image.stuck1[record][b] = 1'b1;
    end
    2: begin
      b = AllocMarkerLow + 1;
      u_fuse.add_stuck0(record, b);
      image.stuck0[record][b] = 1'b1;
    end
    default: begin
      b = target_bit(want, 1'b1);
      u_fuse.add_weak(record, b);
      image.weak_mask[record][b] = 1'b1;
    end
  endcase
endtask

task automatic faulty_grant(int unsigned cluster, int first_kind, int want_failures,
                            int second_kind = -1);
  logic        [RepairWidth-1:0] repair;
  logic        [           31:0] want;
  int                            record;
  int unsigned                   failures_before;
  repair = random_repair();
  want   = hw_ref_alloc::make_record(cluster, repair);
  record = model.lowest_free();
  plant_fault(record, want, first_kind);
  if (second_kind >= 0) plant_fault(record + 1, want, second_kind);
  failures_before = model.verify_failures;
  send_repair(cluster, repair);
  drain();
  expect_answer(last_answer(), MSG_SPARE_GRANT, -1, "grant to a faulty record");
  settle();
  if (model.verify_failures != failures_before + want_failures) begin
    fail($sformatf(
         "%0d verify failures, the case needs %0d",
         model.verify_failures - failures_before,
         want_failures
         ));
  end
endtask

task automatic test_verify_relocate();
  int unsigned first_lost;
  boot_blank();
  stage_all(6, 0);
  commit(1);

  phase = "stuck-at-0 data bit";
  first_lost = model.lowest_free();
  faulty_grant(0, 0, 1);
  phase = "stuck-at-1 bit";
  faulty_grant(0, 1, 1);
  phase = "stuck-at-0 marker, corrected";
  faulty_grant(0, 2, 0);
  phase = "weak bit";
  faulty_grant(1, 3, 1);
  phase = "two faulty records in a row";
  faulty_grant(1, 0, 2, 1);
  request_and_wait(0);
  settle();

  phase = "reboot";
  fabric_reset();
  expect_boot_class(first_lost, BOOT_LOST_MARKERS);
  expect_boot_class(first_lost + 1, BOOT_OWNED);
  wait_boot();
  settle();
endtask

task automatic test_verify_no_spare();
  logic [31:0] raw[];
  int unsigned last;
  int unsigned first;

  last  = Clusters - 1;

  phase = "relocation takes the last free record";
  raw   = new[FuseRecords];
  foreach (raw[r]) raw[r] = '0;
  spread_owned(raw, 0, FuseRecords - 2, last);
  boot_die(raw);
  for (int c = 0; c < Clusters; c++) stage_setting(c, (c == last) ? 2 : 0, 0);
  commit(1);
  faulty_grant(last, 0, 1);
  if (!model.reserve_broken || model.fuse_no_spare)
    fail("the case needs a broken reserve and a spare");
  first = answer_log.size();
  request_and_wait(last);
  expect_answer(answer_log[first], MSG_SPARE_REFUSE, REFUSE_NO_RECORD,
                "request inside quota, no record");
  settle();
  fabric_reset();
  wait_boot();
  settle();

  phase = "no spare record";
  raw   = new[FuseRecords];
  foreach (raw[r]) raw[r] = '0;
  spread_owned(raw, 0, FuseRecords - 1, last);
  boot_die(raw);
  for (int c = 0; c < Clusters; c++) stage_setting(c, (c == last) ? 1 : 0, 0);
  commit(1);
  faulty_grant(last, 1, 1);
  if (!model.fuse_no_spare) fail("the case needs fuse_no_spare");
  request_and_wait(last);
  settle();
  clear_sticky();
  settle();
  fabric_reset();
  wait_boot();
  settle();
endtask

// Weak bit, then a supply loss during programming
task automatic test_weak_supply();
  int unsigned loss;
  boot_blank();
  stage_all(2, 0);
  commit(1);

  phase = "weak bit";
  faulty_grant(0, 3, 1);

  phase = "supply loss";
  if (u_fuse.pulse_count() != image.pulses) fail("pulse counts of the macro and the model differ");
  loss = image.pulses + 3;
  u_fuse.supply_loss(loss);
  image.loss_armed = 1'b1;
  image.loss_pulse = loss;
  send_new(1);
  drain();
  settle();
  if (!model.fuse_no_spare) fail("the case needs every record lost");
  if (model.free_count() != 0) fail("free records left after the supply loss");

  phase = "supply back";
  u_fuse.supply_release();
  image.loss_armed = 1'b0;
  fabric_reset();
  wait_boot();
  settle();
  stage_all(2, 0);
  commit(1);
  request_and_wait(1);
  expect_answer(last_answer(), MSG_SPARE_GRANT, -1, "grant after the supply is back");
  settle();
endtask

// ============================================================================
// Throughput and random streams
// ============================================================================

// Every cluster sends its next request as soon as its answer arrives
task automatic test_burst();
  int unsigned rounds[Clusters];
  bit          busy;
  boot_blank();
  stage_all(FuseRecords / (2 * Clusters), 2);
  commit(1);
  rsp_ready_percent = 100;

  phase = "back to back";
  latency_count = 0;
  latency_sum   = 0;
  latency_worst = 0;
  req_stalls    = 0;
  for (int c = 0; c < Clusters; c++) rounds[c] = 40;
  do begin
    busy = 1'b0;
    for (int c = 0; c < Clusters; c++) begin
      if (rounds[c] != 0) busy = 1'b1;
      if (rounds[c] != 0 && !lrc_out[c]) begin
        send_new(c, 0);
        rounds[c]--;
      end
    end
    @(posedge clk_i);
  end while (busy || lrc_any_out());
  drain();
  $display("alloc burst: %0d requests, %0d cycles offered and not taken", latency_count,
           req_stalls);
  if (req_stalls != 0)
    fail($sformatf("requests of different clusters held for %0d cycles", req_stalls));
  if (latency_worst > AnswerTarget) begin
    fail($sformatf("worst answer latency %0d cycles, target %0d", latency_worst, AnswerTarget));
  end
  settle();
endtask

task automatic test_random();
  logic [31:0] raw[];
  int unsigned epochs;
  int unsigned requests;
  epochs   = (Clusters > 4) ? 2 : 3;
  requests = (Clusters > 4) ? 400 : 150;
  for (int epoch = 0; epoch < epochs; epoch++) begin
    phase = $sformatf("epoch %0d boot", epoch);
    random_die(raw);
    boot_die(raw);
    settle();
    rsp_ready_percent = 30 + $urandom_range(70);
    dup_percent       = 10;
    stale_percent     = 4;
    malformed_percent = 2;
    gap_max           = 3;
    settings_every    = 40;

    phase             = $sformatf("epoch %0d traffic", epoch);
    stage_all(1, 4);
    commit();
    run_traffic(requests);
    settle();

    phase = $sformatf("epoch %0d reboot", epoch);
    fabric_reset();
    wait_boot();
    settle();
    random_settings();
    run_traffic(requests / 2);
    settle();
  end
  settings_every = 0;
endtask
