// ============================================================================
// tb_pdma_tests.svh  Pattern DMA unit tests
// ============================================================================

// ============================================================================
// Common steps
// ============================================================================

// End of a job as the test meant it, next to what the model counted
task automatic expect_end(hw_ref_pdma_job job, status_e status, job_cause_e cause);
  if (!job.ended || job.end_status != status || job.end_cause != cause) begin
    fail($sformatf(
         "%s ended %0b %s cause %s, want %s cause %s",
         job.describe(),
         job.ended,
         job.end_status.name(),
         job.end_cause.name(),
         status.name(),
         cause.name()
         ));
  end
endtask

// A job that ran whole: OK or FAIL by its planned results
task automatic expect_whole(hw_ref_pdma_job job);
  expect_end(job, (job.planned_failing() != 0) ? STATUS_FAIL : STATUS_OK, JOB_CAUSE_NONE);
  if (job.results != job.patterns() || job.failing != job.planned_failing()) begin
    fail($sformatf(
         "%s counted %0d results and %0d failing, want %0d and %0d",
         job.describe(),
         job.results,
         job.failing,
         job.patterns(),
         job.planned_failing()
         ));
  end
endtask

function automatic int unsigned pick(int unsigned low, int unsigned high);
  return $urandom_range(high, low);
endfunction

// Rings enabled on every cluster
task automatic setup_all(int unsigned size, int unsigned log_size = 64);
  setup_log(log_size);
  for (int unsigned c = 0; c < Clusters; c++) setup_ring(c, size);
endtask

function automatic int unsigned ring_space(int unsigned cluster);
  hw_ref_pdma_ring ring;
  int unsigned     used;
  ring = model.rings[cluster];
  used = (ring.tail + ring.size - ring.head) % ring.size + staged[cluster];
  return ring.size - 1 - used;
endfunction

// ============================================================================
// Directed tests
// ============================================================================

task automatic test_one_job();
  hw_ref_pdma_job job;
  int unsigned    cluster;
  phase   = "one job";
  cluster = pick(0, Clusters - 1);
  setup_log(16);
  setup_ring(cluster, 8);
  job = new_job(cluster, 5, 12, 100, 1'b1, 1'b0, 30);
  run_job(job);
  wait_ended(cluster, 1, phase);
  settle(phase);
  expect_whole(job);
  if (done_pulses != 1 || error_pulses != 0) fail("one job-done pulse expected");
endtask

