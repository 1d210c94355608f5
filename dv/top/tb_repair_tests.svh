// ============================================================================
// tb_repair_tests.svh  Boot, repair and reboot, and the answer-time test
// ============================================================================

// ============================================================================
// Shared sequences
// ============================================================================

// Defects that force spares: three failing bits of one word take a row, and
// three failing cells of one physical column take a column
task automatic plant_row(input int unsigned cluster, input int unsigned sram,
                         input int unsigned row, input int unsigned col,
                         input int unsigned first_bit);
  for (int b = 0; b < 3; b++) begin
    plant_defect(cluster, sram, make_cell_defect(DEFECT_SA1, row, col, first_bit + b));
  end
endtask

task automatic plant_column(input int unsigned cluster, input int unsigned sram,
                            input int unsigned col, input int unsigned bit_index,
                            input int unsigned first_row, input int unsigned row_step);
  for (int i = 0; i < 3; i++) begin
    plant_defect(cluster, sram, make_cell_defect(DEFECT_SA0, first_row + i * row_step, col,
                                                 bit_index));
  end
endtask

task automatic plant_cell(input int unsigned cluster, input int unsigned sram,
                          input int unsigned row, input int unsigned col,
                          input int unsigned bit_index);
  plant_defect(cluster, sram, make_cell_defect(DEFECT_SA0, row, col, bit_index));
endtask

// Boot read, every cache's boot and, with commit set, the settings
task automatic bring_up(input bit commit, input int unsigned quota = 0,
                        input int unsigned cap = 0);
  wait_alloc_boot();
  claim(HOST_APB);
  wait_lrc_boot(HOST_APB, all_clusters());
  if (commit) commit_settings(HOST_APB, quota, cap);
endtask

