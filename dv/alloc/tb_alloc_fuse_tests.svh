// ============================================================================
// tb_alloc_fuse_tests.svh  Fuse commit, retry and timing tests
// ============================================================================

// ============================================================================
// Common steps
// ============================================================================

// Blank die booted with program on grant left clear, every quota set
task automatic commit_mode_boot(int unsigned quota, int unsigned cap = 0);
  on_grant_after_boot = 1'b0;
  strict_done         = 1'b1;
  boot_blank();
  stage_all(quota, cap);
  commit(1);
endtask

function automatic alloc_status_t status_of(logic [31:0] data);
  return alloc_status_t'(data);
endfunction

task automatic expect_commit_active(bit want, string where);
  logic [31:0] data;
  read_reg(REG_ALLOC_STATUS, data);
  if (status_of(data).fuse_commit_active != want) begin
    fail($sformatf("%s: fuse_commit_active reads %0b", where, status_of(data).fuse_commit_active));
  end
endtask

// Waiting records stay unprogrammed without a commit
task automatic expect_no_programming(int unsigned cycles, string where);
  repeat (cycles) @(posedge clk_i);
  if (prog_ops.size() != 0 || fuse_req.strobe) begin
    fail($sformatf("%s: %0d fuse accesses without a commit", where, prog_ops.size()));
  end
  expect_reg(REG_ALLOC_COUNTS, model.counts_word());
  expect_reg(REG_ALLOC_STATUS, model.status_word(model.waiting_count() != 0));
endtask

task automatic expect_result(int unsigned programmed, int unsigned retried, int unsigned relocated,
                             string where);
  if (model.result_programmed != programmed || model.result_retried != retried ||
      model.result_relocated != relocated) begin
    fail($sformatf(
         "%s: the model's commit counts %0d %0d %0d, the case needs %0d %0d %0d",
         where,
         model.result_programmed,
         model.result_retried,
         model.result_relocated,
         programmed,
         retried,
         relocated
         ));
  end
  expect_reg(REG_ALLOC_FUSE_RESULT, model.result_word());
endtask

// Fault of one kind on a chosen bit of a record
task automatic plant_bit(int unsigned record, int unsigned index, int kind);
  case (kind)
    0: begin
      u_fuse.add_stuck0(record, index);
      image.stuck0[record][index] = 1'b1;
    end
    1: begin
      u_fuse.add_stuck1(record, index);
      image.stuck1[record][index] = 1'b1;
    end
    default: begin
      u_fuse.add_weak(record, index);
      image.weak_mask[record][index] = 1'b1;
    end
  endcase
endtask

// Records of a cluster holding one repair, as the last boot read them
function automatic int unsigned owned_copies(int unsigned cluster, logic [RepairWidth-1:0] repair);
  int unsigned count;
  count = 0;
  for (int r = 0; r < FuseRecords; r++) begin
    if (model.state[r] == RECORD_OWNED && model.owner[r] == cluster &&
        model.shadow[r][RepairWidth-1:0] == repair)
      count++;
  end
  return count;
endfunction

task automatic reboot();
  fabric_reset();
  wait_boot();
  settle();
endtask

// ============================================================================
// Fuse commit meeting a grant and a relocation
// ============================================================================