task automatic test_all_clusters();
  hw_ref_pdma_job jobs[$];
  phase = "one job on every cluster";
  setup_all(4);
  for (int unsigned c = 0; c < Clusters; c++) begin
    // Chain lengths 1 to 9 give every answer count from 8 down to 1
    jobs.push_back(new_job(c, 1 + c % 9, pick(2, 9), pick(1, 250), c % 2, 1'b0, 25));
    store_job(jobs[c]);
  end
  for (int unsigned c = 0; c < Clusters; c++) publish(c);
  for (int unsigned c = 0; c < Clusters; c++) wait_ended(c, 1, phase);
  settle(phase);
  foreach (jobs[i]) expect_whole(jobs[i]);
endtask

// Ring 0 takes twelve jobs through a ring of four, the other rings two each
task automatic test_many_jobs();
  hw_ref_pdma_job jobs[$];
  int unsigned    written;
  phase = "many jobs in one ring";
  setup_all(4);
  for (int unsigned c = 1; c < Clusters; c++) begin
    for (int i = 0; i < 2; i++) jobs.push_back(new_job(c, pick(1, 12), pick(1, 8), 50));
    foreach (jobs[i]) if (jobs[i].cluster == c) store_job(jobs[i]);
    publish(c);
  end
  written = 0;
  while (written < 12) begin
    if (ring_space(0) == 0) begin
      @(posedge clk_i);
      continue;
    end
    jobs.push_back(new_job(0, pick(1, 12), pick(1, 10), 50, written % 3 == 0));
    run_job(jobs[$]);
    written++;
  end
  wait_ended(0, 12, phase);

  // Disabled while a job runs: that job ends, the next waits
  phase = "ring disabled during a job";
  jobs.push_back(new_job(0, 16, 30, 50));
  run_job(jobs[$]);
  wait (sched_state[0] == JOB_ADMITTED);
  reg_write(ring_reg(REG_RING_CTRL, 0), 32'h2);
  jobs.push_back(new_job(0, 2, 3, 50));
  run_job(jobs[$]);
  wait_ended(0, 13, phase);
  settle(phase);
  if (status_next[0] != 13 || fetch_next[0] != 13) fail("disabled ring fetched its next job");
  reg_write(ring_reg(REG_RING_CTRL, 0), 32'h1);
  wait_ended(0, 14, phase);
  settle(phase);
  foreach (jobs[i]) expect_whole(jobs[i]);
endtask

// Each malformed kind between two good jobs; the ring stops after it
task automatic test_malformed();
  hw_ref_pdma_job good;
  hw_ref_pdma_job bad;
  hw_ref_pdma_job after;
  int unsigned    ended;
  phase = "malformed descriptors";
  setup_all(8);
  for (int unsigned c = 1; c < Clusters; c++) run_job(new_job(c, pick(1, 8), pick(4, 12), 80));
  ended = 0;
  for (int kind = 1; kind < PdmaDescKinds; kind++) begin
    pdma_desc_kind_e how;
    how   = pdma_desc_kind_e'(kind);
    phase = $sformatf("malformed %s", how.name());
    good  = new_job(0, pick(1, 8), pick(1, 6), 80);
    bad   = new_job(0, 8, 9, 80);
    bad.spoil(how);
    after = new_job(0, pick(1, 8), pick(1, 6), 80);
    store_job(good);
    store_job(bad);
    store_job(after);
    if (!bad.malformed()) fail($sformatf("%s is not malformed", bad.describe()));
    u_mem.clear_counters();
    publish(0);
    wait_ended(0, ended + 2, phase);
    settle(phase);
    if (u_mem.reads_touching(
            bad.data_base, bad.data_base + 8 * bad.slices.size() - 1
        ) != 0 || (bad.desc.addr != bad.data_base && u_mem.reads_touching(
            bad.desc.addr, bad.desc.addr + SlotBytes - 1
        ) != 0)) begin
      fail($sformatf("pattern data of %s read", bad.describe()));
    end
    expect_whole(good);
    expect_end(bad, STATUS_ERROR, JOB_CAUSE_MALFORMED);
    if (!model.rings[0].stopped) fail("ring 0 runs on after a malformed descriptor");
    restart_ring(0);
    wait_ended(0, ended + 3, phase);
    expect_whole(after);
    ended += 3;
  end
  settle(phase);
endtask

// Ends other than a whole run, each read back from its descriptor
task automatic test_end_causes();
  hw_ref_pdma_job job;
  hw_ref_pdma_job first;
  hw_ref_pdma_job second;
  int unsigned    one;
  int unsigned    two;
  setup_all(8);

  phase                 = "failing results";
  job                   = new_job(0, 3, 10, 100, 1'b1, 1'b0, 60);
  job.plan[0].fail      = 1'b1;
  job.plan[0].fail_bits = 12'd7;
  run_job(job);
  wait_ended(0, 1, phase);
  settle(phase);
  expect_end(job, STATUS_FAIL, JOB_CAUSE_NONE);

  phase = "one result missing";
  job = new_job(0, 4, 9, 100, 1'b1);
  job.deliver = job.patterns() - 1;
  run_job(job);
  wait_ended(0, 2, phase);
  settle(phase);
  expect_end(job, STATUS_ERROR, JOB_CAUSE_RESULTS);
  restart_ring(0);

  // Such an answer ended a run that was in progress, and the job goes on
  phase = "set-up answered ERROR";
  job = new_job(0, 6, 5, 100);
  job.compl_error_after = 0;
  run_job(job);
  wait_ended(0, 3, phase);
  settle(phase);
  expect_whole(job);

  phase = "set-up answered OK";
  job = new_job(0, 3, 4, 100);
  job.setup_compl_ok = 1'b1;
  run_job(job);
  wait_ended(0, 4, phase);
  settle(phase);
  expect_whole(job);

  phase = "scan error on a data packet";
  job = new_job(0, 2, 12, 100);
  job.compl_error_after = 2;
  run_job(job);
  wait_ended(0, 5, phase);
  settle(phase);
  expect_end(job, STATUS_ERROR, JOB_CAUSE_SCAN_ERROR);
  restart_ring(0);

  phase = "over budget";
  set_budget(500);
  job = new_job(0, 5, 5, 501, 1'b1);
  run_job(job);
  wait_ended(0, 6, phase);
  settle(phase);
  expect_end(job, STATUS_ERROR, JOB_CAUSE_OVER_BUDGET);
  restart_ring(0);

  phase  = "second job waits for budget";
  one    = 1 % Clusters;
  two    = 2 % Clusters;
  first  = new_job(one, 8, 80, 300);
  second = new_job(two, 4, 6, 300);
  store_job(first);
  store_job(second);
  publish(one);
  wait (sched_state[one] == JOB_ADMITTED);
  publish(two);
  wait (sched_state[two] == JOB_READY);
  wait_cycles(300);
  if (sched_state[two] != JOB_READY) fail("second job admitted over the budget");
  wait_ended(two, 1, phase);
  settle(phase);
  expect_whole(first);
  expect_whole(second);
  set_budget(4095);

  phase = "stop bit";
  job   = new_job(0, 7, 4, 100, 1'b1, 1'b1);
  run_job(job);
  run_job(new_job(0, 1, 2, 100));
  wait_ended(0, 7, phase);
  settle(phase);
  expect_whole(job);
  if (!model.rings[0].stopped || status_next[0] != 7) fail("ring 0 did not stop at the stop bit");
  restart_ring(0);
  wait_ended(0, 8, phase);

  phase = "no interrupt asked";
  job   = new_job(0, 9, 3, 100, 1'b0);
  run_job(job);
  wait_ended(0, 9, phase);
  settle(phase);
  expect_whole(job);
endtask

// Other rings run while the planted error hits ring 0
task automatic start_others(int unsigned skip, int unsigned fail_percent,
                            ref hw_ref_pdma_job jobs[$]);
  for (int unsigned c = 0; c < Clusters; c++) begin
    if (c == skip) continue;
    jobs.push_back(new_job(c, pick(2, 10), pick(6, 14), 60, 1'b0, 1'b0, fail_percent));
    run_job(jobs[$]);
  end
endtask

task automatic finish_others(int unsigned skip, ref hw_ref_pdma_job jobs[$]);
  for (int unsigned c = 0; c < Clusters; c++) if (c != skip) wait_ended(c, 1, phase);
  foreach (jobs[i]) expect_whole(jobs[i]);
endtask

task automatic test_axi_desc_error();
  hw_ref_pdma_job jobs  [$];
  hw_ref_pdma_job others[$];
  phase = "error on a descriptor read";
  setup_all(8);
  for (int i = 0; i < 3; i++) jobs.push_back(new_job(0, pick(2, 8), pick(4, 10), 60));
  jobs[1].desc_error = 1'b1;
  u_mem.add_error(jobs[1].desc_addr, jobs[1].desc_addr + DescBytes - 1, 2'd2, 1'b0);
  foreach (jobs[i]) store_job(jobs[i]);
  publish(0);
  start_others(0, 20, others);
  wait_ended(0, 2, phase);
  finish_others(0, others);
  settle(phase);
  expect_whole(jobs[0]);
  expect_end(jobs[1], STATUS_ERROR, JOB_CAUSE_AXI_DESC);
  if (!model.rings[0].stopped) fail("ring 0 runs on after a descriptor read error");

  phase = "restart after a descriptor read error";
  u_mem.clear_errors();
  restart_ring(0);
  wait_ended(0, 3, phase);
  settle(phase);
  expect_whole(jobs[2]);
endtask

task automatic test_axi_data_error();
  hw_ref_pdma_job job;
  hw_ref_pdma_job next;
  hw_ref_pdma_job others[$];
  int unsigned    cluster;
  phase   = "error on a pattern read";
  cluster = Clusters - 1;
  setup_all(8);
  job  = new_job(cluster, 8, 30, 60, 1'b1);
  next = new_job(cluster, 3, 5, 60);
  u_mem.add_error(job.block_addr(5) + 16, job.block_addr(5) + 16, 2'd3, 1'b0);
  store_job(job);
  store_job(next);
  publish(cluster);
  start_others(cluster, 20, others);
  wait_ended(cluster, 1, phase);
  finish_others(cluster, others);
  settle(phase);
  expect_end(job, STATUS_ERROR, JOB_CAUSE_AXI_DATA);
  if (!model.rings[cluster].stopped) fail("ring runs on after a pattern read error");
  if (job.results > 4 * pdma_answer_bound(8))
    fail($sformatf("%0d results after block 5 failed", job.results));

  phase = "restart after a pattern read error";
  u_mem.clear_errors();
  restart_ring(cluster);
  wait_ended(cluster, 2, phase);
  settle(phase);
  expect_whole(next);
endtask

task automatic test_take_at_error();
  hw_ref_pdma_job job;
  hw_ref_pdma_job next;
  int unsigned    cluster;
  phase              = "take in the cycle of a pattern read error";
  cluster            = 1;
  error_take_cluster = int'(cluster);
  setup_all(8);
  job  = new_job(cluster, 8, 30, 60);
  next = new_job(cluster, 3, 5, 60);
  u_mem.add_error(job.block_addr(5) + 16, job.block_addr(5) + 16, 2'd3, 1'b0);
  store_job(job);
  store_job(next);
  publish(cluster);
  wait_ended(cluster, 1, phase);
  settle(phase);
  expect_end(job, STATUS_ERROR, JOB_CAUSE_AXI_DATA);
  if (withdrawn_takes != 1)
    fail($sformatf("%0d takes after a withdrawn offer, want 1", withdrawn_takes));
  if (!stopped[cluster]) fail("no job_stop after the take in the cycle of the error");

  phase              = "restart after the take in the cycle of an error";
  error_take_cluster = -1;
  u_mem.clear_errors();
  restart_ring(cluster);
  wait_ended(cluster, 2, phase);
  settle(phase);
  expect_whole(next);
endtask

task automatic test_axi_log_error();
  hw_ref_pdma_job job;
  hw_ref_pdma_job next;
  hw_ref_pdma_job others[$];
  logic [31:0]    slot;
  int unsigned    cluster;
  phase   = "error on a log write";
  cluster = 2 % Clusters;
  setup_all(8, 8);
  job  = new_job(cluster, 4, 20, 60);
  next = new_job(cluster, 2, 4, 60, 1'b0, 1'b0, 50);
  job.fail_only(3);
  slot = model.log.base + LogRecordBytes * model.log.tail;
  u_mem.add_error(slot, slot + LogRecordBytes - 1, 2'd2, 1'b1);
  store_job(job);
  store_job(next);
  publish(cluster);
  start_others(cluster, 0, others);
  wait_ended(cluster, 1, phase);
  finish_others(cluster, others);
  settle(phase);
  expect_end(job, STATUS_ERROR, JOB_CAUSE_AXI_LOG);
  if (!model.rings[cluster].stopped) fail("ring runs on after a log write error");

  phase = "restart after a log write error";
  u_mem.clear_errors();
  reg_write(REG_LOG_SIZE, 8);
  restart_ring(cluster);
  wait_ended(cluster, 2, phase);
  settle(phase);
  expect_whole(next);
endtask

task automatic test_axi_status_error();
  hw_ref_pdma_job job;
  hw_ref_pdma_job next;
  hw_ref_pdma_job others[$];
  int unsigned    cluster;
  phase   = "error on a status write";
  cluster = 1 % Clusters;
  setup_all(8);
  job = new_job(cluster, 5, 6, 60, 1'b1);
  next = new_job(cluster, 2, 7, 60, 1'b1);
  job.status_error = 1'b1;
  u_mem.add_error(job.status_addr(), job.status_addr() + 7, 2'd2, 1'b1);
  store_job(job);
  store_job(next);
  publish(cluster);
  start_others(cluster, 20, others);
  wait_ended(cluster, 1, phase);
  finish_others(cluster, others);
  settle(phase);
  expect_whole(job);
  if (!model.rings[cluster].stopped) fail("ring runs on after a status write error");

  phase = "restart after a status write error";
  u_mem.clear_errors();
  restart_ring(cluster);
  wait_ended(cluster, 2, phase);
  settle(phase);
  expect_whole(next);
endtask

// Log ring of six records: wrap, full, drops, then rings too small to hold any
task automatic test_log_wrap();
  hw_ref_pdma_job job;
  logic [31:0]    data;
  int unsigned    ended;
  phase = "log ring wrap";
  setup_all(8, 6);
  ended = 0;
  for (int round = 0; round < 6; round++) begin
    job = new_job(0, 2, 4, 60, 1'b0, 1'b0, 100);
    run_job(job);
    ended++;
    wait_ended(0, ended, phase);
    settle(phase);
    expect_whole(job);
    // Software takes all but one record now and then
    if (round % 2 == 1) begin
      reg_read(REG_LOG_TAIL, data);
      reg_write(REG_LOG_HEAD, (data + 5) % 6);
    end
  end
  if (model.log.dropped == 0) fail("no record dropped in a full log ring");

  phase = "log head refused at or above the size";
  reg_write(REG_LOG_HEAD, 6);
  reg_write(REG_LOG_HEAD, 7);
  check_regs();

  phase = "log ring of one record";
  reg_write(REG_LOG_SIZE, 1);
  job = new_job(0, 1, 5, 60, 1'b0, 1'b0, 100);
  run_job(job);
  wait_ended(0, ++ended, phase);
  settle(phase);

  phase = "log ring of no record";
  reg_write(REG_LOG_SIZE, 0);
  job = new_job(0, 3, 3, 60, 1'b0, 1'b0, 100);
  run_job(job);
  wait_ended(0, ++ended, phase);
  settle(phase);

  phase = "dropped count cleared";
  reg_write(REG_PDMA_CTRL, 32'h1);
  check_regs();
  reg_write(REG_LOG_SIZE, 4);
  job = new_job(0, 2, 6, 60, 1'b0, 1'b0, 100);
  run_job(job);
  wait_ended(0, ++ended, phase);
  settle(phase);
endtask

// Long jobs on every cluster, the link taking packets at its full rate
task automatic test_reads_in_flight();
  hw_ref_pdma_job jobs[$];
  logic [31:0]    status;
  phase = "reads in flight";
  setup_all(4);
  reg_write(REG_PDMA_CTRL, 32'h1);
  u_mem.clear_counters();
  take_enable = 1'b0;
  for (int unsigned c = 0; c < Clusters; c++) begin
    jobs.push_back(new_job(c, 16, 40, 100));
    store_job(jobs[c]);
  end
  for (int unsigned c = 0; c < Clusters; c++) publish(c);
  wait_cycles(300);
  take_enable = 1'b1;
  for (int unsigned c = 0; c < Clusters; c++) wait_ended(c, 1, phase);
  settle(phase);
  foreach (jobs[i]) expect_whole(jobs[i]);
  reg_read(REG_PDMA_STATUS, status);
  $display("MEASURE reads_outstanding_max = %0d (target %0d)", u_mem.reads_outstanding_max,
           MaxReadsOutstanding);
  if (status[12:8] != u_mem.reads_outstanding_max) begin
    fail($sformatf(
         "PDMA_STATUS shows %0d reads at most, the memory saw %0d",
         status[12:8],
         u_mem.reads_outstanding_max
         ));
  end
  if (u_mem.reads_outstanding_max < MaxReadsOutstanding) begin
    fail($sformatf(
         "at most %0d reads outstanding, target %0d",
         u_mem.reads_outstanding_max,
         MaxReadsOutstanding
         ));
  end
endtask

// Eight clusters streaming at once: each keeps two packets ready, and the link never idles
task automatic test_staging();
  hw_ref_pdma_job         jobs              [$];
  int unsigned            admitted_clusters;
  int unsigned            streaming;
  longint unsigned        start;
  longint unsigned        stop;
  longint unsigned        flits_start;
  longint unsigned        flits;
  int unsigned            idle;
  int unsigned            fill;
  logic            [31:0] status;
  phase             = "staging with every admitted cluster streaming";
  admitted_clusters = (Clusters < 8) ? Clusters : 8;
  setup_all(4);
  for (int unsigned c = 0; c < admitted_clusters; c++) begin
    jobs.push_back(new_job(c, 8, 59, 100));
    store_job(jobs[c]);
  end
  for (int unsigned c = 0; c < admitted_clusters; c++) publish(c);

  // Window: from the staging buffer filled until a cluster nears its last
  // packet. The buffer counts as filled once four slots of every cluster are
  // in use and the reads then outstanding (16 at most) have all landed.
  fill = (StagingSlots < 4 * admitted_clusters) ? StagingSlots : 4 * admitted_clusters;
  do begin
    reg_read(REG_PDMA_STATUS, status);
    if (cycle > 20_000)
      fail($sformatf("staging slots in use stay at %0d, below %0d", status[21:16], fill));
  end while (status[21:16] < fill);
  staging_filled = cycle + u_mem.read_latency + MaxReadsOutstanding * SlotBytes / 16;
  $display("pdma staging: %0d slots in use at cycle %0d, filled from cycle %0d", status[21:16],
           cycle, staging_filled);
  wait (cycle >= staging_filled);
  start       = cycle;
  flits_start = flits_streamed;
  idle        = 0;
  streaming   = admitted_clusters;
  while (streaming == admitted_clusters) begin
    @(posedge clk_i);
    if (!(flit_valid && flit_ready)) idle++;
    streaming = 0;
    for (int unsigned c = 0; c < admitted_clusters; c++) begin
      if (sched_state[c] == JOB_ADMITTED && sched_next[c] + 2 < jobs[c].packets()) streaming++;
    end
  end
  stop  = cycle;
  flits = flits_streamed - flits_start;
  for (int unsigned c = 0; c < admitted_clusters; c++) wait_ended(c, 1, phase);
  settle(phase);
  foreach (jobs[i]) expect_whole(jobs[i]);
  $display(
      "MEASURE next packet ready after a take = %0d of %0d takes once staging filled (target all), %0d takes before",
      ready_hits, ready_hits + ready_misses, fill_misses);
  $display(
      "MEASURE link idle cycles = %0d of %0d with %0d clusters streaming (target 0), %0d flits",
      idle, stop - start, admitted_clusters, flits);
  $display("MEASURE scan payload rate = %0.3f flits a cycle (target 8/9 = 0.889)",
           real'(flits) * 8.0 / 9.0 / real'(stop - start));
  if (ready_misses != 0) fail($sformatf("%0d takes left no packet ready", ready_misses));
  if (idle != 0)
    fail($sformatf("link idle for %0d cycles while %0d clusters stream", idle, admitted_clusters));
endtask

// Fence of a cluster whose packets are staged and not taken
task automatic test_fence();
  hw_ref_pdma_job fenced_job;
  hw_ref_pdma_job waiting;
  hw_ref_pdma_job after;
  hw_ref_pdma_job others[$];
  logic [31:0]    status;
  phase = "fence with slots staged";
  setup_all(8);
  fenced_job = new_job(0, 8, 40, 100, 1'b1, 1'b0, 30);
  waiting    = new_job(0, 4, 4, 100, 1'b1);
  store_job(fenced_job);
  store_job(waiting);
  publish(0);
  start_others(0, 20, others);
  wait (sched_next[0] >= 4);
  take_mask[0] = 1'b0;
  wait_cycles(400);
  reg_read(REG_PDMA_STATUS, status);
  $display("pdma fence: %0d staging slots in use at the fence", status[21:16]);
  if (status[21:16] < 2) fail("fewer than two staging slots in use with ring 0 held");
  fence_request[0] = 1'b1;
  wait_ended(0, 2, phase);
  finish_others(0, others);
  settle(phase);
  expect_end(fenced_job, STATUS_FENCED, JOB_CAUSE_NONE);
  expect_end(waiting, STATUS_FENCED, JOB_CAUSE_NONE);
  if (waiting.results != 0) fail("fenced ready job counted results");

  phase            = "after the fence";
  fence_request[0] = 1'b0;
  take_mask[0]     = 1'b1;
  after            = new_job(0, 3, 6, 100, 1'b1);
  run_job(after);
  wait_ended(0, 3, phase);
  settle(phase);
  expect_whole(after);
endtask

// Fabric reset in mid-burst, a register read in the first cycle after it,
// then the first transfer
task automatic test_fabric_reset();
  hw_ref_pdma_job jobs[$];
  phase = "traffic before the reset";
  for (int round = 0; round < 3; round++) begin
    jobs.delete();
    setup_all(4);
    for (int unsigned c = 0; c < Clusters; c++) begin
      jobs.push_back(new_job(c, pick(4, 12), pick(20, 40), 100, 1'b0, 1'b0, 40));
      store_job(jobs[c]);
    end
    for (int unsigned c = 0; c < Clusters; c++) publish(c);
    wait (u_mem.reads_outstanding >= 4 + round && packets_streamed > 3);
    wait_cycles(pick(0, 40));
    if (round == 2) wait (axi_rsp.r_valid || axi_req.w_valid);

    phase = $sformatf("fabric reset %0d", round);
    @(negedge clk_i);
    rst_ni = 1'b0;
    repeat (pick(1, 4)) @(negedge clk_i);
    clear_books();
    if (u_mem.reads_outstanding != 0) fail("memory kept reads over the reset");
    rst_ni   = 1'b1;
    call_now = 1'b1;
    reg_checked(1'b0, ring_reg(REG_RING_CTRL, round % Clusters), '0, HOST_APB);
    check_regs();
    wait_cycles(100);
    if (u_mem.first_transfer_after_reset_seen) fail("AXI transfer with every ring disabled");

    phase = $sformatf("jobs after reset %0d", round);
    jobs.delete();
    setup_all(4);
    for (int unsigned c = 0; c < Clusters; c++) begin
      jobs.push_back(new_job(c, pick(1, 6), pick(2, 6), 100));
      run_job(jobs[c]);
    end
    for (int unsigned c = 0; c < Clusters; c++) wait_ended(c, 1, phase);
    settle(phase);
    foreach (jobs[i]) expect_whole(jobs[i]);
    $display("pdma reset %0d: first AXI transfer %0d cycles after the release, set-up included",
             round, u_mem.first_transfer_after_reset_cycles);
    if (!u_mem.first_transfer_after_reset_seen) fail("no AXI transfer after the reset");
  end
endtask

// Register access rules of the DMA window
task automatic test_regs();
  hw_ref_pdma_job job;
  phase = "reset values";
  check_regs();

  phase = "read by both hosts, write by the owner only";
  reg_checked(1'b0, REG_LOG_SIZE, '0, HOST_JTAG);
  reg_checked(1'b1, REG_LOG_BASE, 32'h0040_0000, HOST_JTAG);
  reg_checked(1'b1, REG_LOG_BASE, 32'h0040_0000, HOST_APB);
  lock_owner = HOST_NONE;
  reg_checked(1'b1, REG_LOG_SIZE, 32'd9, HOST_APB);
  reg_checked(1'b1, ring_reg(REG_RING_SIZE, 0), 32'd9, HOST_JTAG);
  lock_owner = HOST_JTAG;
  reg_checked(1'b1, REG_LOG_SIZE, 32'd9, HOST_APB);
  reg_checked(1'b1, REG_LOG_SIZE, 32'd9, HOST_JTAG);
  reg_checked(1'b1, ring_reg(REG_RING_TAIL, 0), 32'd1, HOST_JTAG);
  lock_owner = HOST_APB;
  check_regs();

  phase = "ring size range";
  for (int unsigned c = 0; c < Clusters; c++) begin
    reg_write(ring_reg(REG_RING_SIZE, c), 0);
    reg_write(ring_reg(REG_RING_SIZE, c), 1);
    reg_write(ring_reg(REG_RING_SIZE, c), 257);
    reg_write(ring_reg(REG_RING_SIZE, c), 511);
    reg_write(ring_reg(REG_RING_SIZE, c), 256);
    reg_write(ring_reg(REG_RING_TAIL, c), 255);
    reg_write(ring_reg(REG_RING_SIZE, c), 2);
    reg_write(ring_reg(REG_RING_TAIL, c), 2);
    reg_write(ring_reg(REG_RING_TAIL, c), 1);
    reg_write(ring_reg(REG_RING_SIZE, c), 3 + c);
    reg_write(ring_reg(REG_RING_BASE, c), ring_base(c));
  end
  check_regs();

  phase = "enabled ring";
  reg_write(ring_reg(REG_RING_TAIL, 0), 0);
  reg_write(ring_reg(REG_RING_CTRL, 0), 32'h1);
  reg_write(ring_reg(REG_RING_BASE, 0), 32'h0020_0000);
  reg_write(ring_reg(REG_RING_SIZE, 0), 8);
  reg_write(ring_reg(REG_RING_TAIL, 0), 3);
  reg_write(ring_reg(REG_RING_TAIL, 0), 0);
  reg_write(ring_reg(REG_RING_CTRL, 0), 32'h3);
  reg_write(ring_reg(REG_RING_CTRL, 0), 32'h2);
  reg_write(ring_reg(REG_RING_CTRL, 0), 32'h3);
  reg_write(ring_reg(REG_RING_SIZE, 0), 8);
  check_regs();

  phase = "log registers";
  reg_write(REG_LOG_BASE, LogRegion);
  reg_write(REG_LOG_SIZE, 5);
  reg_write(REG_LOG_HEAD, 4);
  reg_write(REG_LOG_HEAD, 5);
  reg_write(REG_LOG_HEAD, 0);
  check_regs();

  phase = "read-only registers";
  reg_write(REG_PDMA_STATUS, '1);
  reg_write(REG_PDMA_COUNTS, '1);
  reg_write(REG_PDMA_JOBS, '1);
  reg_write(REG_LOG_TAIL, 32'h3);
  reg_write(REG_LOG_DROPPED, '1);
  check_regs();

  phase = "unmapped addresses";
  for (int a = 'h624; a < 'h700; a += 'h1C) begin
    reg_checked(1'b0, a, '0, HOST_APB);
    reg_checked(1'b1, a, '1, HOST_APB);
  end
  reg_checked(1'b0, 12'h601, '0, HOST_APB);
  reg_checked(1'b1, 12'h616, 32'h7, HOST_APB);
  reg_checked(1'b0, 12'h70E, '0, HOST_JTAG);
  if (Clusters < MaxClusters) begin
    reg_checked(1'b0, ring_reg(REG_RING_BASE, Clusters), '0, HOST_APB);
    reg_checked(1'b1, ring_reg(REG_RING_CTRL, Clusters), 32'h1, HOST_APB);
    reg_checked(1'b0, ring_reg(REG_RING_CTRL, MaxClusters - 1), '0, HOST_APB);
  end
  check_regs();

  phase = "counts cleared";
  setup_ring(0, 4);
  job = new_job(0, 2, 2, 10);
  job.spoil(PDMA_DESC_NO_COST);
  run_job(job);
  wait_ended(0, 1, phase);
  settle(phase);
  reg_write(REG_PDMA_CTRL, 32'h1);
  check_regs();
endtask

// ============================================================================
// Answer counts
// ============================================================================

// The counts of a job's SCAN_DATA packets add up to N when they are exact
function automatic void check_answer_sum(hw_ref_pdma_job job);
  int unsigned sum;
  if (job.chain_length() < 8) return;
  sum = 0;
  for (int unsigned packet = 1; packet < job.packets(); packet++) sum += spec_answers(job, packet);
  if (sum != job.patterns())
    fail($sformatf("%s: exact answer counts add up to %0d", job.describe(), sum));
endfunction

// Chain length and patterns of the first jobs of test_answers
localparam int unsigned AnswerJobs = 12;
localparam int unsigned AnswerLengths[AnswerJobs] = '{1, 7, 8, 9, 16, 2048, 12, 8, 10, 2, 15, 9};
localparam int unsigned AnswerPatterns[AnswerJobs] = '{3, 2, 5, 3, 4, 1, 4, 1, 7, 5, 3, 1};

// Chain lengths on both sides of the packet's 8 slices, short last packets,
// and the first job of a ring after a stop, a fence and a fabric reset. The
// monitor checks every take against spec_answers.
task automatic test_answers();
  int unsigned    written    [MaxClusters];
  int unsigned    short_last;
  int unsigned    cluster;
  hw_ref_pdma_job jobs       [          $];
  hw_ref_pdma_job first;
  hw_ref_pdma_job second;

  phase = "answer counts by chain length";
  setup_all(8);
  short_last = 0;
  foreach (written[c]) written[c] = 0;
  for (int unsigned i = 0; i < AnswerJobs; i++) begin
    cluster = i % Clusters;
    jobs.push_back(new_job(cluster, AnswerLengths[i], AnswerPatterns[i], 100, 1'b0, 1'b0, 30));
    written[cluster]++;
    short_last += (jobs[$].packet_slices(jobs[$].data_packets()) < 8);
    check_answer_sum(jobs[$]);
    store_job(jobs[$]);
  end
  for (int unsigned c = 0; c < Clusters; c++) publish(c);
  for (int unsigned c = 0; c < Clusters; c++) wait_ended(c, written[c], phase);
  settle(phase);
  foreach (jobs[i]) expect_whole(jobs[i]);
  if (short_last < 7) fail($sformatf("only %0d jobs end with a short packet", short_last));

  phase   = "answer counts after a stop";
  cluster = Clusters - 1;
  first   = new_job(cluster, 9, 30, 60);
  second  = new_job(cluster, 11, 6, 60);
  u_mem.add_error(first.block_addr(6) + 16, first.block_addr(6) + 16, 2'd2, 1'b0);
  store_job(first);
  store_job(second);
  publish(cluster);
  written[cluster] += 2;
  wait_ended(cluster, written[cluster] - 1, phase);
  settle(phase);
  expect_end(first, STATUS_ERROR, JOB_CAUSE_AXI_DATA);
  u_mem.clear_errors();
  restart_ring(cluster);
  wait_ended(cluster, written[cluster], phase);
  settle(phase);
  expect_whole(second);

  phase = "answer counts after a fence";
  first = new_job(0, 10, 40, 100);
  run_job(first);
  written[0]++;
  wait (sched_job[0] == first && sched_next[0] >= 6);
  take_mask[0] = 1'b0;
  wait_cycles(100);
  fence_request[0] = 1'b1;
  wait_ended(0, written[0], phase);
  settle(phase);
  expect_end(first, STATUS_FENCED, JOB_CAUSE_NONE);
  fence_request[0] = 1'b0;
  take_mask[0]     = 1'b1;
  second           = new_job(0, 13, 5, 100);
  run_job(second);
  written[0]++;
  wait_ended(0, written[0], phase);
  settle(phase);
  expect_whole(second);

  phase = "answer counts after a fabric reset";
  jobs.delete();
  for (int unsigned c = 0; c < Clusters; c++) begin
    jobs.push_back(new_job(c, pick(8, 40), pick(20, 40), 100));
    run_job(jobs[c]);
  end
  wait (sched_job[0] == jobs[0] && sched_next[0] >= 5);
  wait_cycles(pick(0, 20));
  fabric_reset(2);
  setup_all(8);
  jobs.delete();
  for (int unsigned c = 0; c < Clusters; c++) begin
    jobs.push_back(new_job(c, pick(8, 24), pick(2, 6), 100));
    run_job(jobs[c]);
  end
  for (int unsigned c = 0; c < Clusters; c++) wait_ended(c, 1, phase);
  settle(phase);
  foreach (jobs[i]) expect_whole(jobs[i]);
endtask

// ============================================================================
// Random test
// ============================================================================

// Random jobs on every ring with back-pressure everywhere; stopped rings are restarted
task automatic test_random();
  int unsigned    per_ring;
  int unsigned    written  [MaxClusters];
  int unsigned    total;
  hw_ref_pdma_job job;
  bit             busy;
  phase    = "random jobs";
  per_ring = (Clusters > 4) ? 4 : 8;
  setup_log(24);
  for (int unsigned c = 0; c < Clusters; c++) begin
    setup_ring(c, pick(2, 8));
    written[c] = 0;
  end
  u_mem.set_ready_chance(70);
  flit_ready_percent = 80;
  answer_delay_min   = 0;
  answer_delay_max   = 40;
  set_budget(2500);
  do begin
    busy = 1'b0;
    for (int unsigned c = 0; c < Clusters; c++) begin
      if (written[c] < per_ring) begin
        busy = 1'b1;
        if (ring_space(c) != 0 && pick(0, 3) == 0) begin
          job = new_job(c, pick(1, 20), pick(1, 16), pick(1, 1200), pick(0, 1), pick(0, 9) == 0,
                        pick(0, 50));
          if (pick(0, 19) == 0) job.spoil(pdma_desc_kind_e'(pick(1, PdmaDescKinds - 1)));
          if (pick(0, 19) == 0) job.deliver = pick(0, job.patterns() - 1);
          run_job(job);
          written[c]++;
        end
      end
      if (model.rings[c].stopped) begin
        busy = 1'b1;
        restart_ring(c);
      end
      if (status_next[c] < ring_jobs[c].size()) busy = 1'b1;
    end
    wait_cycles(20);
  end while (busy);
  settle(phase);
  total = 0;
  for (int unsigned c = 0; c < Clusters; c++) total += status_next[c];
  $display("pdma random: %0d jobs ended", total);
endtask
