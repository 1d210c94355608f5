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
  check(step_march.status == STATUS_FAIL,
        $sformatf("cluster %0d SRAM %0d: first run predicted %s", cluster, sram,
                  step_march.status.name()));
  plan_mbist(cluster, sram, row_bits, col_bits, 1'b1, second);
  check(step_march.status == STATUS_OK,
        $sformatf("cluster %0d SRAM %0d: rerun predicted %s on the soft repair", cluster, sram,
                  step_march.status.name()));
  cluster_settle();
  packets.push_back(first);
  packets.push_back(second);
  run_packets(host, packets);
  wait_lrc_idle(host, one_cluster(cluster));
endtask

// Fuse records of one cluster on SRAMs that have no cell model
task automatic preload_records(input int unsigned cluster, input int unsigned count);
  for (int r = 0; r < count; r++) begin
    repair_t     value;
    logic [31:0] record;
    value  = hw_ref_lrc::make_repair(2 + r / 4, ((r % 4) < 2) ? REPAIR_ROW : REPAIR_COL, r % 2,
                                     3 + r);
    record = hw_ref_alloc::make_record(cluster, value);
    u_harness.u_fuse.preload(r, record);
    image.blown[r] = record;
  end
endtask

// ============================================================================
// Soft repair and an immediate rerun (review finding T3)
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
  check(lrc[cluster].entries_used() == 1 && lrc[cluster].state[0] == ENTRY_GRANTED,
        $sformatf("cluster %0d: the model holds%s, the case needs one granted entry", cluster,
                  lrc[cluster].entries_text()));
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
  check(lrc[cluster].state[0] == ENTRY_SOFT_REFUSED && !lrc[cluster].unrepaired[sram],
        $sformatf("cluster %0d: the model holds%s, the case needs one soft refused entry", cluster,
                  lrc[cluster].entries_text()));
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
  check(step_march.status == STATUS_FAIL && lrc[cluster].unrepaired[sram] &&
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
  check(lrc[cluster].entries_used() == RecordCeiling,
        $sformatf("cluster %0d boots with %0d entries", cluster, lrc[cluster].entries_used()));
  check_state(HOST_APB, "after the boot of 28 records");
  set_soft_enable(HOST_APB, cluster, 1'b1);

  // Two rows that must take the spare rows, and two single cells that the
  // search then covers with the spare columns, fill the last four entries
  plant_row(cluster, first_sram, 5, 1, 3);
  plant_row(cluster, first_sram, 25, 3, 20);
  plant_cell(cluster, first_sram, 10, 2, 6);
  plant_cell(cluster, first_sram, 15, 0, 28);
  run_and_rerun(HOST_APB, cluster, first_sram, 5, 2);
  check(lrc[cluster].entries_used() == LrcEntries,
        $sformatf("cluster %0d: the model holds%s, the case needs every entry", cluster,
                  lrc[cluster].entries_text()));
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
// MBIST run sent during the boot waits for the boot's chain load (T3)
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
  check(alloc.waiting_count() == 2, $sformatf("%0d records waiting, the case needs 2",
                                              alloc.waiting_count()));
  check_state(HOST_APB, "with the grants waiting");
  pass_run(HOST_APB, first_cluster, sram, 5, 2);
  pass_run(HOST_APB, second_cluster, sram, 4, 2);
  check(u_harness.u_fuse.ops.size() == 0, "fuse accesses before the commit");

  start_fuse_commit(HOST_APB);
  wait_fuse(HOST_APB);
  host_read(HOST_APB, REG_ALLOC_FUSE_RESULT, value, "ALLOC_FUSE_RESULT");
  check(value == alloc.result_word(), $sformatf("ALLOC_FUSE_RESULT %08h, expected %08h", value,
                                                alloc.result_word()));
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
