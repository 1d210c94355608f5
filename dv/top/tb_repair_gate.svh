// ============================================================================
// tb_repair_gate.svh  Chain loads under a run, report and answer bursts
// ============================================================================

// ============================================================================
// Shared steps
// ============================================================================

localparam int unsigned GateSram     = 1;
localparam int unsigned GateRowBits  = 6;
localparam int unsigned GateColBits  = 2;
localparam int unsigned BurstSram    = 1;
localparam int unsigned BurstSpread  = 8;
localparam int unsigned RunMargin    = 200;

task automatic wait_run_start(input int unsigned cluster, input int unsigned starts);
  longint unsigned start;
  start = cycle;
  while (run_starts[cluster].size() <= starts && cycle - start < 50_000) @(posedge clk);
  check(run_starts[cluster].size() > starts,
        $sformatf("cluster %0d: no MBIST run on the SRAM bus within 50,000 cycles", cluster));
endtask

function automatic longint unsigned last_run_end(int unsigned cluster);
  return (run_ends[cluster].size() == 0) ? 0 : run_ends[cluster][run_ends[cluster].size()-1];
endfunction

// First update at the pins after a cycle, or 0
function automatic longint unsigned first_update_after(int unsigned cluster,
                                                       longint unsigned after);
  for (int i = 0; i < update_cycles[cluster].size(); i++) begin
    if (update_cycles[cluster][i] > after) return update_cycles[cluster][i];
  end
  return 0;
endfunction

// Every hold released at one falling edge, so all caches see it at the same
// rising edge
task automatic release_holds();
  @(negedge clk);
  hold_req = '0;
  hold_rsp = '0;
endtask

task automatic set_retry(input int unsigned cluster, input int unsigned timeout,
                         input int unsigned limit);
  hw_path_packet packets[$];
  packets.push_back(write_reg(cluster, lrc_reg(CREG_LRC_RETRY_TIMEOUT), timeout));
  packets.push_back(write_reg(cluster, lrc_reg(CREG_LRC_RETRY_LIMIT), limit));
  run_packets(HOST_APB, packets);
endtask

task automatic clear_lrc(input int unsigned cluster);
  hw_path_packet packets[$];
  packets.push_back(lrc_cmd_packet(cluster, LRC_OP_CLEAR, STATUS_OK));
  run_packets(HOST_APB, packets);
  lrc[cluster].clear_sticky();
endtask

// ============================================================================
// RELOAD sent during a March C- run
// ============================================================================