// MBIST run of one SRAM from a host, then wait for the cache's requests
task automatic repair_run(input host_e host, input int unsigned cluster, input int unsigned sram,
                          input int unsigned row_bits, input int unsigned col_bits);
  hw_path_packet packet;
  hw_path_packet packets[$];
  plan_mbist(cluster, sram, row_bits, col_bits, 1'b1, packet);
  cluster_settle();
  packets.push_back(packet);
  run_packets(host, packets);
  wait_lrc_idle(host, one_cluster(cluster));
endtask

// A run expected to pass, with no request after it
task automatic pass_run(input host_e host, input int unsigned cluster, input int unsigned sram,
                        input int unsigned row_bits, input int unsigned col_bits);
  logic [7:0] seq_before;
  seq_before = lrc[cluster].seq;
  repair_run(host, cluster, sram, row_bits, col_bits);
  check(step_march.status == STATUS_OK && lrc[cluster].seq == seq_before,
        $sformatf("cluster %0d SRAM %0d: rerun predicted %s with %0d requests", cluster, sram,
                  step_march.status.name(), lrc[cluster].seq - seq_before));
endtask

// ============================================================================
// Boot from blank fuses, test, repair, program, reboot
// ============================================================================

task automatic test_boot();
  int unsigned first_cluster;
  int unsigned first_sram;
  int unsigned second_cluster;
  int unsigned second_sram;

  first_cluster  = 1 % Clusters;
  first_sram     = 1;
  second_cluster = Clusters - 1;
  second_sram    = Srams - 1;

  // Blank fuse store: no record, every cache boots empty
  wait_alloc_boot();
  claim(HOST_APB);
  wait_lrc_boot(HOST_APB, all_clusters());
  check_state(HOST_APB, "after the first boot");
  release_lock(HOST_APB);

  // Settings, then MBIST, all over JTAG. The first SRAM needs a row and a
  // column spare, the second a row chosen by the search.
  claim(HOST_JTAG);
  commit_settings(HOST_JTAG, 2, 1);
  plant_row(first_cluster, first_sram, 5, 1, 3);
  plant_column(first_cluster, first_sram, 2, 6, 10, 10);
  plant_cell(second_cluster, second_sram, 7, 3, 17);
  repair_run(HOST_JTAG, first_cluster, first_sram, 5, 2);
  repair_run(HOST_JTAG, second_cluster, second_sram, 4, 2);
  check(alloc.grants == 3, $sformatf("the model granted %0d records, the test plans 3",
                                     alloc.grants));
  release_lock(HOST_JTAG);

  claim(HOST_APB);
  wait_fuse(HOST_APB);
  check_state(HOST_APB, "after the repairs");
  release_lock(HOST_APB);

  // Both SRAMs pass with their repairs and ask for nothing more
  claim(HOST_JTAG);
  pass_run(HOST_JTAG, first_cluster, first_sram, 5, 2);
  pass_run(HOST_JTAG, second_cluster, second_sram, 4, 2);
  release_lock(HOST_JTAG);
  claim(HOST_APB);
  check_state(HOST_APB, "after the reruns");
  quiet(HOST_APB, "after the reruns");
  release_lock(HOST_APB);

  // Reboot with the fuses kept: the records come back to their caches
  fabric_reset();
  wait_alloc_boot();
  claim(HOST_APB);
  wait_lrc_boot(HOST_APB, all_clusters());
  check_state(HOST_APB, "after the reboot");
  release_lock(HOST_APB);

  // The settings are back at zero, and the repaired SRAMs need no request
  claim(HOST_JTAG);
  pass_run(HOST_JTAG, first_cluster, first_sram, 5, 2);
  pass_run(HOST_JTAG, second_cluster, second_sram, 4, 2);
  release_lock(HOST_JTAG);
  claim(HOST_APB);
  check_state(HOST_APB, "after the reruns of the reboot");
  quiet(HOST_APB, "after the reboot");
  release_lock(HOST_APB);
endtask

// ============================================================================
// Answer times with every cluster requesting back to back
// ============================================================================

localparam int unsigned LatencyTarget = 400;
localparam int unsigned LatencySram   = 1;

// Both phases together
longint unsigned latency_worst = 0;
longint unsigned latency_total = 0;
int unsigned     latency_count = 0;

task automatic latency_report(input string phase, input int unsigned expected);
  longint unsigned worst;
  longint unsigned total;
  int unsigned     measured;
  int unsigned     requests;
  int unsigned     late;
  worst    = u_latency.worst_all();
  total    = u_latency.total_all();
  measured = u_latency.measured_all();
  requests = 0;
  late     = 0;
  for (int c = 0; c < Clusters; c++) begin
    requests += u_latency.requests[c];
    late     += u_latency.late[c];
  end
  $display("LATENCY %s: %0d requests answered, worst %0d cycles, mean %0.1f cycles, target %0d cycles",
           phase, measured, worst, (measured == 0) ? 0.0 : real'(total) / real'(measured),
           LatencyTarget);
  for (int c = 0; c < Clusters; c++) begin
    note($sformatf("%s: cluster %0d: %0d requests, %0d answered, worst %0d, mean %0.1f", phase, c,
                   u_latency.requests[c], u_latency.measured[c], u_latency.worst[c],
                   (u_latency.measured[c] == 0) ? 0.0 :
                   real'(u_latency.total[c]) / real'(u_latency.measured[c])));
  end
  check(measured == expected && requests == expected && late == 0 && u_latency.open_all() == 0,
        $sformatf("%s: %0d requests handed over, %0d answered, %0d late answers, %0d open, expected %0d",
                  phase, requests, measured, late, u_latency.open_all(), expected));
  check(worst <= LatencyTarget, $sformatf("%s: worst answer time %0d cycles, target %0d", phase,
                                          worst, LatencyTarget));
  if (worst > latency_worst) latency_worst = worst;
  latency_total += total;
  latency_count += measured;
endtask

// Every cluster tests an SRAM that needs two spare rows and two spare columns.
// The runs are sent during the boot read and wait for the chain load that
// follows the boot, which every cache starts in the same few cycles, so all
// caches start requesting within a few cycles of each other. With the settings at zero every request is refused. After a commit
// the runs are repeated and every request is granted.
task automatic test_latency();
  hw_path_packet      packet;
  hw_path_packet      merged[$];
  path_packet_queue_t lists[Clusters];
  logic [31:0]        value;
  int unsigned        planned[Clusters];
  longint unsigned    last_run_end;
  longint unsigned    spread;
  longint unsigned    start;

  wait_alloc_boot();
  fabric_reset();

  for (int c = 0; c < Clusters; c++) begin
    plant_row(c, LatencySram, 3 + c % 4, 0, 1 + c % 8);
    plant_row(c, LatencySram, 11 + c % 4, 1, 12);
    plant_cell(c, LatencySram, 20, 2, 7 + c % 16);
    plant_cell(c, LatencySram, 25 + c % 4, 3, 9);
    plan_mbist(c, LatencySram, 5, 2, 1'b1, packet);
    lists[c].push_back(packet);
  end
  cluster_settle();
  interleave(lists, merged);
  claim(HOST_APB);
  u_latency.clear();

  // Every run is sent while the boot read still holds the caches, so each
  // waits in its MBIST for the chain load after the boot and all start together
  host_read(HOST_APB, REG_ALLOC_STATUS, value, "ALLOC_STATUS");
  check(!value[0], "the boot ended before the runs were sent; the test needs them during the boot");
  run_packets(HOST_APB, merged);
  last_run_end = 0;
  for (int c = 0; c < Clusters; c++) begin
    if (run_ends[c].size() != 0 && run_ends[c][run_ends[c].size()-1] > last_run_end) begin
      last_run_end = run_ends[c][run_ends[c].size()-1];
    end
  end
  wait_alloc_boot();
  note($sformatf("last MBIST run ended at cycle %0d, boot done by cycle %0d", last_run_end, cycle));

  // Refusals, whose reports may be dropped by a full completion queue
  path.drops_allowed = 1'b1;
  wait_lrc_boot(HOST_APB, all_clusters());
  wait_lrc_idle(HOST_APB, all_clusters());
  check(u_latency.any_request, "no spare request after the runs");
  spread = 0;
  for (int c = 0; c < Clusters; c++) begin
    if (u_latency.first_of[c] - u_latency.first_request > spread) begin
      spread = u_latency.first_of[c] - u_latency.first_request;
    end
  end
  $display("LATENCY start: the first requests of all %0d caches were handed over within %0d cycles",
           Clusters, spread);
  latency_report("refused", 4 * Clusters);
  reports_dropped = path.write_off_reports();
  path.drops_allowed = 1'b0;
  note($sformatf("%0d of %0d reports dropped by the completion queue", reports_dropped,
                 reports_total));
  check_state(HOST_APB, "after the refusals");

  // Granted: quota 4 for every cluster, runs again after a CLEAR
  commit_settings(HOST_APB, 4, 0);
  merged.delete();
  for (int c = 0; c < Clusters; c++) begin
    merged.push_back(lrc_cmd_packet(c, LRC_OP_CLEAR, STATUS_OK));
    lrc[c].clear_sticky();
  end
  run_packets(HOST_APB, merged);
  merged.delete();
  foreach (lists[c]) lists[c].delete();
  for (int c = 0; c < Clusters; c++) begin
    plan_mbist(c, LatencySram, 5, 2, 1'b0, packet);
    planned[c] = lrc[c].to_request.size();
    lists[c].push_back(packet);
  end
  cluster_settle();
  interleave(lists, merged);
  u_latency.clear();
  run_packets(HOST_APB, merged);

  // The order of arrival is left free by the mesh. Every grant takes the
  // lowest free record, so the records in index order give the order in
  // which the allocator took the requests.
  start = cycle;
  do begin
    host_read(HOST_APB, REG_ALLOC_COUNTS, value, "ALLOC_COUNTS");
    if (value[7:0] > FuseRecords - 4 * Clusters) repeat (100) @(posedge clk);
  end while (value[7:0] > FuseRecords - 4 * Clusters && cycle - start < 100_000);
  for (int r = 0; r < 4 * Clusters; r++) begin
    fuse_record_t        shadow;
    spare_grant_fields_t granted;
    repair_t             value_repair;
    logic [7:0]          number;
    alloc_msg_t          answer;
    int unsigned         owner;
    host_read(HOST_APB, REG_ALLOC_SHADOW + 12'(4 * r), value, "ALLOC_SHADOW");
    shadow = fuse_record_t'(value);
    owner  = shadow.owner;
    if (owner >= Clusters || !lrc[owner].next_request(value_repair, number)) begin
      fail($sformatf("record %0d names cluster %0d, which has no request left", r, owner));
      break;
    end
    check(value_repair == shadow.repair,
          $sformatf("record %0d holds repair %05h of cluster %0d, whose next request is %05h", r,
                    shadow.repair, owner, value_repair));
    void'(alloc.request(alloc.req_payload(owner, number, value_repair), 1, answer));
    granted = spare_grant_fields_t'(answer.fields);
    check(answer.mtype == MSG_SPARE_GRANT && granted.record == RecordWidth'(r),
          $sformatf("the model answers request %02h of cluster %0d with %s fields %08h, record %0d holds it",
                    number, owner, answer.mtype.name(), answer.fields, r));
    if (answer.mtype == MSG_SPARE_GRANT) lrc[owner].granted();
    else lrc[owner].refused(REFUSE_POOL);
  end
  for (int c = 0; c < Clusters; c++) begin
    check(lrc[c].to_request.size() == 0 && planned[c] == 4,
          $sformatf("cluster %0d: %0d of %0d planned requests not found in the records", c,
                    lrc[c].to_request.size(), planned[c]));
    sync_reports(c);
  end
  wait_lrc_idle(HOST_APB, all_clusters());
  latency_report("granted", 4 * Clusters);
  wait_fuse(HOST_APB);
  check_state(HOST_APB, "after the grants");
  quiet(HOST_APB, "after the grants");
  release_lock(HOST_APB);
  $display("LATENCY all: %0d requests answered, worst %0d cycles, mean %0.1f cycles, target %0d cycles",
           latency_count, latency_worst,
           (latency_count == 0) ? 0.0 : real'(latency_total) / real'(latency_count), LatencyTarget);
endtask
