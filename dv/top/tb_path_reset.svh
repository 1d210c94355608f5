// ============================================================================
// tb_path_reset.svh  Lock, commit, reset and large build tests
// ============================================================================

// ============================================================================
// Lock broken while JTAG stages a packet
// ============================================================================

task automatic test_lock_break_staging();
  int unsigned             cluster;
  logic [31:0]             jtag_value;
  logic [31:0]             apb_value;
  logic [31:0]             value;
  logic [31:0]             words[$];
  logic [PayloadWidth-1:0] flits[$];
  head_t                   head;
  hw_path_packet           jtag_packet;
  hw_path_packet           packet;
  hw_path_packet           packets[$];
  bit                      is_pending;
  int unsigned             drained;

  cluster    = Clusters - 1;
  jtag_value = 32'h07A6_0001;
  apb_value  = 32'hA9B0_0002;

  // JTAG stages half of a REG_WR: the address word and the data word
  claim(HOST_JTAG);
  jtag_packet = write_reg(cluster, cluster_reg(UNIT_REGS, CREG_NI_SCRATCH), jtag_value);
  path.staging_words(jtag_packet, words);
  host_write(HOST_JTAG, REG_INJ_DATA, words[0], "INJ_DATA[0]");
  host_write(HOST_JTAG, REG_INJ_DATA + 12'h8, words[2], "INJ_DATA[2]");
  host_read(HOST_JTAG, REG_INJ_DATA, value, "INJ_DATA[0]");
  check(value == words[0], $sformatf("JTAG INJ_DATA[0] reads %08h, staged %08h", value,
                                     words[0]));

  // APB breaks the lock and sends its own packet
  lock_op(HOST_APB, LOCK_OP_BREAK, LockBreakKey);
  host_read(HOST_APB, REG_LOCK, value, "LOCK");
  check(value[1:0] == HOST_APB, $sformatf("LOCK %08h after the break", value));
  host_read(HOST_APB, REG_IRQ_STATUS, value, "IRQ_STATUS");
  check(value[IRQ_LOCK_BROKEN], $sformatf("lock-broken interrupt not set, IRQ_STATUS %08h", value));
  host_read(HOST_APB, REG_INJ_DATA, value, "INJ_DATA[0]");
  check(value == 32'h0, $sformatf("APB INJ_DATA[0] reads %08h, never written", value));
  packets.push_back(write_reg(cluster, cluster_reg(UNIT_REGS, CREG_NI_SCRATCH), apb_value));
  run_packets(HOST_APB, packets);
  packets.delete();

  // JTAG finishes its packet and commits: every write refused
  host_write_refused(HOST_JTAG, REG_INJ_DATA + 12'h4, words[1], "INJ_DATA[1]");
  host_write_refused(HOST_JTAG, REG_INJ_DATA + 12'hC, words[3], "INJ_DATA[3]");
  host_write_refused(HOST_JTAG, REG_INJ_COMMIT, path.commit_word(jtag_packet), "INJ_COMMIT");
  // A refused write changes nothing: no error bit and no interrupt
  inj_error[HOST_JTAG] = 0;
  read_inj_status(HOST_JTAG, is_pending);
  host_read(HOST_APB, REG_IRQ_STATUS, value, "IRQ_STATUS");
  check(!value[IRQ_INJ_ERROR], $sformatf("refused write raised the injection-error interrupt, IRQ_STATUS %08h",
                                         value));
  for (int word = 0; word < 4; word++) begin
    host_read(HOST_JTAG, REG_INJ_DATA + 12'(4 * word), value, "INJ_DATA");
    check(value == 32'h0, $sformatf("JTAG INJ_DATA[%0d] reads %08h after the break", word,
                                    value));
  end

  // The cluster holds APB's value and nothing else arrives
  packets.push_back(read_reg(cluster, cluster_reg(UNIT_REGS, CREG_NI_SCRATCH), apb_value));
  run_packets(HOST_APB, packets);
  packets.delete();
  repeat (500) @(posedge clk);
  drain_cq(HOST_APB, drained);
  check(drained == 0, $sformatf("%0d entries after APB's packets", drained));
  check_quiet(HOST_APB, "after the break");

  // JTAG takes the lock back and commits after writing only the head's
  // upper word. Its cleared address word makes this a write to NI_ID.
  release_lock(HOST_APB);
  claim(HOST_JTAG);
  host_write(HOST_JTAG, REG_INJ_DATA + 12'h4, words[1], "INJ_DATA[1]");
  head        = {words[1], 32'h0};
  flits       = '{PayloadWidth'(head), PayloadWidth'(0)};
  packet      = path.raw_packet($sformatf("REG_WR c%0d from cleared staging", cluster), cluster,
                                VNET_CTRL, flits, UNIT_REGS, 1);
  packet.answers.push_back(hw_ref_path::expect_entry(cluster, MSG_COMPL, head.tag,
                                             hw_ref_path::compl_word(UNIT_REGS, STATUS_ERROR)));
  host_write(HOST_JTAG, REG_INJ_COMMIT, path.commit_word(packet), "INJ_COMMIT");
  path.commit(HOST_JTAG, packet, cycle);
  packets.push_back(read_reg(cluster, cluster_reg(UNIT_REGS, CREG_NI_SCRATCH), apb_value));
  run_packets(HOST_JTAG, packets);
  check_quiet(HOST_JTAG, "after the JTAG commit");
  release_lock(HOST_JTAG);
endtask

// ============================================================================
// Commits refused by the scheduler
// ============================================================================

// A refused commit injects nothing and raises interrupt bit 3
task automatic refused_commit(input string what, input logic [PayloadWidth-1:0] flits[$],
                              input logic [31:0] commit);
  logic [31:0] value;
  logic [31:0] unused_rdata;
  access_e     result;
  bit          is_pending;
  host_write(HOST_APB, REG_IRQ_STATUS, 32'(1) << IRQ_INJ_ERROR, "IRQ_STATUS");
  foreach (flits[i]) begin
    if (i >= MaxPacketFlits) break;
    host_write(HOST_APB, REG_INJ_DATA + 12'(8 * i), flits[i][31:0], "INJ_DATA");
    host_write(HOST_APB, REG_INJ_DATA + 12'(8 * i + 4), flits[i][63:32], "INJ_DATA");
  end

  // The answer to the commit write itself is left open by the register map
  host_access(HOST_APB, 1'b1, REG_INJ_COMMIT, commit, unused_rdata, result);
  if (inj_error[HOST_APB] == 0) inj_error[HOST_APB] = 1;
  read_inj_status(HOST_APB, is_pending);
  inj_error[HOST_APB] = -1;
  host_read(HOST_APB, REG_IRQ_STATUS, value, "IRQ_STATUS");
  check(value[IRQ_INJ_ERROR], $sformatf("%s: no injection-error interrupt, IRQ_STATUS %08h",
                                        what, value));
  repeat (200) @(posedge clk);
  host_read(HOST_APB, REG_CQ_STATUS, value, "CQ_STATUS");
  check(value == 32'h0, $sformatf("%s: CQ_STATUS %08h after a refused commit", what, value));
endtask

task automatic test_commit_refusals();
  int unsigned             cluster;
  logic [PayloadWidth-1:0] flits[$];
  logic [31:0]             value;
  head_t                   head;
  inj_commit_t             commit;
  march_program_t          none;
  march_result_t           result;
  hw_path_packet           first_run;
  hw_path_packet           second_run;
  hw_path_packet           packet;
  hw_path_packet           packets[$];

  cluster = Clusters - 1;
  foreach (none[i]) none[i] = '0;
  claim(HOST_APB);

  // Lengths 0 and 10, and a CTRL packet of 3 flits
  packet = read_reg(cluster, cluster_reg(UNIT_REGS, CREG_NI_ID), ni_id_value(cluster));
  flits  = packet.flits;
  commit = '0;
  commit.vnet = VNET_CTRL;
  refused_commit("length 0", flits, 32'(commit));
  for (int i = 1; i < 10; i++) flits.push_back({$urandom, $urandom});
  commit.length = 4'd10;
  commit.vnet   = VNET_SCAN;
  refused_commit("length 10", flits, 32'(commit));
  head     = flits[0];
  head.len = 4'd3;
  flits    = '{PayloadWidth'(head), {$urandom, $urandom}, {$urandom, $urandom}};
  commit.length = 4'd3;
  commit.vnet   = VNET_CTRL;
  refused_commit("CTRL of 3 flits", flits, 32'(commit));

  // Destinations that are not clusters of the build
  head          = packet.flits[0];
  head.dst.port = EP_ALLOC;
  head.dst.x    = '0;
  head.dst.y    = '0;
  flits         = '{PayloadWidth'(head)};
  commit.length = 4'd1;
  refused_commit("destination the allocator", flits, 32'(commit));
  head.dst.port = EP_CTRL;
  flits         = '{PayloadWidth'(head)};
  refused_commit("destination the controller", flits, 32'(commit));
  if (MeshX < 4) begin
    head.dst.port = EP_CLUSTER;
    head.dst.x    = CoordWidth'(MeshX);
    flits         = '{PayloadWidth'(head)};
    refused_commit("destination outside the mesh", flits, 32'(commit));
  end

  // A commit while a packet is pending: the second run waits behind the first
  mbist_packet(cluster, 1, 6, 3, MARCH_C_MINUS, 1, none, first_run, result);
  mbist_packet(cluster, 2, 4, 3, MARCH_CHECKER, 1, none, second_run, result);
  cluster_settle();
  inject(HOST_APB, first_run);
  inject(HOST_APB, second_run);
  repeat (100) @(posedge clk);
  check(path.pending[HOST_APB] != null, "second run not held");
  flits = packet.flits;
  commit.length = 4'd1;
  commit.vnet   = VNET_CTRL;
  refused_commit("commit while pending", flits, 32'(commit));
  finish_all(HOST_APB);

  // The path still works
  packets.push_back(read_reg(cluster, cluster_reg(UNIT_REGS, CREG_NI_ID), ni_id_value(cluster)));
  run_packets(HOST_APB, packets);
  check_quiet(HOST_APB, "after the refused commits");
  release_lock(HOST_APB);
endtask

// ============================================================================
// Fabric reset in mid-traffic
// ============================================================================

task automatic test_reset_fabric();
  int unsigned    mbist_cluster;
  int unsigned    scan_cluster;
  int unsigned    reg_cluster;
  int unsigned    starts;
  logic [31:0]    value;
  march_program_t none;
  march_result_t  result;
  hw_ref_scan     run;
  hw_path_packet  packet;
  hw_path_packet  packets[$];
  hw_path_packet  scan_list[$];
  path_packet_queue_t  lists[Clusters];
  longint unsigned start;
  bit             is_pending;

  mbist_cluster = 1 % Clusters;
  scan_cluster  = 0;
  reg_cluster   = Clusters - 1;
  foreach (none[i]) none[i] = '0;
  claim(HOST_APB);

  // A long MBIST run, a scan run on slow chains and a register write
  plant_defect(mbist_cluster, 2, make_cell_defect(DEFECT_SA1, 40, 3, 17));
  mbist_packet(mbist_cluster, 2, 7, 3, MARCH_C_MINUS, 1, none, packet, result);
  scan_run(scan_cluster, 20, 6, 40, run);
  cluster_settle();
  scan_packets(scan_cluster, run, 8, scan_list);
  starts = run_starts[mbist_cluster].size();
  packets.push_back(write_reg(reg_cluster, cluster_reg(UNIT_REGS, CREG_NI_SCRATCH),
                              32'h5EED_0003));
  run_packets(HOST_APB, packets);
  packets.delete();
  inject(HOST_APB, packet);
  for (int i = 0; i < 6; i++) inject(HOST_APB, scan_list[i]);

  start = cycle;
  while (run_starts[mbist_cluster].size() == starts && cycle - start < 5000) @(posedge clk);
  check(run_starts[mbist_cluster].size() > starts && sram_req[mbist_cluster].test_en,
        "MBIST run not in progress before the reset");
  note($sformatf("fabric reset with %0d packets open: %s", path.open.size(), path.open_text()));

  // Reset while the MBIST runs, the chains shift and the last commit is fresh
  rst_n = 1'b0;
  hub.reset();
  path.reset();
  march_model(mbist_cluster, 2).forget_contents();
  foreach (inj_error[host]) inj_error[host] = 0;
  repeat (16) @(posedge clk);
  check(run_ends[mbist_cluster].size() == run_starts[mbist_cluster].size(),
        "MBIST run still on the SRAM bus in reset");

  // APB setup phase on the first edge after rst_ni rises
  fork
    host_read(HOST_APB, REG_CQ_STATUS, value, "CQ_STATUS after reset");
    begin
      @(posedge clk);
      #0.3;
      rst_n = 1'b1;
    end
  join
  check(value == 32'h0, $sformatf("CQ_STATUS %08h after the reset", value));
  host_read(HOST_APB, REG_LOCK, value, "LOCK");
  check(value[1:0] == HOST_NONE, $sformatf("LOCK %08h after the reset", value));
  host_read(HOST_APB, REG_PROGRESS_TIMEOUT, value, "PROGRESS_TIMEOUT");
  check(value == ProgressTimeout, $sformatf("PROGRESS_TIMEOUT %0d after the reset", value));
  status_sweep(HOST_APB, 1'b1);
  read_inj_status(HOST_APB, is_pending);
  repeat (2000) @(posedge clk);
  status_sweep(HOST_APB, 1'b1);
  host_read(HOST_APB, REG_CQ_STATUS, value, "CQ_STATUS");
  check(value == 32'h0, $sformatf("CQ_STATUS %08h 2,000 cycles after the reset", value));

  // Traffic again: register reset values, a new MBIST run and a new scan run
  claim(HOST_APB);
  lists[reg_cluster].push_back(read_reg(reg_cluster, cluster_reg(UNIT_REGS, CREG_NI_SCRATCH),
                                        32'h0));
  lists[reg_cluster].push_back(write_reg(reg_cluster, cluster_reg(UNIT_REGS, CREG_NI_SCRATCH),
                                         32'h5EED_0004));
  lists[reg_cluster].push_back(read_reg(reg_cluster, cluster_reg(UNIT_REGS, CREG_NI_SCRATCH),
                                        32'h5EED_0004));
  mbist_packet(mbist_cluster, 2, 6, 3, MARCH_C_MINUS, 2, none, packet, result);
  lists[mbist_cluster].push_back(packet);
  scan_run(scan_cluster, 9, 4, 80, run);
  scan_fault(scan_cluster, run, 2, 5, 8);
  cluster_settle();
  scan_packets(scan_cluster, run, 8, lists[scan_cluster]);
  packets.delete();
  interleave(lists, packets);
  run_packets(HOST_APB, packets);
  check(run.all_results_seen(), "scan run after the reset incomplete");
  check_quiet(HOST_APB, "after the reset");
  release_lock(HOST_APB);
endtask

// ============================================================================
// TAP reset with JTAG accesses in flight
// ============================================================================

// Reads retried while the TAP reports BUSY after its reset
task automatic jtag_read_retry(input logic [11:0] addr, output logic [31:0] rdata,
                               input string what);
  jtag_status_e status;
  int unsigned  saved_polls;
  int unsigned  busy;
  saved_polls      = u_harness.u_jtag.max_polls;
  u_harness.u_jtag.max_polls = 4;
  busy             = 0;
  for (int attempt = 0; attempt < 24; attempt++) begin
    jtag_fabric_start(1'b0, addr, '0);
    jtag_fabric_wait(status, rdata);
    accesses[HOST_JTAG]++;
    if (status != JTAG_BUSY) break;
    busy++;
  end
  u_harness.u_jtag.max_polls = saved_polls;
  note($sformatf("%s: JTAG read after TAP reset answered %s after %0d BUSY", what,
                 status.name(), busy));
  check(status == JTAG_OK, $sformatf("%s: JTAG read after TAP reset ended %s", what,
                                     status.name()));
endtask

task automatic wait_injected_only(input host_e host);
  bit is_pending;
  longint unsigned start;
  start = cycle;
  do begin
    read_inj_status(host, is_pending);
  end while (is_pending && cycle - start < 50_000);
  check(!is_pending, "packet not injected");
endtask

task automatic test_reset_tap();
  int unsigned   cluster;
  logic [31:0]   value;
  logic [31:0]   info;
  logic [31:0]   fields;
  logic [31:0]   words[$];
  hw_path_packet first;
  hw_path_packet second;
  hw_path_packet packet;
  hw_path_packet packets[$];
  longint unsigned start;
  string         problem;
  bit            is_pending;

  cluster = 1 % Clusters;
  claim(HOST_JTAG);

  // Two answers queued
  first  = read_reg(cluster, cluster_reg(UNIT_REGS, CREG_NI_ID), ni_id_value(cluster),
                    32'h0000_0FFF);
  second = write_reg(cluster, cluster_reg(UNIT_REGS, CREG_NI_SCRATCH), 32'h07A9_0001);
  stage_and_commit(HOST_JTAG, first);
  wait_injected_only(HOST_JTAG);
  stage_and_commit(HOST_JTAG, second);
  wait_injected_only(HOST_JTAG);
  start = cycle;
  do begin
    host_read(HOST_APB, REG_CQ_STATUS, value, "CQ_STATUS");
  end while (value[5:0] < 2 && cycle - start < 20_000);
  check(value == 32'd2, $sformatf("CQ_STATUS %08h, expected two answers", value));

  // APB reads the oldest entry, then JTAG pops it and the TAP is reset
  host_read(HOST_APB, REG_CQ_INFO, info, "CQ_INFO");
  host_read(HOST_APB, REG_CQ_FIELDS, fields, "CQ_FIELDS");
  problem = path.check_entry(path.decode_cq(info, fields, '0), cycle);
  check(problem == "", problem);
  jtag_fabric_start(1'b1, REG_CQ_POP, 32'h0);
  accesses[HOST_JTAG]++;
  jtag_reset_by_trst();
  jtag_read_retry(REG_CQ_STATUS, value, "CQ_STATUS");
  check(value == 32'd1, $sformatf("CQ_STATUS %08h after a pop cut by TAP reset, expected 1",
                                  value));
  finish_all(HOST_JTAG);

  // TAP reset in Shift-DR of a commit: nothing is launched
  packet = write_reg(cluster, cluster_reg(UNIT_REGS, CREG_NI_SCRATCH), 32'h07A9_0003);
  path.staging_words(packet, words);
  foreach (words[i]) host_write(HOST_JTAG, REG_INJ_DATA + 12'(4 * i), words[i], "INJ_DATA");
  jtag_fabric_start(1'b1, REG_INJ_COMMIT, path.commit_word(packet), 20);
  #30;
  jtag_trst_release();
  jtag_read_retry(REG_INJ_STATUS, value, "INJ_STATUS");
  problem = path.check_inj_status(HOST_JTAG, value, 1'b0);
  check(problem == "" && !value[0], $sformatf("INJ_STATUS %08h after a cut commit: %s", value,
                                              problem));
  repeat (500) @(posedge clk);
  host_read(HOST_APB, REG_CQ_STATUS, value, "CQ_STATUS");
  check(value == 32'h0, $sformatf("CQ_STATUS %08h after a commit cut in Shift-DR", value));

  // The staging is untouched by the TAP reset
  host_write(HOST_JTAG, REG_INJ_COMMIT, path.commit_word(packet), "INJ_COMMIT");
  path.commit(HOST_JTAG, packet, cycle);
  finish_all(HOST_JTAG);

  // Commit in flight at a TAP reset: executed exactly once
  packet = write_reg(cluster, cluster_reg(UNIT_REGS, CREG_NI_SCRATCH), 32'h07A9_0004);
  path.staging_words(packet, words);
  foreach (words[i]) host_write(HOST_JTAG, REG_INJ_DATA + 12'(4 * i), words[i], "INJ_DATA");
  jtag_fabric_start(1'b1, REG_INJ_COMMIT, path.commit_word(packet));
  accesses[HOST_JTAG]++;
  path.commit(HOST_JTAG, packet, cycle);
  jtag_reset_by_trst();
  jtag_read_retry(REG_INJ_STATUS, value, "INJ_STATUS");
  problem = path.check_inj_status(HOST_JTAG, value, 1'b0);
  check(problem == "", $sformatf("INJ_STATUS %08h after a commit cut by TAP reset: %s", value,
                                 problem));
  finish_all(HOST_JTAG);
  repeat (500) @(posedge clk);
  packets.push_back(read_reg(cluster, cluster_reg(UNIT_REGS, CREG_NI_SCRATCH), 32'h07A9_0004));
  run_packets(HOST_JTAG, packets);
  check_quiet(HOST_JTAG, "after the TAP resets");
  release_lock(HOST_JTAG);
endtask

// ============================================================================
// Random initial state
// ============================================================================

task automatic test_random_init();
  path_packet_queue_t  lists[Clusters];
  hw_path_packet  merged[$];
  hw_path_packet  packet;
  hw_ref_scan     run;
  march_program_t none;
  march_result_t  result;

  check($test$plusargs("RANDOM_INIT"), "random_init runs without +RANDOM_INIT");
  foreach (none[i]) none[i] = '0;
  status_sweep(HOST_APB, 1'b1);
  claim(HOST_APB);
  for (int c = 0; c < Clusters; c++) begin
    lists[c].push_back(read_reg(c, cluster_reg(UNIT_REGS, CREG_NI_STATUS), 32'h1, 32'h7));
    lists[c].push_back(read_reg(c, cluster_reg(UNIT_REGS, CREG_NI_UNKNOWN), 32'h0));
    lists[c].push_back(read_reg(c, cluster_reg(UNIT_REGS, CREG_NI_SCRATCH), 32'h0));
    lists[c].push_back(read_reg(c, cluster_reg(UNIT_MBIST, CREG_MBIST_STATUS), 32'h0, 32'hF));
    lists[c].push_back(read_reg(c, cluster_reg(UNIT_SCAN, CREG_SCAN_STATUS), 32'h0, 32'h3));
    lists[c].push_back(write_reg(c, cluster_reg(UNIT_REGS, CREG_NI_SCRATCH), 32'h1000 + c));
    lists[c].push_back(read_reg(c, cluster_reg(UNIT_REGS, CREG_NI_SCRATCH), 32'h1000 + c));
  end
  mbist_packet(0, 1, 3, 2, MARCH_C_MINUS, 1, none, packet, result);
  lists[0].push_back(packet);
  scan_run(Clusters - 1, 5, 3, 90, run);
  cluster_settle();
  scan_packets(Clusters - 1, run, 8, lists[Clusters-1]);
  interleave(lists, merged);
  run_packets(HOST_APB, merged);
  check(run.all_results_seen(), "scan run incomplete");
  check_quiet(HOST_APB, "after the random start");
  release_lock(HOST_APB);
endtask

// ============================================================================
// Large build smoke test to the last cluster
// ============================================================================

task automatic test_large_smoke();
  int unsigned    cluster;
  int unsigned    sram;
  logic [31:0]    value;
  march_program_t none;
  march_result_t  result;
  hw_ref_scan     run;
  hw_path_packet  packet;
  hw_path_packet  packets[$];
  string          problem;

  cluster = Clusters - 1;
  sram    = Srams - 1;
  foreach (none[i]) none[i] = '0;
  check(MeshX == 4 && MeshY == 4 && Srams == 64, "large_smoke needs the large build");
  host_read(HOST_APB, REG_BUILD, value, "BUILD");
  check(value[23:0] == hub.build_value(), $sformatf("BUILD %08h, expected %08h", value,
                                                    hub.build_value()));
  claim(HOST_APB);

  packets.push_back(read_reg(cluster, cluster_reg(UNIT_REGS, CREG_NI_ID), ni_id_value(cluster),
                             32'h0000_0FFF));
  packets.push_back(write_reg(cluster, cluster_reg(UNIT_REGS, CREG_NI_SCRATCH), 32'h1A26_E015));
  packets.push_back(read_reg(cluster, cluster_reg(UNIT_REGS, CREG_NI_SCRATCH), 32'h1A26_E015));
  plant_defect(cluster, sram, make_cell_defect(DEFECT_SA0, 5, 2, 11));
  mbist_packet(cluster, sram, 4, 2, MARCH_C_MINUS, 2, none, packet, result);
  packets.push_back(packet);
  scan_run(cluster, 6, 3, 90, run);
  scan_fault(cluster, run, 1, 9, 2);
  cluster_settle();
  scan_packets(cluster, run, 8, packets);
  run_packets(HOST_APB, packets);
  packets.delete();

  mbist_register_reads(cluster, result, 2, packets);
  scan_register_reads(cluster, run, packets);
  run_packets(HOST_APB, packets);

  // JTAG sees the same cluster state
  host_read(HOST_JTAG, REG_CL_STATUS + 12'(4 * cluster), value, "CL_STATUS");
  problem = path.check_cl_status(cluster, value, 1'b0, 1'b1);
  check(problem == "", $sformatf("JTAG CL_STATUS[%0d] %08h: %s", cluster, value, problem));
  check_quiet(HOST_APB, "large build");
  release_lock(HOST_APB);
endtask