task automatic test_reload_in_run();
  int unsigned     cluster;
  int unsigned     starts;
  int unsigned     loads_before;
  longint unsigned run_end;
  longint unsigned update;
  logic [7:0]      seq_before;
  hw_path_packet   packet;

  cluster = 1 % Clusters;
  bring_up(1'b1, 2, 0);
  plant_cell(cluster, GateSram, 7, 3, 17);
  repair_run(HOST_APB, cluster, GateSram, GateRowBits, GateColBits);
  wait_fuse(HOST_APB);
  check_state(HOST_APB, "after the repair");

  // A run that passes on the repair, with a RELOAD sent while it is on the bus
  plan_mbist(cluster, GateSram, GateRowBits, GateColBits, 1'b1, packet);
  check(step_march.status == STATUS_OK, "the run under the RELOAD is not predicted to pass");
  seq_before   = lrc[cluster].seq;
  cluster_settle();
  starts       = run_starts[cluster].size();
  loads_before = u_harness.chain_loads[cluster];
  shifts_in_run[cluster] = 0;
  inject(HOST_APB, packet);
  wait_run_start(cluster, starts);
  repeat (RunMargin) @(posedge clk);
  inject(HOST_APB, lrc_cmd_packet(cluster, LRC_OP_RELOAD, STATUS_OK));
  finish_all(HOST_APB);

  // The RELOAD reached the cache during the run, and its load came after it
  run_end = last_run_end(cluster);
  update  = first_update_after(cluster, run_starts[cluster][starts]);
  note($sformatf("cluster %0d: run from cycle %0d to %0d, RELOAD taken at cycle %0d, update at cycle %0d",
                 cluster, run_starts[cluster][starts], run_end, lrc_cmd_cycle[cluster], update));
  check(run_ends[cluster].size() == starts + 1 && lrc_cmd_cycle[cluster] > run_starts[cluster][starts]
        && lrc_cmd_cycle[cluster] < run_end,
        $sformatf("the RELOAD was taken at cycle %0d, outside the run; the case needs it inside",
                  lrc_cmd_cycle[cluster]));
  check(shifts_in_run[cluster] == 0,
        $sformatf("cluster %0d: %0d chain shifts and updates while the run was on the SRAM bus",
                  cluster, shifts_in_run[cluster]));
  check(update > run_end && u_harness.chain_loads[cluster] == loads_before + 1,
        $sformatf("cluster %0d: %0d loads after the RELOAD, first update at cycle %0d, run ended at cycle %0d",
                  cluster, u_harness.chain_loads[cluster] - loads_before, update, run_end));
  check(lrc[cluster].seq == seq_before, "the model makes a request after the run");
  check_state(HOST_APB, "after the RELOAD during a run");
  quiet(HOST_APB, "after the RELOAD during a run");
  release_lock(HOST_APB);
endtask

// ============================================================================
// Grant after RESTART arriving during a run
// ============================================================================

// Retry limit 0: the request reaches the limit when its first timeout
// expires, which opens the repair gate, and the queued rerun starts. The
// cache's answers are held until a RESTART has resent the request, so the
// grant arrives after it and while the rerun is on the bus.
localparam int unsigned GateRetryTimeout = 6;

task automatic test_grant_in_run();
  int unsigned     cluster;
  int unsigned     starts;
  longint unsigned start;
  longint unsigned run_end;
  longint unsigned update;
  longint unsigned restart_sent;
  longint unsigned held_until;
  repair_t         value;
  logic [7:0]      number;
  alloc_msg_t      answer;
  hw_path_packet   first;
  hw_path_packet   second;

  cluster = 1 % Clusters;
  bring_up(1'b1, 2, 0);
  set_retry(cluster, GateRetryTimeout, 0);
  plant_cell(cluster, GateSram, 7, 3, 17);

  // First run: its request reaches the limit unanswered
  plan_mbist(cluster, GateSram, GateRowBits, GateColBits, 1'b0, first);
  check(step_march.status == STATUS_FAIL, "the first run is not predicted to fail");
  // It reaches the limit again after the RESTART resend, since the answers
  // are still held then
  check(lrc[cluster].next_request(value, number), "the first run makes no request");
  repeat (2) lrc[cluster].reports.push_back(lrc[cluster].report(LRC_EV_RETRY_LIMIT, GateSram));
  sync_reports(cluster);

  // Rerun of the same SRAM on the chain as it stands, since the grant must
  // wait for the rerun's end. It chooses another spare, because the reserved
  // one is marked.
  plan_mbist(cluster, GateSram, GateRowBits, GateColBits, 1'b0, second);
  check(step_march.status == STATUS_FAIL, "the rerun is not predicted to fail on the old chain");

  // The RESTART resend is a duplicate, answered again and dropped
  void'(alloc.request(alloc.req_payload(cluster, number, value), 1, answer));
  check(answer.mtype == MSG_SPARE_GRANT, "the model does not grant the first request");
  lrc[cluster].granted();
  void'(alloc.request(alloc.req_payload(cluster, number, value), 1, answer));
  expect_resends[cluster] = 1;
  expect_dropped[cluster] = 1;

  // The rerun's own request reaches the limit too before its late answer
  while (lrc[cluster].next_request(value, number)) begin
    lrc[cluster].reports.push_back(lrc[cluster].report(LRC_EV_RETRY_LIMIT, GateSram));
    void'(alloc.request(alloc.req_payload(cluster, number, value), 1, answer));
    check(answer.mtype == MSG_SPARE_GRANT, "the model does not grant the rerun's request");
    lrc[cluster].granted();
  end
  sync_reports(cluster);

  cluster_settle();
  starts = run_starts[cluster].size();
  shifts_in_run[cluster] = 0;
  hold_rsp[cluster] = 1'b1;
  inject(HOST_APB, first);
  inject(HOST_APB, second);
  wait_run_start(cluster, starts + 1);
  repeat (RunMargin) @(posedge clk);

  // RESTART while the rerun runs, and the answers let through once it is taken
  restart_sent = cycle;
  inject(HOST_APB, lrc_cmd_packet(cluster, LRC_OP_RESTART, STATUS_OK));
  start = cycle;
  while (lrc_cmd_cycle[cluster] <= restart_sent && cycle - start < 5_000) @(posedge clk);
  repeat (20) @(posedge clk);
  held_until = cycle;
  check(sram_req[cluster].test_en === 1'b1 && lrc_cmd_cycle[cluster] > restart_sent,
        $sformatf("RESTART taken at cycle %0d, rerun on the bus %b at cycle %0d; the case needs both",
                  lrc_cmd_cycle[cluster], sram_req[cluster].test_en, cycle));
  release_holds();
  finish_all(HOST_APB);
  wait_lrc_idle(HOST_APB, one_cluster(cluster));

  // The grant's load waits for the rerun's end
  run_end = (run_ends[cluster].size() > starts + 1) ? run_ends[cluster][starts+1] : 0;
  update  = first_update_after(cluster, held_until);
  note($sformatf("cluster %0d: rerun from cycle %0d to %0d, answers let through at cycle %0d, first update at cycle %0d",
                 cluster, run_starts[cluster][starts+1], run_end, held_until, update));
  check(run_end > held_until, $sformatf(
        "the rerun ended at cycle %0d, before the grant was let through at cycle %0d; the case needs it later",
        run_end, held_until));
  check(shifts_in_run[cluster] == 0,
        $sformatf("cluster %0d: %0d chain shifts and updates while a run was on the SRAM bus",
                  cluster, shifts_in_run[cluster]));
  check(update > run_end, $sformatf(
        "cluster %0d: chain updated at cycle %0d, the rerun ended at cycle %0d", cluster, update,
        run_end));

  clear_lrc(cluster);
  wait_fuse(HOST_APB);
  check_state(HOST_APB, "after the grant during a run");
  pass_run(HOST_APB, cluster, GateSram, GateRowBits, GateColBits);
  check_state(HOST_APB, "after a later run");
  quiet(HOST_APB, "after the grant during a run");
  release_lock(HOST_APB);
endtask

// ============================================================================
// Every cache requesting at once
// ============================================================================

// Soft repair in every cluster, on SRAMs with one fault map that needs two
// spare rows and two spare columns. The runs' COMPL do not wait for soft
// requests, so every run ends while the REQ handshakes are held, and the
// first requests of all caches are handed over in the cycle of the release.
task automatic burst_setup(output int unsigned planned[Clusters]);
  hw_path_packet      packet;
  hw_path_packet      merged[$];
  path_packet_queue_t lists[Clusters];
  hw_path_packet      packets[$];

  for (int c = 0; c < Clusters; c++) begin
    set_soft_enable(HOST_APB, c, 1'b1);
    plant_row(c, BurstSram, 3, 0, 1);
    plant_row(c, BurstSram, 11, 1, 12);
    plant_cell(c, BurstSram, 20, 2, 7);
    plant_cell(c, BurstSram, 25, 3, 9);
    plan_mbist(c, BurstSram, 5, 2, 1'b0, packet);
    planned[c] = 0;
    foreach (lrc[c].state[i]) if (lrc[c].state[i] == ENTRY_SOFT_QUEUED) planned[c]++;
    lists[c].push_back(packet);
  end
  cluster_settle();
  interleave(lists, merged);
  hold_req = '1;
  run_packets(HOST_APB, merged);

  // Every cache has its first request loaded and held
  for (int c = 0; c < Clusters; c++) begin
    packets.push_back(read_reg(c, lrc_reg(CREG_LRC_STATUS), 32'h0, 32'h0));
  end
  batch_read(HOST_APB, packets);
  for (int c = 0; c < Clusters; c++) begin
    lrc_status_t status;
    status = lrc_status_t'(batch_values[c]);
    check(status.outstanding && status.entries == 6'(planned[c]) && planned[c] == 4,
          $sformatf("cluster %0d: LRC_STATUS %08h before the release, the case needs a request held and %0d soft entries",
                    c, batch_values[c], planned[c]));
  end
  u_latency.clear();
  release_holds();
endtask

task automatic burst_spread(output longint unsigned spread);
  spread = 0;
  for (int c = 0; c < Clusters; c++) begin
    if (u_latency.first_of[c] - u_latency.first_request > spread) begin
      spread = u_latency.first_of[c] - u_latency.first_request;
    end
  end
  $display("LATENCY start: the first requests of all %0d caches were handed over within %0d cycles",
           Clusters, spread);
  check(spread <= BurstSpread, $sformatf("first requests spread over %0d cycles, the case needs %0d at most",
                                         spread, BurstSpread));
endtask

// Every soft request refused: one SOFT_REFUSED report for each, all of
// which must reach the host
task automatic test_report_burst();
  int unsigned     planned[Clusters];
  longint unsigned spread;
  logic [31:0]     value;

  bring_up(1'b0);
  burst_setup(planned);
  for (int c = 0; c < Clusters; c++) decide_requests(c);
  wait_lrc_idle(HOST_APB, all_clusters());
  burst_spread(spread);
  latency_report("refused at once", 4 * Clusters);
  finish_all(HOST_APB);
  host_read(HOST_APB, REG_SCHED_STATUS, value, "SCHED_STATUS");
  $display("REPORTS: %0d of %0d reports counted at the host, %0d dropped (SCHED_STATUS %08h)",
           reports_total - path.reports_open(), reports_total, value[23:16], value);
  check(reports_total == 4 * Clusters, $sformatf("the model expects %0d reports, the case needs %0d",
                                                 reports_total, 4 * Clusters));
  check_state(HOST_APB, "after the refusals at once");
  quiet(HOST_APB, "after the refusals at once");
  release_lock(HOST_APB);
endtask

// Every soft request granted, in the order that the records show
task automatic test_answer_burst();
  int unsigned     planned[Clusters];
  longint unsigned spread;
  longint unsigned start;
  logic [31:0]     value;

  bring_up(1'b1, 4, 0);
  set_program_on_grant(HOST_APB, 1'b0);
  burst_setup(planned);

  // The records in index order give the order in which the allocator took
  // the requests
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
  for (int c = 0; c < Clusters; c++) sync_reports(c);
  wait_lrc_idle(HOST_APB, all_clusters());
  burst_spread(spread);
  latency_report("granted at once", 4 * Clusters);
  check_state(HOST_APB, "after the grants at once");
  quiet(HOST_APB, "after the grants at once");
  release_lock(HOST_APB);
endtask

// ============================================================================
// MBIST run command that waits for a cache whose boot never ends
// ============================================================================

// The bound of the wait is 64 heartbeat periods of 512 cycles. The time from
// the commit to the COMPL read adds the path, the queue and the polling.
localparam int unsigned WaitBound = 64 * 512;
localparam int unsigned WaitSlack = 2_000;

// The cache's RSP handshake is held from the start, so its BOOT_END never
// arrives and repair_ready stays low. The other clusters boot and repair
// while its run command waits.
task automatic test_wait_bound();
  int unsigned         cluster;
  int unsigned         other;
  int                  busy_at;
  int                  other_at;
  longint unsigned     sent;
  longint unsigned     waited;
  logic [TagWidth-1:0] tag;
  logic [31:0]         value;
  lrc_status_t         status;
  hw_path_packet       held;
  hw_path_packet       packet;

  cluster = Clusters - 1;
  other   = 0;
  hold_rsp[cluster] = 1'b1;
  wait_alloc_boot();
  claim(HOST_APB);
  wait_lrc_boot(HOST_APB, all_clusters() & ~one_cluster(cluster));
  commit_settings(HOST_APB, 2, 0);
  read_cluster(HOST_APB, cluster, lrc_reg(CREG_LRC_STATUS), value);
  status = lrc_status_t'(value);
  check(!status.boot_done && !status.repair_ready,
        $sformatf("cluster %0d: LRC_STATUS %08h with the boot held, the case needs it unfinished",
                  cluster, value));

  // The held cluster's run ends BUSY with no operation, while the other
  // cluster's run and repair go on
  tag  = new_tag(cluster);
  held = path.command($sformatf("MBIST_RUN c%0d waiting for its cache", cluster), cluster,
                      MSG_MBIST_RUN, tag, UNIT_MBIST,
                      hw_ref_path::mbist_fields(GateSram, 4, 2, MARCH_C_MINUS, 1), 1,
                      MbistFailReports + 1);
  held.answers.push_back(hw_ref_path::expect_entry(cluster, MSG_COMPL, tag,
                                                   hw_ref_path::compl_word(UNIT_MBIST,
                                                                           STATUS_BUSY)));
  plant_cell(other, GateSram, 7, 3, 17);
  plan_mbist(other, GateSram, 4, 2, 1'b1, packet);
  cluster_settle();
  inject(HOST_APB, held);
  sent = cycle;
  inject(HOST_APB, packet);
  finish_all(HOST_APB, WaitBound + WaitSlack);

  // Every later step would wait for the open command again
  if (!path.idle()) begin
    fail($sformatf("cluster %0d: no answer to the waiting MBIST_RUN %0d cycles after its commit",
                   cluster, cycle - sent));
    return;
  end
  wait_lrc_idle(HOST_APB, one_cluster(other));
  wait_fuse(HOST_APB);

  busy_at  = history_index(cluster, tag, MSG_COMPL);
  other_at = history_index(other, packet.tag, MSG_COMPL);
  waited   = (busy_at < 0) ? cycle - sent : cq_history_cycle[busy_at] - sent;
  $display("WAIT: cluster %0d MBIST_RUN answered BUSY %0d cycles after its commit, bound %0d cycles",
           cluster, waited, WaitBound);
  check(busy_at >= 0 && waited >= WaitBound && waited <= WaitBound + WaitSlack,
        $sformatf("cluster %0d: COMPL BUSY %0s %0d cycles after the commit, expected %0d to %0d",
                  cluster, (busy_at < 0) ? "not seen" : "read", waited, WaitBound,
                  WaitBound + WaitSlack));
  check(other_at >= 0 && (busy_at < 0 || other_at < busy_at),
        $sformatf("cluster %0d: run answered after the held command, or not at all", other));
  check(run_starts[cluster].size() == 0, $sformatf(
        "cluster %0d: %0d runs on the SRAM bus, expected none", cluster,
        run_starts[cluster].size()));

  // BUSY in MBIST_STATUS, and the heartbeats kept the cluster from a fence
  read_cluster(HOST_APB, cluster, cluster_reg(UNIT_MBIST, CREG_MBIST_STATUS), value);
  check(value[0] == 1'b0 && value[3:1] == 3'(STATUS_BUSY),
        $sformatf("cluster %0d: MBIST_STATUS %08h, expected idle with status BUSY", cluster, value));
  check_unfenced(HOST_APB, cluster, "after the BUSY end");

  // The boot ends once the cache takes its RSP stream again
  release_holds();
  wait_lrc_boot(HOST_APB, one_cluster(cluster));
  check_state(HOST_APB, "after the held boot");
  plant_cell(cluster, GateSram, 9, 2, 4);
  repair_run(HOST_APB, cluster, GateSram, 4, 2);
  wait_fuse(HOST_APB);
  pass_run(HOST_APB, cluster, GateSram, 4, 2);
  pass_run(HOST_APB, other, GateSram, 4, 2);
  check_state(HOST_APB, "after the repairs");
  quiet(HOST_APB, "after the held boot");
  release_lock(HOST_APB);
endtask
