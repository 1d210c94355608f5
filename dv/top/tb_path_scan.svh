// ============================================================================
// tb_path_scan.svh  Scan and all-cluster tests over the host path
// ============================================================================

// ============================================================================
// Scan runs on several clusters at once
// ============================================================================

task automatic test_scan_multi();
  int unsigned   targets[3];
  int unsigned   lengths[3];
  int unsigned   counts[3];
  int unsigned   ready[3];
  hw_ref_scan    runs[3];
  path_packet_queue_t lists[Clusters];
  hw_path_packet merged[$];
  hw_path_packet packets[$];

  targets = '{0, 1 % Clusters, Clusters - 1};
  lengths = '{7, 16, 11};
  counts  = '{6, 5, 4};
  ready   = '{100, 70, 85};
  claim(HOST_APB);

  for (int k = 0; k < 3; k++) scan_run(targets[k], lengths[k], counts[k], ready[k], runs[k]);

  // Response faults in the second cluster only
  scan_fault(targets[1], runs[1], 1, 3, 4);
  scan_fault(targets[1], runs[1], 3, 12, 10);
  scan_fault(targets[1], runs[1], 3, 13, 10);
  cluster_settle();
  for (int k = 0; k < 3; k++) scan_packets(targets[k], runs[k], 8, lists[targets[k]]);
  interleave(lists, merged);
  note($sformatf("%0d scan packets to clusters %0d, %0d and %0d", merged.size(), targets[0],
                 targets[1], targets[2]));
  run_packets(HOST_APB, merged);

  for (int k = 0; k < 3; k++) begin
    check(runs[k].all_results_seen(), $sformatf("cluster %0d: %0d of %0d results", targets[k],
                                                runs[k].next_result, runs[k].patterns));
    check(u_harness.scan_captures[targets[k]] == counts[k],
          $sformatf("cluster %0d: %0d captures, expected %0d", targets[k],
                    u_harness.scan_captures[targets[k]], counts[k]));
  end
  check(runs[1].fail_patterns == 2 && runs[0].fail_patterns == 0 && runs[2].fail_patterns == 0,
        "scoreboard fail counts differ from the planted faults");
  check_quiet(HOST_APB, "after the scan runs");

  // Scan host registers and logs
  for (int k = 0; k < 3; k++) scan_register_reads(targets[k], runs[k], packets);
  run_packets(HOST_APB, packets);

  // SCAN_DATA outside a run and a set-up of no patterns are refused
  begin
    scan_setup_fields_t no_patterns;
    no_patterns           = '0;
    no_patterns.length_m1 = 11'd3;
    packets.delete();
    packets.push_back(scan_refused(targets[0], MSG_SCAN_DATA, 2, '0));
    packets.push_back(scan_refused(targets[0], MSG_SCAN_SETUP, 0, no_patterns));
    packets.push_back(scan_refused(targets[0], MSG_SCAN_DATA, 1, '0));
    packets.push_back(read_reg(targets[0], cluster_reg(UNIT_SCAN, CREG_SCAN_STATUS), 32'h0,
                               32'h0000_0003));
    run_packets(HOST_APB, packets);
    check(u_harness.scan_captures[targets[0]] == counts[0], "refused scan packets moved the chains");
  end

  scan_credit_limit(HOST_APB, 2 % Clusters, 8, 4, 6, 16_000);
  check_quiet(HOST_APB, "after the credit limit");
  release_lock(HOST_APB);
endtask

// Stalled chains: the setup and four SCAN_DATA packets are injected and the
// fifth waits for a SCAN credit. The timeout is raised for the stall.
task automatic scan_credit_limit(input host_e host, input int unsigned cluster,
                                 input int unsigned patterns, input int unsigned slices,
                                 input int unsigned polls, input int unsigned stall_timeout);
  hw_ref_scan    run;
  hw_path_packet packets[$];
  logic [31:0]   value;
  cl_status_t    status;
  bit            is_pending;
  int unsigned   expected_packets;

  host_write(host, REG_PROGRESS_TIMEOUT, stall_timeout, "PROGRESS_TIMEOUT");
  host_read(host, REG_PROGRESS_TIMEOUT, value, "PROGRESS_TIMEOUT");
  check(value == stall_timeout, $sformatf("PROGRESS_TIMEOUT reads %0d after writing %0d", value,
                                          stall_timeout));

  // Chains of 4 cells: a setup and (patterns + 1) * 4 slices
  scan_run(cluster, 4, patterns, 100, run);
  cluster_op(cluster, CL_OP_SCAN_HOLD, 1);
  cluster_settle();
  packets = path.scan_run_packets(cluster, run, slices, slices);
  expected_packets = 1 + ((patterns + 1) * 4 + slices - 1) / slices;
  check(packets.size() == expected_packets,
        $sformatf("%0d packets in the stalled run, expected %0d", packets.size(),
                  expected_packets));

  for (int i = 0; i < 5; i++) inject(host, packets[i]);
  wait_not_pending(host);
  stage_and_commit(host, packets[5]);

  repeat (300) @(posedge clk);
  for (int poll = 0; poll < int'(polls); poll++) begin
    read_inj_status(host, is_pending);
    check(is_pending, $sformatf("fifth SCAN_DATA injected with four unprocessed ahead (poll %0d)",
                                poll));
    host_read(host, REG_CL_STATUS + 12'(4 * cluster), value, "CL_STATUS");
    status = value;
    check(status.scan_credits == 0 && status.fenced == 1'b0,
          $sformatf("stalled cluster %0d: CL_STATUS %08h, expected no SCAN credit and no fence",
                    cluster, value));
    status_sweep(host);
    repeat (200) @(posedge clk);
  end

  // Chains ready again: the rest of the run goes through
  cluster_op(cluster, CL_OP_SCAN_HOLD, 0);
  cluster_settle();
  for (int i = 6; i < packets.size(); i++) inject(host, packets[i]);
  finish_all(host);
  check(run.all_results_seen(), $sformatf("stalled cluster %0d: %0d of %0d results", cluster,
                                          run.next_result, run.patterns));

  host_write(host, REG_PROGRESS_TIMEOUT, ProgressTimeout, "PROGRESS_TIMEOUT");
endtask

// ============================================================================
// Scan run from JTAG, with no DMA job
// ============================================================================

// Shorter chains than scan_multi, and only the scan log entries in use and
// the first empty one are read back, to keep the JTAG traffic down.
task automatic test_scan_jtag();
  int unsigned   targets[3];
  int unsigned   lengths[3];
  int unsigned   counts[3];
  int unsigned   ready[3];
  hw_ref_scan    runs[3];
  path_packet_queue_t lists[Clusters];
  path_packet_queue_t reads;
  hw_path_packet merged[$];
  hw_path_packet packets[$];
  logic [31:0]   value;

  targets = '{0, 1 % Clusters, Clusters - 1};
  lengths = '{5, 9, 6};
  counts  = '{3, 4, 2};
  ready   = '{100, 70, 85};
  claim(HOST_JTAG);
  host_read(HOST_JTAG, REG_LOCK, value, "LOCK");
  check(value[1:0] == 2'd1, $sformatf("LOCK reads %08h with JTAG the owner", value));

  for (int k = 0; k < 3; k++) scan_run(targets[k], lengths[k], counts[k], ready[k], runs[k]);

  // Response faults in the second cluster only
  scan_fault(targets[1], runs[1], 1, 3, 4);
  scan_fault(targets[1], runs[1], 3, 12, 7);
  scan_fault(targets[1], runs[1], 3, 13, 7);
  cluster_settle();
  for (int k = 0; k < 3; k++) scan_packets(targets[k], runs[k], 8, lists[targets[k]]);
  interleave(lists, merged);
  note($sformatf("%0d scan packets to clusters %0d, %0d and %0d from JTAG", merged.size(),
                 targets[0], targets[1], targets[2]));
  run_packets(HOST_JTAG, merged);

  for (int k = 0; k < 3; k++) begin
    check(runs[k].all_results_seen(), $sformatf("cluster %0d: %0d of %0d results", targets[k],
                                                runs[k].next_result, runs[k].patterns));
    check(u_harness.scan_captures[targets[k]] == counts[k],
          $sformatf("cluster %0d: %0d captures, expected %0d", targets[k],
                    u_harness.scan_captures[targets[k]], counts[k]));
  end
  check(runs[1].fail_patterns == 2 && runs[0].fail_patterns == 0 && runs[2].fail_patterns == 0,
        "scoreboard fail counts differ from the planted faults");
  check_quiet(HOST_JTAG, "after the JTAG scan runs");

  // Scan host registers and the log entries in use, plus the first empty one
  for (int k = 0; k < 3; k++) begin
    reads.delete();
    scan_register_reads(targets[k], runs[k], reads);
    for (int i = 0; i < 3 + 2 * (int'(runs[k].fail_patterns) + 1) && i < reads.size(); i++) begin
      packets.push_back(reads[i]);
    end
  end
  run_packets(HOST_JTAG, packets);

  // SCAN_DATA outside a run is refused
  packets.delete();
  packets.push_back(scan_refused(targets[0], MSG_SCAN_DATA, 2, '0));
  packets.push_back(read_reg(targets[0], cluster_reg(UNIT_SCAN, CREG_SCAN_STATUS), 32'h0,
                             32'h0000_0003));
  run_packets(HOST_JTAG, packets);
  check(u_harness.scan_captures[targets[0]] == counts[0], "refused scan packet moved the chains");

  // The scan timer runs from the first SCAN_DATA left unprocessed, and a
  // JTAG access takes about 1,000 cycles. One-slice packets, two polls and
  // the largest timeout keep the stall inside it.
  scan_credit_limit(HOST_JTAG, 2 % Clusters, 3, 1, 2, 65_535);
  check_quiet(HOST_JTAG, "after the JTAG credit limit");
  check(accesses[HOST_APB] == 0, $sformatf("%0d APB accesses in a JTAG run", accesses[HOST_APB]));
  release_lock(HOST_JTAG);
endtask

// ============================================================================
// Every cluster on CTRL and SCAN together
// ============================================================================

task automatic test_all_clusters();
  path_packet_queue_t  lists[Clusters];
  hw_path_packet  merged[$];
  hw_path_packet  packet;
  hw_ref_scan     runs[Clusters];
  march_result_t  results[Clusters];
  march_program_t none;
  int unsigned    starts[Clusters];
  longint unsigned last_start;
  longint unsigned first_end;

  foreach (none[i]) none[i] = '0;
  claim(HOST_APB);

  for (int c = 0; c < Clusters; c++) begin
    lists[c].push_back(write_reg(c, cluster_reg(UNIT_REGS, CREG_NI_SCRATCH),
                                 32'hC0DE_0000 | c));
    lists[c].push_back(read_reg(c, cluster_reg(UNIT_REGS, CREG_NI_ID), ni_id_value(c),
                                32'h0000_0FFF));

    // Malformed packets and refused addresses
    lists[c].push_back(malformed(c, MSG_SCAN_SETUP, 1));
    lists[c].push_back(malformed(c, MSG_REG_RD, 2));
    lists[c].push_back(read_reg_error(c, 12'h010));
    lists[c].push_back(read_reg_error(c, 12'h500));
    lists[c].push_back(read_reg(c, cluster_reg(UNIT_REGS, CREG_NI_UNKNOWN), 32'd2));
    if (c % 2 == 0) begin
      plant_defect(c, c % Srams, make_cell_defect(DEFECT_SA0, 10 + c, c % 8, 3 * c % 32));
    end
    mbist_packet(c, c % Srams, 6, 3, MARCH_C_MINUS, c % 4 + 1, none, packet, results[c]);
    lists[c].push_back(packet);
    scan_run(c, 3 + 2 * c, 3, 100 - 10 * c, runs[c]);
    if (c == 1) scan_fault(c, runs[c], 2, 6, 0);
  end
  cluster_settle();
  for (int c = 0; c < Clusters; c++) begin
    starts[c] = run_starts[c].size();
    scan_packets(c, runs[c], 8, lists[c]);
    lists[c].push_back(read_reg(c, cluster_reg(UNIT_REGS, CREG_NI_SCRATCH),
                                32'hC0DE_0000 | c));
  end
  interleave(lists, merged);
  note($sformatf("%0d packets to %0d clusters", merged.size(), Clusters));
  run_packets(HOST_APB, merged);

  // The MBIST runs of all clusters overlapped in time
  last_start = 0;
  first_end  = '1;
  for (int c = 0; c < Clusters; c++) begin
    check_bus_run(c, starts[c], "all clusters");
    check(runs[c].all_results_seen(), $sformatf("cluster %0d: %0d of %0d scan results", c,
                                                runs[c].next_result, runs[c].patterns));
    if (run_starts[c].size() > starts[c] && run_ends[c].size() > starts[c]) begin
      if (run_starts[c][starts[c]] > last_start) last_start = run_starts[c][starts[c]];
      if (run_ends[c][starts[c]] < first_end) first_end = run_ends[c][starts[c]];
    end
  end
  check(last_start < first_end, $sformatf("MBIST runs did not overlap: last start %0d, first end %0d",
                                          last_start, first_end));
  check_quiet(HOST_APB, "after all clusters");
  release_lock(HOST_APB);
endtask