// Records granted while a commit runs are programmed by the same commit
task automatic test_commit_grant();
  int unsigned first;
  commit_mode_boot(6);

  phase = "grants without a commit";
  for (int c = 0; c < Clusters; c++) request_and_wait(c);
  request_and_wait(0);
  expect_no_programming(2000, "grants without a commit");
  if (model.waiting_count() != Clusters + 1) fail("the case needs every grant waiting");

  phase = "commit";
  fuse_commit(1);
  repeat (200) @(posedge clk_i);
  expect_commit_active(1'b1, "commit under way");
  first = answer_log.size();
  send_new(1);
  send_new(2 % Clusters);
  drain();
  expect_answer(answer_log[first], MSG_SPARE_GRANT, -1, "grant during the commit");
  expect_commit_active(1'b1, "after the grant");
  settle();
  expect_result(Clusters + 3, 0, 0, "commit with grants");
  if (model.waiting_count() != 0) fail("records left waiting after the commit");

  phase = "grant after the commit";
  request_and_wait(3 % Clusters);
  expect_no_programming(1500, "grant after the commit");
  settle();

  phase = "reboot";
  reboot();
  if (model.owned[3%Clusters] != 1) fail("the uncommitted grant must be lost at the reboot");
  for (int c = 0; c < Clusters; c++) stage_setting(c, 6, 0);
  commit(1);
  request_and_wait(3 % Clusters);
  fuse_commit(1);
  settle();
  expect_result(1, 0, 0, "commit after the reboot");
  reboot();
endtask

// A relocation made inside a commit is programmed by it
task automatic test_commit_relocate();
  logic        [RepairWidth-1:0] repair;
  logic        [           31:0] want;
  int unsigned                   record;
  commit_mode_boot(6);

  phase = "faulty record in a commit";
  for (int c = 0; c < Clusters; c++) request_and_wait(c);
  repair = random_repair();
  want   = hw_ref_alloc::make_record(0, repair);
  record = model.lowest_free();
  plant_bit(record, target_bit(want, 1'b1), 0);
  send_repair(0, repair);
  drain();
  request_and_wait(1 % Clusters);
  fuse_commit(1);
  settle();
  expect_result(Clusters + 2, 0, 1, "commit with a relocation");
  if (model.state[record] != RECORD_LOST) fail("the faulty record must be lost");

  phase  = "stuck-at-1 bit and a relocation in a row";
  want   = hw_ref_alloc::make_record(2 % Clusters, repair);
  record = model.lowest_free();
  plant_bit(record, target_bit(want, 1'b0), 1);
  plant_bit(record + 1, target_bit(want, 1'b1), 0);
  send_repair(2 % Clusters, repair);
  drain();
  fuse_commit(1);
  settle();
  expect_result(1, 0, 2, "two relocations");

  phase = "reboot";
  fabric_reset();
  expect_boot_class(record, BOOT_LOST_MARKERS);
  expect_boot_class(record + 1, BOOT_LOST_MARKERS);
  expect_boot_class(record + 2, BOOT_OWNED, ECC_CLEAN);
  wait_boot();
  settle();
  if (owned_copies(2 % Clusters, repair) != 1) fail("the repair must boot from exactly one record");
endtask

// Uncommitted grants at the next boot, then a reset in mid-commit
task automatic test_commit_reset();
  phase = "uncommitted grants";
  commit_mode_boot(2);
  for (int c = 0; c < Clusters; c++) send_new(c, 0);
  drain();
  expect_no_programming(500, "uncommitted grants");
  fabric_reset();
  for (int r = 0; r < Clusters; r++) expect_boot_class(r, BOOT_FREE);
  wait_boot();
  settle();

  for (int round = 0; round < 3; round++) begin
    int unsigned stop;
    phase = $sformatf("commit round %0d", round);
    stage_all(2 * (round + 1), 0);
    commit(1);
    lrc_sync();
    for (int c = 0; c < Clusters; c++) send_new(c, 0);
    drain();
    for (int c = 0; c < Clusters; c++) send_new(c, 0);
    drain();
    if (model.waiting_count() == 0) fail("the case needs records waiting");
    fuse_commit(1);
    stop = 3 + $urandom_range(60);
    while (prog_ops.size() < stop) @(posedge clk_i);
    repeat ($urandom_range(40)) @(posedge clk_i);
    assert_reset(1'b1);
    repeat (6) @(posedge clk_i);
    prepare_boot();
    release_reset();
    wait_boot();
    settle();
  end

  phase = "reboot";
  reboot();
endtask

// ============================================================================
// Judgement by the boot classification
// ============================================================================

task automatic test_marker_stuck();
  logic        [RepairWidth-1:0] repair;
  int unsigned                   kept;
  int unsigned                   kept_retry;
  int unsigned                   failed;
  commit_mode_boot(6);

  phase = "one marker stuck, no retry";
  kept  = model.lowest_free();
  plant_bit(kept, AllocMarkerLow + 1, 0);
  request_and_wait(0);
  fuse_commit(1);
  settle();
  expect_result(1, 0, 0, "one marker stuck");
  if (model.state[kept] != RECORD_OWNED) fail("a record with one marker stuck must be kept");

  phase  = "two markers stuck";
  repair = random_repair();
  failed = model.lowest_free();
  plant_bit(failed, AllocMarkerLow, 0);
  plant_bit(failed, AllocMarkerLow + 2, 0);
  send_repair(1 % Clusters, repair);
  drain();
  fuse_commit(1);
  settle();
  expect_result(1, 0, 1, "two markers stuck");

  phase = "one marker stuck, two retry rounds";
  fuse_ctrl(1'b0, 2);
  kept_retry = model.lowest_free();
  plant_bit(kept_retry, AllocMarkerLow + 2, 0);
  request_and_wait(2 % Clusters);
  fuse_commit(1);
  settle();
  expect_result(1, 1, 0, "one marker stuck with retries");

  phase = "reboot";
  fabric_reset();
  expect_boot_class(kept, BOOT_OWNED, ECC_CORRECTED);
  expect_boot_class(failed, BOOT_LOST_MARKERS);
  expect_boot_class(failed + 1, BOOT_OWNED, ECC_CLEAN);
  expect_boot_class(kept_retry, BOOT_OWNED, ECC_CORRECTED);
  wait_boot();
  settle();
  if (owned_copies(1 % Clusters, repair) != 1) fail("the repair must boot from exactly one record");
endtask

// ============================================================================
// Retry rounds
// ============================================================================

// A weak data bit and a weak marker each blown by one retry round
task automatic test_retry_weak();
  logic        [RepairWidth-1:0] repair;
  logic        [           31:0] want;
  int unsigned                   record;
  commit_mode_boot(6);
  fuse_ctrl(1'b0, 1);

  phase  = "weak data bit, one round";
  repair = random_repair();
  want   = hw_ref_alloc::make_record(0, repair);
  record = model.lowest_free();
  plant_bit(record, target_bit(want, 1'b1), 2);
  send_repair(0, repair);
  drain();
  fuse_commit(1);
  settle();
  expect_result(1, 1, 0, "weak data bit");

  phase  = "weak marker, one round";
  record = model.lowest_free();
  plant_bit(record, AllocMarkerLow, 2);
  request_and_wait(1 % Clusters);
  fuse_commit(1);
  settle();
  expect_result(1, 1, 0, "weak marker");

  phase = "two weak bits, one round each";
  fuse_ctrl(1'b0, 7);
  repair = random_repair();
  want   = hw_ref_alloc::make_record(2 % Clusters, repair);
  record = model.lowest_free();
  plant_bit(record, target_bit(want, 1'b1), 2);
  plant_bit(record, AllocMarkerLow + 2, 2);
  send_repair(2 % Clusters, repair);
  drain();
  fuse_commit(1);
  settle();
  expect_result(1, 1, 0, "two weak bits");

  phase  = "stuck bit, every round used";
  repair = random_repair();
  want   = hw_ref_alloc::make_record(3 % Clusters, repair);
  record = model.lowest_free();
  plant_bit(record, target_bit(want, 1'b1), 0);
  send_repair(3 % Clusters, repair);
  drain();
  fuse_commit(1);
  settle();
  expect_result(1, 1, 1, "stuck bit with seven rounds");
  reboot();
endtask

// With a retry limit of 0 a weak bit fails its record at once
task automatic test_retry_zero();
  logic        [RepairWidth-1:0] repair;
  logic        [           31:0] want;
  int unsigned                   record;
  commit_mode_boot(6);

  phase  = "weak data bit, no round";
  repair = random_repair();
  want   = hw_ref_alloc::make_record(0, repair);
  record = model.lowest_free();
  plant_bit(record, target_bit(want, 1'b1), 2);
  send_repair(0, repair);
  drain();
  fuse_commit(1);
  settle();
  expect_result(1, 0, 1, "weak data bit without rounds");

  phase  = "weak marker, no round";
  record = model.lowest_free();
  plant_bit(record, AllocMarkerLow + 1, 2);
  request_and_wait(1 % Clusters);
  fuse_commit(1);
  settle();
  expect_result(1, 0, 0, "weak marker without rounds, corrected");

  phase = "program on grant, no round";
  fuse_ctrl(1'b1, 0);
  strict_done = 1'b0;
  repair      = random_repair();
  want        = hw_ref_alloc::make_record(2 % Clusters, repair);
  record      = model.lowest_free();
  plant_bit(record, target_bit(want, 1'b1), 2);
  send_repair(2 % Clusters, repair);
  drain();
  settle();
  if (model.state[record] != RECORD_LOST) fail("the weak record must fail without rounds");
  reboot();
endtask

// ============================================================================
// Timing registers
// ============================================================================

// Every access of the boot read and of programming at the register's times
task automatic check_access_times(int unsigned strobe, int unsigned pulse, int unsigned recover,
                                  string where);
  foreach (read_strobes[i]) begin
    if (read_strobes[i] != strobe) begin
      fail($sformatf("%s: read strobe of %0d cycles, want %0d", where, read_strobes[i], strobe));
    end
  end
  foreach (write_pulses[i]) begin
    if (write_pulses[i] != pulse) begin
      fail($sformatf("%s: program pulse of %0d cycles, want %0d", where, write_pulses[i], pulse));
    end
  end
  for (int i = 1; i < u_fuse.ops.size(); i++) begin
    if (u_fuse.ops[i-1].write && u_fuse.ops[i].low_cycles < recover) begin
      fail($sformatf(
           "%s: strobe low for %0d cycles after a pulse, want at least %0d",
           where,
           u_fuse.ops[i].low_cycles,
           recover
           ));
    end
  end
  read_strobes.delete();
  write_pulses.delete();
  u_fuse.clear_log();
endtask

task automatic test_short_pulse();
  logic [31:0] raw[];
  int unsigned last;
  int unsigned record;

  phase = "reset timing";
  last  = Clusters - 1;
  raw   = new[FuseRecords];
  foreach (raw[r]) raw[r] = '0;
  spread_owned(raw, 0, FuseRecords - 1, last);
  read_strobes.delete();
  write_pulses.delete();
  u_fuse.clear_log();
  on_grant_after_boot = 1'b0;
  strict_done         = 1'b1;
  boot_die(raw);
  check_access_times(FuseReadStrobeMax, FusePulseMax, FuseRecoveryMax, "boot read");
  expect_reg(REG_ALLOC_FUSE_TIMING, model.timing_word());

  phase = "pulse below the macro's minimum";
  for (int c = 0; c < Clusters; c++) stage_setting(c, (c == last) ? 1 : 0, 0);
  commit(1);
  record = model.lowest_free();
  request_and_wait(last);
  fuse_timing(FuseReadStrobeMin, FusePulseMin / 2, FuseRecoveryMin, 1);
  u_fuse.set_allow_short(1'b1);
  fuse_commit(1);
  settle();
  if (u_fuse.short_pulses == 0) fail("the macro saw no short pulse");
  check_access_times(FuseReadStrobeMin, FusePulseMin / 2, FuseRecoveryMin, "short pulses");
  expect_result(0, 0, 1, "short pulses");
  if (!model.fuse_no_spare) fail("the case needs the record failed with no spare left");
  u_fuse.set_allow_short(1'b0);

  phase = "reboot after short pulses";
  fabric_reset();
  expect_boot_class(record, BOOT_FREE);
  wait_boot();
  settle();

  phase = "weak bits blown at the minimum times";
  for (int c = 0; c < Clusters; c++) stage_setting(c, (c == last) ? 1 : 0, 0);
  commit(1);
  request_and_wait(last);
  fuse_timing(FuseReadStrobeMin, FusePulseMin, FuseRecoveryMin, 1);
  read_strobes.delete();
  write_pulses.delete();
  u_fuse.clear_log();
  fuse_commit(1);
  settle();
  check_access_times(FuseReadStrobeMin, FusePulseMin, FuseRecoveryMin, "minimum times");
  expect_result(1, 0, 0, "minimum times");
  if ((u_fuse.weak_bits(record) & model.target[record]) != 0) begin
    fail("bits of the target left weak after pulses of the minimum time");
  end

  phase = "reboot";
  fabric_reset();
  expect_boot_class(record, BOOT_OWNED, ECC_CLEAN);
  wait_boot();
  settle();
endtask

// ============================================================================
// Retry right behind its original
// ============================================================================

task automatic test_retry_behind();
  int unsigned first;
  commit_mode_boot(4, 2);

  for (int round = 0; round < 3; round++) begin
    phase = $sformatf("copies in consecutive cycles, round %0d", round);
    lrc_sync();
    first = answer_log.size();
    for (int c = 0; c < Clusters; c++) begin
      send_new(c, 0);
      send_again(c, 0);
    end
    drain();
    if (answer_log.size() != first + 2 * Clusters) fail("the case needs two answers a cluster");
    for (int c = 0; c < Clusters; c++) begin
      int unsigned seen;
      int          index;
      seen  = 0;
      index = -1;
      for (int i = first; i < answer_log.size(); i++) begin
        if (answer_log[i].cluster != c) continue;
        seen++;
        if (index < 0) index = i;
        else if (answer_log[i] != answer_log[index]) fail("original and copy answered differently");
      end
      if (seen != 2) fail($sformatf("cluster %0d has %0d answers", c, seen));
      expect_answer(answer_log[index], MSG_SPARE_GRANT, -1, "original inside the quota");
    end
    if (model.waiting_count() != Clusters * (round + 1)) fail("one record a request must wait");
    check_registers();
  end

  phase = "commit";
  fuse_commit(1);
  settle();
  expect_result(3 * Clusters, 0, 0, "commit of the copies' records");
  reboot();
  for (int c = 0; c < Clusters; c++) begin
    if (model.owned[c] != 3)
      fail($sformatf("cluster %0d boots with %0d records", c, model.owned[c]));
  end
endtask

// ============================================================================
// Refused commits and timing writes
// ============================================================================

task automatic test_commit_refused();
  logic [31:0] raw  [];
  logic [31:0] data;

  phase               = "commit during the boot read";
  on_grant_after_boot = 1'b0;
  strict_done         = 1'b1;
  raw                 = new[FuseRecords];
  foreach (raw[r]) raw[r] = '0;
  load_die(raw);
  prepare_boot();
  release_reset();
  repeat (20) @(posedge clk_i);
  if (boot_reads >= FuseRecords) fail("boot read too short for the case");
  fuse_commit(0);
  read_reg(REG_ALLOC_STATUS, data);
  if (!status_of(data).fuse_commit_refused || status_of(data).fuse_commit_active)
    fail($sformatf("ALLOC_STATUS %08h after a commit in the boot read", data));
  wait_boot();
  settle();
  clear_sticky();
  settle();

  phase = "commit with nothing waiting";
  fuse_commit(1);
  repeat (4) @(posedge clk_i);
  expect_commit_active(1'b0, "empty commit");
  settle();
  expect_result(0, 0, 0, "empty commit");

  phase = "commit during a commit";
  stage_all(6, 0);
  commit(1);
  for (int c = 0; c < Clusters; c++) request_and_wait(c);
  fuse_commit(1);
  repeat (300) @(posedge clk_i);
  fuse_commit(0);
  expect_commit_active(1'b1, "after the refused commit");
  request_and_wait(0);
  repeat (300) @(posedge clk_i);
  fuse_commit(0);
  settle();
  expect_result(Clusters + 1, 0, 0, "commit that refused two others");
  expect_reg(REG_ALLOC_STATUS, model.status_word(), 32'h0000_01FF);
  clear_sticky();
  settle();

  phase = "commit without the lock";
  request_and_wait(1 % Clusters);
  write_reg(REG_ALLOC_FUSE_COMMIT, 32'h1, HOST_JTAG, 1'b1);
  lock_owner = HOST_NONE;
  write_reg(REG_ALLOC_FUSE_COMMIT, 32'h1, HOST_APB, 1'b1);
  lock_owner = HOST_APB;
  write_reg(REG_ALLOC_FUSE_COMMIT, 32'h0);
  expect_no_programming(300, "commit writes that start nothing");
  fuse_commit(1);
  settle();
  expect_result(1, 0, 0, "commit after the refused writes");
endtask

task automatic test_timing_refused();
  phase = "timing writes outside a commit";
  commit_mode_boot(6);
  fuse_timing(0, 30, 8, 0);
  fuse_timing(6, 0, 8, 0);
  fuse_timing(6, 30, 1, 0);
  fuse_timing(6, 30, 2, 1);
  fuse_timing(6, 30, 8, 1);
  write_reg(REG_ALLOC_FUSE_TIMING, 32'h0008_1E07, HOST_JTAG, 1'b1);
  write_reg(REG_ALLOC_FUSE_CTRL, 32'hFFFF_FFFF);
  model.write_fuse_ctrl(32'hFFFF_FFFF);
  check_registers();
  fuse_ctrl(1'b0, 0);
  model_write(CALL_TIMING, REG_ALLOC_FUSE_TIMING, 32'hFFFF_FFFF, 1);
  check_registers();
  fuse_timing(6, 30, 8, 1);

  phase = "timing write during a commit";
  for (int c = 0; c < Clusters; c++) request_and_wait(c);
  read_strobes.delete();
  write_pulses.delete();
  u_fuse.clear_log();
  fuse_commit(1);
  repeat (100) @(posedge clk_i);
  fuse_timing(4, 40, 10, 0);
  repeat (100) @(posedge clk_i);
  expect_commit_active(1'b1, "after the refused timing write");
  settle();
  check_access_times(6, 30, 8, "commit after a refused timing write");
  expect_reg(REG_ALLOC_FUSE_TIMING, model.timing_word());

  phase = "timing write after the commit";
  fuse_timing(4, 40, 10, 1);
  request_and_wait(0);
  fuse_commit(1);
  settle();
  check_access_times(4, 40, 10, "commit at the new timing");
  reboot();
endtask
