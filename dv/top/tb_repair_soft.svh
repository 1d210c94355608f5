// ============================================================================
// tb_repair_soft.svh  Soft repair, fuse commit and repair-gate tests
// ============================================================================

// ============================================================================
// Steps
// ============================================================================

task automatic set_soft_enable(input host_e host, input int unsigned cluster, input bit enable);
  hw_path_packet packets[$];
  packets.push_back(write_reg(cluster, lrc_reg(CREG_LRC_CONFIG), 32'(enable)));
  run_packets(host, packets);
  lrc[cluster].soft_enable = enable;
endtask

task automatic set_program_on_grant(input host_e host, input bit on_grant);
  alloc_fuse_ctrl_t control;
  control                  = '0;
  control.program_on_grant = on_grant;
  host_write(host, REG_ALLOC_FUSE_CTRL, 32'(control), "ALLOC_FUSE_CTRL");
  alloc.write_fuse_ctrl(32'(control));
endtask

task automatic start_fuse_commit(input host_e host);
  host_write(host, REG_ALLOC_FUSE_COMMIT, 32'h1, "ALLOC_FUSE_COMMIT");
  check(alloc.fuse_commit(), "the model refuses the fuse commit");
endtask

// Two runs of one SRAM sent back to back: the first finds the planted fault,
// the second must pass on the repair that the first caused
task automatic run_and_rerun(input host_e host, input int unsigned cluster, input int unsigned sram,
                             input int unsigned row_bits, input int unsigned col_bits);
  hw_path_packet first;
  hw_path_packet second;
  hw_path_packet packets[$];
  plan_mbist(cluster, sram, row_bits, col_bits, 1'b1, first);
  check(step_march.status == STATUS_FAIL, $sformatf(
        "cluster %0d SRAM %0d: first run predicted %s", cluster, sram, step_march.status.name()));
  plan_mbist(cluster, sram, row_bits, col_bits, 1'b1, second);
  check(step_march.status == STATUS_OK, $sformatf(
        "cluster %0d SRAM %0d: rerun predicted %s on the soft repair",
        cluster,
        sram,
        step_march.status.name()
        ));
  cluster_settle();
  packets.push_back(first);
  packets.push_back(second);
  run_packets(host, packets);
  wait_lrc_idle(host, one_cluster(cluster));
endtask

// Fuse records of one cluster on SRAMs 2 to 8, which hold no defect
task automatic preload_records(input int unsigned cluster, input int unsigned count);
  for (int r = 0; r < count; r++) begin
    repair_t        value;
    logic    [31:0] record;
    value =
        hw_ref_lrc::make_repair(2 + r / 4, ((r % 4) < 2) ? REPAIR_ROW : REPAIR_COL, r % 2, 3 + r);
    record = hw_ref_alloc::make_record(cluster, value);
    u_harness.u_fuse.preload(r, record);
    image.blown[r] = record;
  end
endtask

// ============================================================================
// Soft repair and an immediate rerun
// ============================================================================

task automatic test_soft_rerun();
  int unsigned cluster;
  int unsigned sram;
  cluster = 1 % Clusters;
  sram    = 1;

  bring_up(1'b1, 2, 0);
  set_program_on_grant(HOST_APB, 1'b0);
  set_soft_enable(HOST_APB, cluster, 1'b1);
  plant_cell(cluster, sram, 7, 3, 17);
  run_and_rerun(HOST_APB, cluster, sram, 4, 2);
  check(lrc[cluster].entries_used() == 1 && lrc[cluster].state[0] == ENTRY_GRANTED, $sformatf(
        "cluster %0d: the model holds%s, the case needs one granted entry",
        cluster,
        lrc[cluster].entries_text()
        ));
  check_state(HOST_APB, "after the soft repair and its rerun");

  // The granted record waits for a fuse commit, and a later run passes
  pass_run(HOST_APB, cluster, sram, 4, 2);
  start_fuse_commit(HOST_APB);
  wait_fuse(HOST_APB);
  check_state(HOST_APB, "after the fuse commit");
  quiet(HOST_APB, "after the soft repair");
  release_lock(HOST_APB);
endtask

// ============================================================================
// A refused soft repair works until the next reset
// ============================================================================

task automatic test_soft_refuse();
  int unsigned cluster;
  int unsigned sram;
  cluster = Clusters - 1;
  sram    = Srams - 1;

  // Settings at zero, so every request is refused
  bring_up(1'b0);
  set_soft_enable(HOST_APB, cluster, 1'b1);
  plant_cell(cluster, sram, 9, 3, 2);
  run_and_rerun(HOST_APB, cluster, sram, 4, 2);
  check(lrc[cluster].state[0] == ENTRY_SOFT_REFUSED && !lrc[cluster].unrepaired[sram], $sformatf(
        "cluster %0d: the model holds%s, the case needs one soft refused entry",
        cluster,
        lrc[cluster].entries_text()
        ));
  check_state(HOST_APB, "after the refused soft repair");
  pass_run(HOST_APB, cluster, sram, 4, 2);
  check_state(HOST_APB, "after a later run");
  quiet(HOST_APB, "after the refused soft repair");
  release_lock(HOST_APB);

  // The soft entry is lost at reset, so the next boot's run finds the fault
  // and, with the enable clear after reset, asks for a record and is refused
  fabric_reset();
  bring_up(1'b0);
  check_state(HOST_APB, "after the reboot");
  repair_run(HOST_APB, cluster, sram, 4, 2);
  check(
      step_march.status == STATUS_FAIL && lrc[cluster].unrepaired[sram] &&
        lrc[cluster].entries_used() == 0,
      "the model does not find the fault again after the reset");
  check_state(HOST_APB, "after the run of the reboot");
  quiet(HOST_APB, "after the reboot");
  release_lock(HOST_APB);
endtask

// ============================================================================
// Cache full: 28 fuse-loaded entries, 4 soft entries, then no free entry
// ============================================================================

task automatic test_soft_full();
  int unsigned cluster;
  int unsigned first_sram;
  int unsigned second_sram;
  cluster     = Clusters - 1;
  first_sram  = 1;
  second_sram = Srams - 1;

  preload_records(cluster, RecordCeiling);
  fabric_reset();
  bring_up(1'b1, 0, 0);
  check(lrc[cluster].entries_used() == RecordCeiling, $sformatf(
        "cluster %0d boots with %0d entries", cluster, lrc[cluster].entries_used()));
  check_state(HOST_APB, "after the boot of 28 records");
  set_soft_enable(HOST_APB, cluster, 1'b1);

  // Two rows that must take the spare rows, and two single cells that the
  // search then covers with the spare columns, fill the last four entries
  plant_row(cluster, first_sram, 5, 1, 3);
  plant_row(cluster, first_sram, 25, 3, 20);
  plant_cell(cluster, first_sram, 10, 2, 6);
  plant_cell(cluster, first_sram, 15, 0, 28);
  run_and_rerun(HOST_APB, cluster, first_sram, 5, 2);
  check(lrc[cluster].entries_used() == LrcEntries, $sformatf(
        "cluster %0d: the model holds%s, the case needs every entry",
        cluster,
        lrc[cluster].entries_text()
        ));
  check_state(HOST_APB, "after the soft entries fill the cache");

  // The next repair finds no free entry: reported unrepaired, nothing requested
  plant_cell(cluster, second_sram, 7, 3, 17);
  repair_run(HOST_APB, cluster, second_sram, 4, 2);
  check(lrc[cluster].no_entry && lrc[cluster].unrepaired[second_sram],
        "the model does not report the SRAM unrepaired");
  check_state(HOST_APB, "after a repair with no free entry");
  quiet(HOST_APB, "with the cache full");
  release_lock(HOST_APB);
endtask

// ============================================================================
// MBIST run sent during the boot waits for the boot's chain load
// ============================================================================

task automatic test_boot_mbist();
  int unsigned   cluster;
  int unsigned   sram;
  logic [31:0]   value;
  logic [7:0]    seq_before;
  hw_path_packet packet;
  hw_path_packet packets[$];
  cluster = 1 % Clusters;
  sram    = 1;

  // Wafer sort: the repair is programmed behind its grant
  bring_up(1'b1, 2, 0);
  set_program_on_grant(HOST_APB, 1'b1);
  plant_cell(cluster, sram, 12, 1, 9);
  repair_run(HOST_APB, cluster, sram, 4, 2);
  wait_fuse(HOST_APB);
  check_state(HOST_APB, "after the repair");
  release_lock(HOST_APB);

  // The cluster loses its wrapper registers across the reset, and its first
  // chain load after power-up runs before the cache holds its records
  power_off(cluster);
  fabric_reset();
  power_up(cluster);
  claim(HOST_APB);
  plan_mbist(cluster, sram, 4, 2, 1'b1, packet);
  check(step_march.status == STATUS_OK, "the rerun after the reboot is not predicted to pass");
  seq_before = lrc[cluster].seq;
  host_read(HOST_APB, REG_ALLOC_STATUS, value, "ALLOC_STATUS");
  check(!value[0], "the boot ended before the run was sent; the case needs it during the boot");
  cluster_settle();
  packets.push_back(packet);
  run_packets(HOST_APB, packets);
  wait_alloc_boot();
  wait_lrc_boot(HOST_APB, all_clusters());
  wait_lrc_idle(HOST_APB, one_cluster(cluster));
  check(lrc[cluster].seq == seq_before, "a spare request after the run of the boot");
  check_state(HOST_APB, "after the run sent during the boot");
  quiet(HOST_APB, "after the run sent during the boot");
  release_lock(HOST_APB);
endtask

// ============================================================================
// Service: repairs held until a fuse commit, reboot, records read back
// ============================================================================

task automatic test_service();
  int unsigned first_cluster;
  int unsigned second_cluster;
  int unsigned sram;
  logic [31:0] value;
  first_cluster  = 0;
  second_cluster = Clusters - 1;
  sram           = 1;

  bring_up(1'b1, 2, 1);
  set_program_on_grant(HOST_APB, 1'b0);
  plant_row(first_cluster, sram, 5, 1, 3);
  plant_cell(second_cluster, sram, 7, 3, 17);
  repair_run(HOST_APB, first_cluster, sram, 5, 2);
  repair_run(HOST_APB, second_cluster, sram, 4, 2);
  check(alloc.waiting_count() == 2, $sformatf(
        "%0d records waiting, the case needs 2", alloc.waiting_count()));
  check_state(HOST_APB, "with the grants waiting");
  pass_run(HOST_APB, first_cluster, sram, 5, 2);
  pass_run(HOST_APB, second_cluster, sram, 4, 2);
  check(u_harness.u_fuse.ops.size() == 0, "fuse accesses before the commit");

  start_fuse_commit(HOST_APB);
  wait_fuse(HOST_APB);
  host_read(HOST_APB, REG_ALLOC_FUSE_RESULT, value, "ALLOC_FUSE_RESULT");
  check(value == alloc.result_word(), $sformatf(
        "ALLOC_FUSE_RESULT %08h, expected %08h", value, alloc.result_word()));
  check_state(HOST_APB, "after the fuse commit");
  quiet(HOST_APB, "after the fuse commit");
  release_lock(HOST_APB);

  // The records come back at the reboot, and the SRAMs pass without a request
  fabric_reset();
  bring_up(1'b0);
  check(lrc[first_cluster].entries_used() == 1 && lrc[second_cluster].entries_used() == 1,
        "the records do not come back at the reboot");
  check_state(HOST_APB, "after the reboot");
  pass_run(HOST_APB, first_cluster, sram, 5, 2);
  pass_run(HOST_APB, second_cluster, sram, 4, 2);
  check_state(HOST_APB, "after the reruns of the reboot");
  quiet(HOST_APB, "after the reboot");
  release_lock(HOST_APB);
endtask

// ============================================================================
// Fuse registers from both hosts, refusals and the fuse-done interrupt
// ============================================================================

task automatic expect_hub_reg(input host_e host, input logic [11:0] addr, input logic [31:0] want,
                              input string what);
  logic [31:0] value;
  host_read(host, addr, value, what);
  check(value == want, $sformatf(
        "%s read by %s: %08h, expected %08h", what, host_name(host), value, want));
endtask

task automatic expect_fuse_regs(input string where);
  expect_hub_reg(HOST_APB, REG_ALLOC_FUSE_CTRL, alloc.fuse_ctrl_word(), where);
  expect_hub_reg(HOST_JTAG, REG_ALLOC_FUSE_CTRL, alloc.fuse_ctrl_word(), where);
  expect_hub_reg(HOST_APB, REG_ALLOC_FUSE_COMMIT, 32'h0, where);
  expect_hub_reg(HOST_JTAG, REG_ALLOC_FUSE_TIMING, alloc.timing_word(), where);
  expect_hub_reg(HOST_APB, REG_ALLOC_FUSE_TIMING, alloc.timing_word(), where);
  expect_hub_reg(HOST_JTAG, REG_ALLOC_FUSE_RESULT, alloc.result_word(), where);
endtask

task automatic expect_irq(input bit want, input string where);
  repeat (4) @(posedge clk);
  check(irq === want, $sformatf("%s: irq_o %b, expected %0b", where, irq, want));
endtask

function automatic logic [31:0] timing_value(int unsigned strobe, int unsigned pulse,
                                             int unsigned recover);
  alloc_fuse_timing_t timing;
  timing               = '0;
  timing.read_strobe   = FuseStrobeWidth'(strobe);
  timing.program_pulse = FusePulseWidth'(pulse);
  timing.recovery      = FuseRecoveryWidth'(recover);
  return timing;
endfunction

task automatic test_fuse_regs();
  host_e              hosts   [2];
  logic        [31:0] value;
  int unsigned        cluster;
  hosts[0] = HOST_APB;
  hosts[1] = HOST_JTAG;
  cluster  = 1 % Clusters;

  // Reset values, read by both hosts with the lock free
  wait_alloc_boot();
  expect_fuse_regs("reset values");
  expect_hub_reg(HOST_JTAG, REG_ALLOC_FUSE_TIMING, timing_value(
                 FuseReadStrobeMax, FusePulseMax, FuseRecoveryMax),
                 "ALLOC_FUSE_TIMING reset value");
  claim(HOST_APB);
  wait_lrc_boot(HOST_APB, all_clusters());
  release_lock(HOST_APB);

  // Each host in turn owns the lock: writes read back by both, reserved bits
  // read zero, and the other host's writes change nothing
  foreach (hosts[h]) begin
    host_e other;
    other = hosts[1-h];
    claim(hosts[h]);
    host_write(hosts[h], REG_ALLOC_FUSE_CTRL, 32'hFFFF_FFFF, "ALLOC_FUSE_CTRL");
    alloc.write_fuse_ctrl(32'hFFFF_FFFF);
    host_write(hosts[h], REG_ALLOC_FUSE_TIMING, 32'hFFFF_FFFF, "ALLOC_FUSE_TIMING");
    check(alloc.write_timing(32'hFFFF_FFFF), "the model refuses the timing write");
    expect_fuse_regs("all ones written");
    host_write_refused(other, REG_ALLOC_FUSE_CTRL, 32'h0, "ALLOC_FUSE_CTRL");
    host_write_refused(other, REG_ALLOC_FUSE_TIMING, timing_value(4, 24, 6), "ALLOC_FUSE_TIMING");
    host_write_refused(other, REG_ALLOC_FUSE_COMMIT, 32'h1, "ALLOC_FUSE_COMMIT");
    expect_fuse_regs("writes without the lock");
    host_write_error(hosts[h], REG_ALLOC_FUSE_TIMING, timing_value(0, 24, 6), "zero strobe");
    host_write_error(hosts[h], REG_ALLOC_FUSE_TIMING, timing_value(4, 24, 1), "short recovery");
    value = timing_value(4 + h, 24 + h, 6 + h);
    host_write(hosts[h], REG_ALLOC_FUSE_TIMING, value, "ALLOC_FUSE_TIMING");
    check(alloc.write_timing(value), "the model refuses the timing write");
    host_write(hosts[h], REG_ALLOC_FUSE_CTRL, 32'h0000_0030, "ALLOC_FUSE_CTRL");
    alloc.write_fuse_ctrl(32'h0000_0030);
    expect_fuse_regs("values written");
    release_lock(hosts[h]);
  end

  // A commit with nothing waiting raises the fuse-done interrupt, which the
  // enable masks and a write of one clears
  claim(HOST_APB);
  host_write(HOST_APB, REG_IRQ_ENABLE, 32'h0000_0080, "IRQ_ENABLE");
  expect_irq(1'b0, "enable set, no fuse-done");
  start_fuse_commit(HOST_APB);
  do begin
    host_read(HOST_APB, REG_ALLOC_STATUS, value, "ALLOC_STATUS");
  end while (value[7]);
  expect_irq(1'b1, "fuse commit ended");
  host_write(HOST_APB, REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE");
  expect_irq(1'b0, "fuse-done masked");
  host_read(HOST_APB, REG_IRQ_STATUS, value, "IRQ_STATUS");
  check(value[IRQ_FUSE_DONE], $sformatf("IRQ_STATUS %08h without the fuse-done bit", value));
  host_write(HOST_APB, REG_IRQ_ENABLE, 32'h0000_0080, "IRQ_ENABLE");
  expect_irq(1'b1, "fuse-done enabled again");
  wait_fuse(HOST_APB);
  expect_irq(1'b0, "fuse-done cleared");
  host_write(HOST_APB, REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE");

  // Records to commit, at the slowest timing so that the commit outlasts a
  // JTAG access
  commit_settings(HOST_APB, 4, 0);
  set_program_on_grant(HOST_APB, 1'b0);
  host_write(HOST_APB, REG_ALLOC_FUSE_TIMING, 32'hFFFF_FFFF, "ALLOC_FUSE_TIMING");
  check(alloc.write_timing(32'hFFFF_FFFF), "the model refuses the timing write");
  plant_row(cluster, 1, 5, 1, 3);
  plant_column(cluster, 1, 2, 6, 10, 10);
  plant_cell(cluster, 2, 7, 3, 17);
  repair_run(HOST_APB, cluster, 1, 5, 2);
  repair_run(HOST_APB, cluster, 2, 4, 2);
  check(alloc.waiting_count() == 3, $sformatf(
        "%0d records waiting, the case needs 3", alloc.waiting_count()));
  release_lock(HOST_APB);

  // Over JTAG: a second commit and a timing write during the commit are refused
  claim(HOST_JTAG);
  start_fuse_commit(HOST_JTAG);
  host_write_error(HOST_JTAG, REG_ALLOC_FUSE_COMMIT, 32'h1, "second fuse commit");
  check(!alloc.fuse_commit(), "the model accepts the second fuse commit");
  value = timing_value(FuseReadStrobeMin, FusePulseMin, FuseRecoveryMin);
  host_write_error(HOST_JTAG, REG_ALLOC_FUSE_TIMING, value, "timing during a commit");
  check(!alloc.write_timing(value), "the model accepts the timing write during the commit");
  host_read(HOST_JTAG, REG_ALLOC_STATUS, value, "ALLOC_STATUS");
  check(value[8], $sformatf("ALLOC_STATUS %08h after the refused commit", value));
  wait_fuse(HOST_JTAG);
  release_lock(HOST_JTAG);

  // Over APB: the sticky refusal is cleared, and a commit during the boot read is refused
  claim(HOST_APB);
  check_state(HOST_APB, "after the commit over JTAG");
  host_write(HOST_APB, REG_ALLOC_CTRL, 32'h2, "ALLOC_CTRL clear");
  alloc.clear_sticky();
  check_state(HOST_APB, "after the clear");
  release_lock(HOST_APB);
  fabric_reset();
  claim(HOST_APB);
  host_read(HOST_APB, REG_ALLOC_STATUS, value, "ALLOC_STATUS");
  check(!value[0], "the boot ended before the commit; the case needs it during the boot");
  host_write_error(HOST_APB, REG_ALLOC_FUSE_COMMIT, 32'h1, "fuse commit during the boot");
  check(!alloc.fuse_commit(), "the model accepts the commit during the boot");
  release_lock(HOST_APB);
  wait_alloc_boot();
  claim(HOST_APB);
  wait_lrc_boot(HOST_APB, all_clusters());
  check_state(HOST_APB, "after the reboot");
  quiet(HOST_APB, "after the reboot");
  release_lock(HOST_APB);
endtask
