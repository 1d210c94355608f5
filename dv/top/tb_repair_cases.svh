// ============================================================================
// tb_repair_cases.svh  Directed repair cases: power, refusal, retry, reset
// ============================================================================

// ============================================================================
// Cluster off at boot
// ============================================================================

// The records reach the cache while its cluster is off, the chain stays idle,
// and the power-up load puts the repair into the wrappers. The cluster was
// fenced by its power fall, and the fabric reset clears the fence. Off at
// reset and with no job, it is never fenced, so the NI answers its commands
// ABORTED and no release is needed.
task automatic test_power_boot();
  int unsigned   cluster;
  int unsigned   sram;
  logic [31:0]   value;
  hw_path_packet packets[$];

  cluster = 2 % Clusters;
  sram    = 0;
  bring_up(1'b1, 2, 0);
  plant_cell(cluster, sram, 7, 3, 17);
  repair_run(HOST_APB, cluster, sram, 4, 2);
  wait_fuse(HOST_APB);
  check_state(HOST_APB, "after the repair");

  power_off(cluster);
  wait_fenced(HOST_APB, cluster, "power off before the reboot");
  release_lock(HOST_APB);
  fabric_reset();
  wait_alloc_boot();
  claim(HOST_APB);
  wait_lrc_boot(HOST_APB, all_clusters());
  repeat (2000) @(posedge clk);
  check_state(HOST_APB, "after the reboot with the cluster off");
  check(!shift_seen[cluster], $sformatf("cluster %0d: repair chain shifted while off", cluster));
  host_read(HOST_APB, REG_CL_STATUS + 12'(4 * cluster), value, "CL_STATUS");
  check(value[0] == 1'b0 && value[12] == 1'b0,
        $sformatf("cluster %0d off: CL_STATUS %08h, expected power good and chain loaded low",
                  cluster, value));
  check_unfenced(HOST_APB, cluster, "off after the reboot");
  packets.push_back(sunk_read(cluster, lrc_reg(CREG_LRC_STATUS), STATUS_ABORTED));
  run_packets(HOST_APB, packets);

  power_up(cluster);
  wait_lrc_idle(HOST_APB, one_cluster(cluster));
  check_state(HOST_APB, "after power-up");
  host_read(HOST_APB, REG_CL_STATUS + 12'(4 * cluster), value, "CL_STATUS");
  check(value[0] == 1'b1 && value[12] == 1'b1,
        $sformatf("cluster %0d on: CL_STATUS %08h, expected power good and chain loaded", cluster,
                  value));
  check_unfenced(HOST_APB, cluster, "after power-up");
  pass_run(HOST_APB, cluster, sram, 4, 2);
  check_state(HOST_APB, "after the rerun");
  quiet(HOST_APB, "after power-up");
  release_lock(HOST_APB);
endtask

// ============================================================================
// Cluster off with a request outstanding
// ============================================================================

localparam int unsigned PowerFallDelay = 60;

task automatic test_power_request();
  int unsigned     cluster;
  int unsigned     sram;
  int unsigned     ends;
  int unsigned     outstanding;
  int unsigned     answered;
  hw_path_packet   packet;
  hw_path_packet   packets[$];
  longint unsigned start;

  cluster = 1 % Clusters;
  sram    = 0;
  bring_up(1'b1, 4, 0);
  plant_row(cluster, sram, 3, 0, 1);
  plant_row(cluster, sram, 11, 1, 12);
  plant_cell(cluster, sram, 20, 2, 7);
  plant_cell(cluster, sram, 25, 3, 9);
  plan_mbist(cluster, sram, 5, 2, 1'b1, packet);
  cluster_settle();
  ends = run_ends[cluster].size();
  u_latency.clear();
  inject(HOST_APB, packet);

  // Power falls while the cache works through its four requests, in the
  // cycle after a request past the first is sent
  start = cycle;
  while (run_ends[cluster].size() == ends && cycle - start < 50_000) @(posedge clk);
  repeat (PowerFallDelay) @(posedge clk);
  start = cycle;
  while (cycle - start < 20_000) begin
    outstanding = u_latency.open_count[cluster];
    @(negedge clk);
    if (u_latency.measured[cluster] >= 1 && outstanding == 0 &&
        u_latency.open_count[cluster] == 1) begin
      break;
    end
  end
  power_off(cluster);
  outstanding = u_latency.open_count[cluster];
  answered    = u_latency.measured[cluster];
  note($sformatf("power fell with %0d of the requests answered and %0d outstanding", answered,
                 outstanding));
  check(outstanding == 1, "no request outstanding when power fell; the test needs another delay");
  finish_all(HOST_APB);
  wait_fenced(HOST_APB, cluster, "power off with a request outstanding");

  // The NI answers commands of the fenced cluster, LRC_CMD included
  packets.push_back(sunk_read(cluster, lrc_reg(CREG_LRC_STATUS), STATUS_FENCED));
  packets.push_back(lrc_cmd_packet(cluster, LRC_OP_CLEAR, STATUS_FENCED));
  run_packets(HOST_APB, packets);
  repeat (3000) @(posedge clk);
  check(u_latency.measured[cluster] == 4 && u_latency.open_all() == 0,
        $sformatf("cluster %0d off: %0d of 4 requests answered", cluster,
                  u_latency.measured[cluster]));

  // A release written after power-up but before the chain is loaded is held
  power_up(cluster);
  write_release(HOST_APB, cluster, "power good, chain not loaded");
  wait_active(HOST_APB, cluster, "after power-up");
  wait_lrc_idle(HOST_APB, one_cluster(cluster));
  wait_fuse(HOST_APB);
  check_state(HOST_APB, "after power-up");
  pass_run(HOST_APB, cluster, sram, 5, 2);
  check_state(HOST_APB, "after the rerun");
  quiet(HOST_APB, "after power-up");
  release_lock(HOST_APB);
endtask

// ============================================================================
// Unrepairable SRAM
// ============================================================================

task automatic test_unrepairable();
  int unsigned   cluster;
  int unsigned   sram;
  hw_path_packet packets[$];

  cluster = 0;
  sram    = 1;
  bring_up(1'b1, 2, 0);
  u_latency.clear();

  // Three rows that each need a spare row
  plant_row(cluster, sram, 2, 0, 1);
  plant_row(cluster, sram, 6, 1, 4);
  plant_row(cluster, sram, 9, 2, 7);
  repair_run(HOST_APB, cluster, sram, 4, 2);
  check(lrc[cluster].verdict == LRC_VERDICT_UNREPAIRABLE, "the model finds the SRAM repairable");
  check(u_latency.requests[cluster] == 0, $sformatf("%0d spare requests for an unrepairable SRAM",
                                                    u_latency.requests[cluster]));
  wait_fuse(HOST_APB);
  check_state(HOST_APB, "after the unrepairable SRAM");

  // CLEAR drops the mark
  packets.push_back(lrc_cmd_packet(cluster, LRC_OP_CLEAR, STATUS_OK));
  run_packets(HOST_APB, packets);
  lrc[cluster].clear_sticky();
  check_state(HOST_APB, "after CLEAR");
  quiet(HOST_APB, "after the unrepairable SRAM");
  release_lock(HOST_APB);
endtask

// ============================================================================
// Refusal under zero settings, then a grant after the commit
// ============================================================================

task automatic test_refuse();
  int unsigned   cluster;
  int unsigned   sram;
  hw_path_packet packets[$];

  cluster = Clusters - 1;
  sram    = Srams - 1;
  bring_up(1'b0);
  plant_cell(cluster, sram, 7, 3, 17);
  repair_run(HOST_APB, cluster, sram, 4, 2);
  check(lrc[cluster].unrepaired[sram] && lrc[cluster].entries_used() == 0,
        "the model does not refuse the request");
  wait_fuse(HOST_APB);
  check_state(HOST_APB, "after the refusal");

  // Quota 1: the same SRAM is granted its spare
  commit_settings(HOST_APB, 1, 0);
  packets.push_back(lrc_cmd_packet(cluster, LRC_OP_CLEAR, STATUS_OK));
  run_packets(HOST_APB, packets);
  lrc[cluster].clear_sticky();
  repair_run(HOST_APB, cluster, sram, 4, 2);
  wait_fuse(HOST_APB);
  check_state(HOST_APB, "after the grant");
  pass_run(HOST_APB, cluster, sram, 4, 2);
  quiet(HOST_APB, "after the grant");
  release_lock(HOST_APB);
endtask

// ============================================================================
// Power falls in mid-shift of a load
// ============================================================================

task automatic test_power_shift();
  int unsigned     cluster;
  int unsigned     sram;
  int unsigned     shifts_at_fall;
  longint unsigned updates_at_fall;
  longint unsigned start;
  hw_path_packet   packets[$];

  cluster = Clusters - 1;
  sram    = Srams - 1;
  bring_up(1'b1, 2, 0);
  plant_cell(cluster, sram, 4, 1, 8);
  repair_run(HOST_APB, cluster, sram, 4, 2);
  wait_fuse(HOST_APB);
  check_state(HOST_APB, "after the repair");

  // RELOAD, cut by a power fall after 100 shifts: answered ABORTED
  updates_at_fall = last_update_cycle[cluster];
  inject(HOST_APB, lrc_cmd_packet(cluster, LRC_OP_RELOAD, STATUS_ABORTED));
  start = cycle;
  while (pin_shifts[cluster] < 100 && cycle - start < 20_000) @(posedge clk);
  power_off(cluster);
  shifts_at_fall = pin_shifts[cluster];
  check(shifts_at_fall >= 100 && shifts_at_fall < Srams * RepairWordWidth,
        $sformatf("power fell after %0d shifts of a load of %0d", shifts_at_fall,
                  Srams * RepairWordWidth));
  finish_all(HOST_APB);
  wait_fenced(HOST_APB, cluster, "power off in mid-shift");

  // The NI answers commands of the fenced cluster, a RELOAD included
  packets.push_back(sunk_read(cluster, lrc_reg(CREG_LRC_STATUS), STATUS_FENCED));
  packets.push_back(lrc_cmd_packet(cluster, LRC_OP_RELOAD, STATUS_FENCED));
  run_packets(HOST_APB, packets);
  packets.delete();

  // A release written while power is low is held
  write_release(HOST_APB, cluster, "power off");
  repeat (500) @(posedge clk);
  check(last_update_cycle[cluster] == updates_at_fall,
        "the wrappers were updated by the load that power cut");
  cluster_op(cluster, CL_OP_SNAPSHOT);
  cluster_settle();
  check(u_harness.active_words[cluster][sram] == '0, "wrapper repair register kept without power");

  // The pending load runs on power-up, and only then is the cluster ACTIVE
  power_up(cluster);
  check_release_held(HOST_APB, cluster, "pending load after power-up");
  wait_active(HOST_APB, cluster, "after power-up");
  wait_lrc_idle(HOST_APB, one_cluster(cluster));
  check_state(HOST_APB, "after the load that followed power-up");

  // A RELOAD with power good completes, and returns the ones loaded before
  packets.push_back(lrc_cmd_packet(cluster, LRC_OP_RELOAD, STATUS_OK));
  run_packets(HOST_APB, packets);
  wait_lrc_idle(HOST_APB, one_cluster(cluster));
  check(u_harness.chain_last_ones[cluster] == $countones(lrc[cluster].chain_word(sram)),
        $sformatf("cluster %0d: %0d ones came back from the chain, the loaded words hold %0d",
                  cluster, u_harness.chain_last_ones[cluster],
                  $countones(lrc[cluster].chain_word(sram))));
  check_state(HOST_APB, "after RELOAD");
  pass_run(HOST_APB, cluster, sram, 4, 2);
  quiet(HOST_APB, "after the power cycle");
  release_lock(HOST_APB);
endtask

// ============================================================================
// MBIST aborted by a power fall
// ============================================================================

task automatic test_mbist_abort();
  int unsigned         cluster;
  int unsigned         sram;
  int unsigned         starts;
  logic [TagWidth-1:0] tag;
  mbist_run_fields_t   fields;
  hw_path_packet       packet;
  hw_path_packet       packets[$];
  longint unsigned     start;

  cluster = 1 % Clusters;
  sram    = 0;
  bring_up(1'b1, 2, 0);
  u_latency.clear();

  // The cell fails only on reads of ones, and power falls in the first
  // element, which only writes, so no failing word is reported
  plant_cell(cluster, sram, 9, 1, 5);
  fields = hw_ref_path::mbist_fields(sram, 6, 2, MARCH_C_MINUS, 1);
  tag    = new_tag(cluster);
  packet = path.command($sformatf("MBIST_RUN c%0d sram %0d cut by power", cluster, sram),
                        cluster, MSG_MBIST_RUN, tag, UNIT_MBIST, fields, 1, MbistFailReports + 1);
  packet.answers.push_back(hw_ref_path::expect_entry(cluster, MSG_COMPL, tag,
                                                     hw_ref_path::compl_word(UNIT_MBIST,
                                                                             STATUS_ABORTED),
                                                     32'hFFFF_0000));
  cluster_op(cluster, CL_OP_GEOMETRY, sram, 6, 2);
  cluster_op(cluster, CL_OP_LATENCY, 1);
  cluster_settle();
  starts = run_starts[cluster].size();
  inject(HOST_APB, packet);
  start = cycle;
  while (run_starts[cluster].size() == starts && cycle - start < 20_000) @(posedge clk);
  repeat (40) @(posedge clk);
  check(sram_req[cluster].test_en === 1'b1, "MBIST run not on the bus when power falls");
  power_off(cluster);
  finish_all(HOST_APB);
  wait_fenced(HOST_APB, cluster, "power off in mid-run");

  // The NI answers commands of the fenced cluster, and a release is held
  // while power is low
  packets.push_back(sunk_mbist(cluster, sram, STATUS_FENCED));
  packets.push_back(sunk_read(cluster, cluster_reg(UNIT_MBIST, CREG_MBIST_STATUS),
                              STATUS_FENCED));
  run_packets(HOST_APB, packets);
  write_release(HOST_APB, cluster, "power off");
  repeat (200) @(posedge clk);

  // The chain load of power-up ends before the cluster is ACTIVE
  power_up(cluster);
  check_release_held(HOST_APB, cluster, "load after power-up");
  wait_active(HOST_APB, cluster, "after power-up");
  expect_discards[cluster] = 1;
  wait_lrc_idle(HOST_APB, one_cluster(cluster));
  check(u_latency.requests[cluster] == 0,
        $sformatf("%0d spare requests after a run cut by power", u_latency.requests[cluster]));
  check_state(HOST_APB, "after the aborted run");

  // A whole run afterwards finds the cell and repairs it
  repair_run(HOST_APB, cluster, sram, 6, 2);
  wait_fuse(HOST_APB);
  check_state(HOST_APB, "after the repair");
  pass_run(HOST_APB, cluster, sram, 6, 2);
  quiet(HOST_APB, "after the aborted run");
  release_lock(HOST_APB);
endtask

// ============================================================================
// A retry crosses its own late grant
// ============================================================================

localparam int unsigned ShortRetryTimeout = 6;

task automatic test_retry_cross();
  int unsigned   cluster;
  int unsigned   sram;
  int unsigned   resends;
  logic [31:0]   value;
  alloc_msg_t    answer;
  hw_path_packet packets[$];

  cluster = 3 % Clusters;
  sram    = 1;
  bring_up(1'b1, 2, 0);
  packets.push_back(write_reg(cluster, lrc_reg(CREG_LRC_RETRY_TIMEOUT), ShortRetryTimeout));
  packets.push_back(write_reg(cluster, lrc_reg(CREG_LRC_RETRY_LIMIT), 15));
  packets.push_back(read_reg(cluster, lrc_reg(CREG_LRC_RETRY_TIMEOUT), ShortRetryTimeout));
  run_packets(HOST_APB, packets);
  u_latency.clear();

  plant_cell(cluster, sram, 7, 3, 17);
  repair_run(HOST_APB, cluster, sram, 4, 2);
  read_cluster(HOST_APB, cluster, lrc_reg(CREG_LRC_COUNTS), value);
  resends = value[15:8];
  note($sformatf("cluster %0d: %0d resends, %0d answers dropped, answer after %0d cycles", cluster,
                 resends, value[7:0], u_latency.worst[cluster]));
  check(u_latency.worst[cluster] > ShortRetryTimeout,
        $sformatf("answer after %0d cycles, not later than the timeout of %0d",
                  u_latency.worst[cluster], ShortRetryTimeout));
  check(resends >= 1 && value[7:0] == value[15:8],
        $sformatf("LRC_COUNTS %08h: every resend must be answered and dropped", value));
  check(u_latency.requests[cluster] == 1 + resends && u_latency.answers[cluster] == 1 + resends,
        $sformatf("%0d requests handed over and %0d answers taken, expected %0d each",
                  u_latency.requests[cluster], u_latency.answers[cluster], 1 + resends));

  // Each resend is a duplicate: answered again without a second allocation
  for (int i = 0; i < int'(resends); i++) begin
    void'(alloc.request(alloc.req_payload(cluster, lrc[cluster].seq - 8'd1,
                                          lrc[cluster].repair[0]), 1, answer));
  end
  expect_resends[cluster] = resends;
  expect_dropped[cluster] = resends;
  wait_fuse(HOST_APB);
  check(alloc.grants == 1 && lrc[cluster].entries_used() == 1,
        "the model does not hold one grant and one entry");
  check_state(HOST_APB, "after the crossing answers");
  quiet(HOST_APB, "after the crossing answers");
  release_lock(HOST_APB);
endtask

// ============================================================================
// Fabric reset in mid-shift, and the first shift after it
// ============================================================================

// The reset and power-good synchronizers lie between rst_ni and the cache,
// and their depth is not given, so the first load is only bounded loosely
localparam int unsigned FirstLoadBound = 16;

task automatic test_first_shift();
  int unsigned     cluster;
  int unsigned     sram;
  logic [31:0]     value;
  longint unsigned start;

  cluster = 0;
  sram    = 1;
  bring_up(1'b1, 2, 0);
  plant_cell(cluster, sram, 7, 3, 17);
  repair_run(HOST_APB, cluster, sram, 4, 2);
  wait_fuse(HOST_APB);
  check_state(HOST_APB, "after the repair");

  // Reset while a RELOAD shifts; the command dies with the reset
  inject(HOST_APB, lrc_cmd_packet(cluster, LRC_OP_RELOAD, STATUS_OK));
  start = cycle;
  while (pin_shifts[cluster] < 200 && cycle - start < 20_000) @(posedge clk);
  check(pin_shifts[cluster] >= 200, "RELOAD did not shift");

  // An APB access whose setup phase is in the first cycle after the reset
  fork
    fabric_reset(8);
    begin
      wait (rst_n === 1'b0);
      wait (rst_n === 1'b1);
      host_read(HOST_APB, REG_ALLOC_STATUS, value, "ALLOC_STATUS in the first cycle");
    end
  join
  check(value[0] == 1'b0, $sformatf("ALLOC_STATUS %08h right after the reset", value));

  // Power is good when the reset ends, so every cache loads its chain at once
  repeat (20) @(posedge clk);
  for (int c = 0; c < Clusters; c++) begin
    check(shift_seen[c] && first_shift_cycle[c] - reset_release_cycle <= FirstLoadBound,
          $sformatf("cluster %0d: first chain shift %0d cycles after rst_ni rose", c,
                    shift_seen[c] ? first_shift_cycle[c] - reset_release_cycle : 0));
  end
  note($sformatf("first chain shift %0d cycles after rst_ni rose",
                 first_shift_cycle[0] - reset_release_cycle));
  wait_alloc_boot();
  claim(HOST_APB);
  wait_lrc_boot(HOST_APB, all_clusters());
  check_state(HOST_APB, "after the reset in mid-shift");
  pass_run(HOST_APB, cluster, sram, 4, 2);
  quiet(HOST_APB, "after the reset in mid-shift");
  release_lock(HOST_APB);
endtask
