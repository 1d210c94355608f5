// ============================================================================
// tb_share_fence.svh  Directed fencing cases
// ============================================================================

// ============================================================================
// Shared steps
// ============================================================================

// Pattern block, log ring and the fence interrupt
task automatic fence_setup();
  check(Clusters == MaxClusters, "the fencing tests need the large build");
  claim(HOST_APB);
  patterns_init();
  log_init();
  host_write(HOST_APB, REG_IRQ_ENABLE, 32'(1 << IRQ_FENCE), "IRQ_ENABLE");
endtask

task automatic wait_data_packets(input int unsigned cluster, input int unsigned count);
  longint unsigned start;
  start = cycle;
  while (u_link.data_packets[cluster] < count && cycle - start < 100_000) @(posedge clk);
  check(u_link.data_packets[cluster] >= count,
        $sformatf("cluster %0d: %0d SCAN_DATA packets, expected %0d", cluster,
                  u_link.data_packets[cluster], count));
endtask

task automatic set_progress_timeout(input int unsigned cycles);
  logic [31:0] value;
  host_write(HOST_APB, REG_PROGRESS_TIMEOUT, cycles, "PROGRESS_TIMEOUT");
  host_read(HOST_APB, REG_PROGRESS_TIMEOUT, value, "PROGRESS_TIMEOUT");
  check(value == cycles, $sformatf("PROGRESS_TIMEOUT reads %0d after writing %0d", value,
                                   cycles));
endtask

// Fence time from a cycle to the interrupt, checked against the requirement
task automatic measure_fence(input int unsigned cluster, input int unsigned rises,
                             input longint unsigned from, input string what);
  bit seen;
  wait_fence_irq(rises, 40_000, seen);
  check(seen, $sformatf("cluster %0d not fenced 40,000 cycles after %s", cluster, what));
  if (!seen) return;
  $display("MEASURE fence time cluster %0d = %0d cycles target %0d (%s to interrupt bit 1), drain started after %0d",
           cluster, irq_rise - from, FenceLimit, what, fence_rise[cluster] - from);
  check(irq_rise - from <= FenceLimit, $sformatf("cluster %0d fenced %0d cycles after %s",
                                                 cluster, irq_rise - from, what));
endtask

// A cluster register read through the completion queue, value unchecked
task automatic read_cluster_reg(input int unsigned cluster, input logic [RegAddrWidth-1:0] addr,
                                output logic [31:0] value);
  hw_path_packet packets[$];
  int            index;
  packets.push_back(path.reg_rd(cluster, addr, new_tag(cluster), '0, '0));
  run_packets(HOST_APB, packets);
  index = history_index(cluster, packets[0].tag, MSG_RD_DATA);
  value = (index >= 0) ? cq_history[index].fields : '0;
  check(index >= 0, $sformatf("cluster %0d register %03h not read", cluster, addr));
endtask

// ============================================================================
// Job timer
// ============================================================================

task automatic test_fence_job_timer();
  localparam int unsigned Cluster = 6;
  localparam int unsigned Timeout = 20_000;
  share_job_t      job;
  cl_ctrl_read_t   ctrl;
  logic [31:0]     value;
  longint unsigned start;
  longint unsigned setup_at;
  longint unsigned delay;
  int unsigned     rises;
  bit              seen;
  bit              ended;

  fence_setup();
  host_write(HOST_APB, REG_JOB_TIMEOUT, Timeout, "JOB_TIMEOUT");
  host_read(HOST_APB, REG_JOB_TIMEOUT, value, "JOB_TIMEOUT");
  check(value == Timeout, $sformatf("JOB_TIMEOUT reads %0d", value));

  // A job far longer than the timeout
  job   = make_job(Cluster, SharePatterns);
  rises = irq_rises;
  start_job(job);
  start = cycle;
  while (u_link.setups[Cluster] == 0 && cycle - start < 20_000) @(posedge clk);
  setup_at = u_link.last_setup[Cluster];
  wait_fence_irq(rises, Timeout + 20_000, seen);
  check(seen, "no fence after the job timeout");
  delay = fence_rise[Cluster] - setup_at;
  $display("MEASURE job timer fence cluster %0d = %0d cycles from SCAN_SETUP to drain, JOB_TIMEOUT %0d, fenced after %0d",
           Cluster, delay, Timeout, irq_rise - setup_at);
  check(delay + 32 >= Timeout && delay <= Timeout + 8,
        $sformatf("drain started %0d cycles after the SCAN_SETUP, JOB_TIMEOUT %0d", delay,
                  Timeout));
  check_fenced(Cluster, CauseJobTimer, '0, "job timer");
  check_credits_home(Cluster, 1'b1, "job timer");

  wait_job_end(job, 20_000, ended);
  if (ended) check_job_end(job, STATUS_FENCED, "job timer");
  read_cl_ctrl(Cluster, ctrl);
  check(ctrl.job_state == JOB_NONE, $sformatf("CL_CTRL %08h: job state %0d after the end",
                                              ctrl, ctrl.job_state));
  clear_fence_irq();

  // Released, the cluster runs a job to its end
  host_write(HOST_APB, REG_JOB_TIMEOUT, 32'h0, "JOB_TIMEOUT");
  release_fence(Cluster, "job timer");
  run_job_ok(Cluster, 2, "after the job timer release");
  check(fence_rises[Cluster] == 1, $sformatf("cluster %0d fenced %0d times", Cluster,
                                             fence_rises[Cluster]));
  release_lock(HOST_APB);
endtask

// ============================================================================
// Hung scan host whose registers are polled
// ============================================================================

localparam logic [TagWidth-1:0] PollTag = 8'hA0;

typedef struct {
  logic [TagWidth-1:0] tag;
  longint unsigned     commit_at;
  int unsigned         answers;
  bit                  fenced;
  bit                  good;
} poll_t;

poll_t polls[$];

// REG_RD of NI_ID staged and committed by hand, outside the path model
task automatic commit_poll(input int unsigned cluster);
  reg_cmd_fields_t fields;
  logic [63:0]     head;
  logic [31:0]     value;
  inj_commit_t     commit;
  poll_t           poll;
  longint unsigned start;
  start = cycle;
  do begin
    host_read(HOST_APB, REG_INJ_STATUS, value, "INJ_STATUS");
  end while (value[0] && cycle - start < 20_000);
  check(!value[0], "poll still pending after 20,000 cycles");
  fields      = '0;
  fields.addr = cluster_reg(UNIT_REGS, CREG_NI_ID);
  poll.tag    = PollTag + TagWidth'(polls.size());
  head        = path.head_word(cluster, MSG_REG_RD, 1, poll.tag, fields);
  commit        = '0;
  commit.length = 4'd1;
  commit.vnet   = VNET_CTRL;
  host_write(HOST_APB, REG_INJ_DATA, head[31:0], "INJ_DATA[0]");
  host_write(HOST_APB, REG_INJ_DATA + 4, head[63:32], "INJ_DATA[1]");
  host_write(HOST_APB, REG_INJ_COMMIT, 32'(commit), "INJ_COMMIT");
  poll.commit_at = cycle;
  poll.answers   = 0;
  poll.fenced    = 1'b0;
  poll.good      = 1'b0;
  polls.push_back(poll);
endtask

// Answers in the completion queue: RD_DATA before the fence, COMPL FENCED after
task automatic read_polls(input int unsigned cluster);
  logic [31:0]   count;
  logic [31:0]   info;
  logic [31:0]   fields;
  cq_info_t      decoded;
  compl_fields_t compl;
  int            found;
  logic [31:0]   id_value;
  id_value = ni_id_value(cluster);
  host_read(HOST_APB, REG_CQ_STATUS, count, "CQ_STATUS");
  for (int i = 0; i < int'(count[5:0]); i++) begin
    host_read(HOST_APB, REG_CQ_INFO, info, "CQ_INFO");
    host_read(HOST_APB, REG_CQ_FIELDS, fields, "CQ_FIELDS");
    host_write(HOST_APB, REG_CQ_POP, 32'h0, "CQ_POP");
    decoded = info;
    compl   = fields;
    found   = -1;
    foreach (polls[k]) if (polls[k].tag == decoded.tag) found = k;
    if (found < 0 || decoded.cluster != ClusterWidth'(cluster)) begin
      fail($sformatf("unexpected completion entry: info %08h fields %08h", info, fields));
      continue;
    end
    polls[found].answers++;
    if (decoded.mtype == MSG_RD_DATA && fields[11:0] == id_value[11:0]) begin
      polls[found].good = 1'b1;
    end else if (decoded.mtype == MSG_COMPL && compl.unit == UNIT_REGS &&
                 compl.status == STATUS_FENCED) begin
      polls[found].fenced = 1'b1;
    end else begin
      fail($sformatf("poll %0d answered info %08h fields %08h", found, info, fields));
    end
  end
endtask

task automatic test_fence_hung_polled();
  localparam int unsigned Cluster = 9;
  localparam int unsigned Period  = 500;
  share_job_t      job;
  longint unsigned stop_at;
  longint unsigned next_poll;
  longint unsigned start;
  int unsigned     rises;
  int unsigned     during;
  int unsigned     good;
  int unsigned     fenced;
  bit              seen;
  bit              ended;
  bit              late_good;

  fence_setup();
  job = make_job(Cluster, SharePatterns);
  start_job(job);
  wait_data_packets(Cluster, 100);

  // Polls every 500 cycles from well before the stall to after the fence
  rises     = irq_rises;
  next_poll = cycle;
  stop_at   = 0;
  start     = cycle;
  while (cycle - start < 30_000) begin
    if (cycle >= next_poll) begin
      commit_poll(Cluster);
      next_poll += Period;

      // The stall starts just after a poll, so two polls fall inside the
      // progress timeout
      if (stop_at == 0 && cycle - start >= 3 * Period) begin
        cluster_op(Cluster, CL_OP_SCAN_HOLD, 1);
        cluster_settle();
        stop_at   = u_harness.hold_cycle[Cluster];
        next_poll = stop_at;
        note($sformatf("cluster %0d chains hold ready low from cycle %0d", Cluster, stop_at));
      end
    end
    read_polls(Cluster);
    if (irq_rises != rises && cycle > irq_rise + 3 * Period) break;
    repeat (20) @(posedge clk);
  end
  seen = (irq_rises != rises);
  check(seen, "hung cluster not fenced while polled");
  if (seen) begin
    $display("MEASURE fence time cluster %0d = %0d cycles target %0d (stall to interrupt bit 1, polled every %0d cycles), drain started after %0d",
             Cluster, irq_rise - stop_at, FenceLimit, Period, fence_rise[Cluster] - stop_at);
    check(irq_rise - stop_at <= FenceLimit,
          $sformatf("hung cluster fenced %0d cycles after its stall", irq_rise - stop_at));
  end

  // Every poll answered once, the reads during the stall with data
  start = cycle;
  while (cycle - start < 5_000) begin
    read_polls(Cluster);
    repeat (50) @(posedge clk);
  end
  during    = 0;
  good      = 0;
  fenced    = 0;
  late_good = 1'b0;
  foreach (polls[k]) begin
    check(polls[k].answers == 1, $sformatf("poll %0d answered %0d times", k, polls[k].answers));
    if (polls[k].good) good++;
    if (polls[k].fenced) fenced++;
    if (polls[k].good && polls[k].commit_at > stop_at && polls[k].commit_at < fence_rise[Cluster]) begin
      during++;
    end
    if (k > 0 && polls[k].good && polls[k-1].fenced) late_good = 1'b1;
  end
  note($sformatf("%0d polls: %0d read the register, %0d during the stall, %0d answered FENCED",
                 polls.size(), good, during, fenced));
  check(during >= 2 && fenced >= 2 && !late_good,
        $sformatf("polls: %0d answered during the stall, %0d FENCED, data after FENCED %0b",
                  during, fenced, late_good));
  check_fenced(Cluster, CauseProgress, 4'(1 << UNIT_SCAN), "hung and polled");
  check_credits_home(Cluster, 1'b1, "hung and polled");
  wait_job_end(job, 20_000, ended);
  if (ended) check_job_end(job, STATUS_FENCED, "hung and polled");
  clear_fence_irq();
  release_lock(HOST_APB);
endtask

// ============================================================================
// Pattern data held back by slow reads
// ============================================================================

// The scan host must wait longer than the timeout with its credits home,
// between two SCAN_DATA packets or, with a shorter latency, before the first
task automatic test_fence_slow_axi(input int unsigned latency, input bit between_packets);
  localparam int unsigned Cluster = 2;
  share_job_t      job;
  logic [31:0]     value;
  longint unsigned first_wait;
  bit              ended;

  fence_setup();
  set_progress_timeout(MinProgressTimeout);
  mem_latency(latency);
  job = make_job(Cluster, 2);
  start_job(job);
  wait_job_end(job, 300_000, ended);
  if (ended) check_job_end(job, STATUS_OK, "slow reads");

  // The wait from the SCAN_SETUP to the first SCAN_DATA, and the longest
  // between two SCAN_DATA packets. Every SCAN credit is home while the scan
  // host waits, so its timer does not run.
  first_wait = u_link.first_data[Cluster] - u_link.last_setup[Cluster];
  $display("MEASURE longest wait for pattern data cluster %0d = %0d cycles between SCAN_DATA packets, %0d from the SCAN_SETUP to the first, PROGRESS_TIMEOUT %0d, read latency %0d",
           Cluster, u_link.max_data_gap[Cluster], first_wait, MinProgressTimeout, latency);
  if (between_packets) begin
    check(u_link.max_data_gap[Cluster] > MinProgressTimeout,
          $sformatf("longest wait for data %0d cycles, not past the timeout",
                    u_link.max_data_gap[Cluster]));
  end else begin
    check(first_wait > MinProgressTimeout,
          $sformatf("wait for the first data %0d cycles, not past the timeout", first_wait));
  end
  check(fence_rises[Cluster] == 0, $sformatf("cluster %0d fenced while it waited for data",
                                             Cluster));
  host_read(HOST_APB, REG_FENCE_STATUS, value, "FENCE_STATUS");
  check(value == 0, $sformatf("FENCE_STATUS %08h", value));
  host_read(HOST_APB, REG_IRQ_STATUS, value, "IRQ_STATUS");
  check(value[IRQ_FENCE] == 1'b0, $sformatf("fence interrupt set, IRQ_STATUS %08h", value));
  release_lock(HOST_APB);
endtask

// ============================================================================
// Long healthy MBIST run, and a stalled scan on another cluster
// ============================================================================

task automatic test_fence_mbist_long();
  localparam int unsigned MbistCluster = 1;
  localparam int unsigned ScanCluster  = 4;
  march_program_t none;
  march_result_t  long_result;
  march_result_t  short_result;
  hw_path_packet  long_run;
  hw_path_packet  short_run;
  hw_path_packet  packets[$];
  share_job_t     job;
  int unsigned    starts;
  int unsigned    rises;
  bit             ended;

  foreach (none[i]) none[i] = '0;
  fence_setup();
  set_progress_timeout(MinProgressTimeout);

  // March C- over 1,024 rows of 8 words, and a run queued behind it
  mbist_packet(MbistCluster, 1, 10, 3, MARCH_C_MINUS, 1, none, long_run, long_result);
  mbist_packet(MbistCluster, 0, 4, 1, MARCH_CHECKER, 1, none, short_run, short_result);
  cluster_settle();
  starts = run_starts[MbistCluster].size();
  inject(HOST_APB, long_run);
  inject(HOST_APB, short_run);

  // Meanwhile a scan job whose chains never become ready
  job   = make_job(ScanCluster, 2);
  rises = irq_rises;
  start_job(job, 1'b1);
  wait_data_packets(ScanCluster, 1);
  measure_fence(ScanCluster, rises, u_link.first_data[ScanCluster], "first SCAN_DATA of a stalled job");
  check_fenced(ScanCluster, CauseProgress, 4'(1 << UNIT_SCAN), "stalled scan");
  check_credits_home(ScanCluster, 1'b1, "stalled scan");
  wait_job_end(job, 20_000, ended);
  if (ended) check_job_end(job, STATUS_FENCED, "stalled scan");
  clear_fence_irq();

  // Both MBIST runs answered, the first far past the timeout and unfenced
  finish_all(HOST_APB, 300_000);
  check(fence_rises[MbistCluster] == 0, "cluster of the long MBIST run was fenced");
  check(run_starts[MbistCluster].size() == starts + 2 && run_ends[MbistCluster].size() == starts + 2,
        $sformatf("%0d MBIST runs started, %0d ended, expected two",
                  run_starts[MbistCluster].size() - starts, run_ends[MbistCluster].size() - starts));
  if (run_ends[MbistCluster].size() == starts + 2) begin
    $display("MEASURE long MBIST run = %0d cycles, PROGRESS_TIMEOUT %0d, not fenced",
             run_ends[MbistCluster][starts] - run_starts[MbistCluster][starts], MinProgressTimeout);
    check(run_ends[MbistCluster][starts] - run_starts[MbistCluster][starts] > 50 * MinProgressTimeout,
          "first MBIST run not longer than fifty progress timeouts");
    check(run_starts[MbistCluster][starts+1] >= run_ends[MbistCluster][starts],
          "queued MBIST run started before the long one ended");
  end
  mbist_register_reads(MbistCluster, short_result, 1, packets);
  run_packets(HOST_APB, packets);
  release_lock(HOST_APB);
endtask

// ============================================================================
// Release before and after power returns
// ============================================================================

task automatic test_fence_release();
  localparam int unsigned Cluster = 7;
  share_job_t      job;
  cl_ctrl_read_t   ctrl;
  logic [31:0]     value;
  longint unsigned off_at;
  longint unsigned up_at;
  longint unsigned start;
  int unsigned     rises;
  bit              ended;

  fence_setup();
  job = make_job(Cluster, SharePatterns);
  start_job(job);
  wait_data_packets(Cluster, 50);

  // A release of an ACTIVE cluster, and both bits at once, are refused
  host_write_refused(HOST_APB, cl_reg(REG_CL_CTRL, Cluster), 32'h1, "release while ACTIVE");
  host_write_refused(HOST_APB, cl_reg(REG_CL_CTRL, Cluster), 32'h3, "release and fence");
  read_cl_ctrl(Cluster, ctrl);
  check(ctrl.state == FENCE_ACTIVE && ctrl.causes == '0 && !ctrl.pending,
        $sformatf("CL_CTRL %08h after the refused writes", ctrl));

  // Power falls in mid-job
  rises = irq_rises;
  @(posedge clk);
  power_off(Cluster);
  off_at = cycle;
  measure_fence(Cluster, rises, off_at, "power off");
  check_fenced(Cluster, CausePower, '0, "power off");
  check_credits_home(Cluster, 1'b0, "power off");
  wait_job_end(job, 20_000, ended);
  if (ended) check_job_end(job, STATUS_FENCED, "power off");
  clear_fence_irq();

  // A fence bit to a FENCED cluster changes nothing
  host_write(HOST_APB, cl_reg(REG_CL_CTRL, Cluster), 32'h2, "fence while FENCED");
  read_cl_ctrl(Cluster, ctrl);
  check(ctrl.state == FENCE_FENCED && ctrl.causes == 4'(1 << CausePower) && !ctrl.pending,
        $sformatf("CL_CTRL %08h after a fence bit to a FENCED cluster", ctrl));

  // A release before power returns is held
  host_write(HOST_APB, cl_reg(REG_CL_CTRL, Cluster), 32'h1, "release while off");
  repeat (2_000) @(posedge clk);
  read_cl_ctrl(Cluster, ctrl);
  check(ctrl.state == FENCE_FENCED && ctrl.pending && fence[Cluster] === 1'b1,
        $sformatf("CL_CTRL %08h with power off and a release written, expected FENCED and pending",
                  ctrl));

  // Power returns: the repair chain reloads, then the cluster is ACTIVE
  power_up(Cluster);
  up_at = cycle;
  start = cycle;
  while (fence[Cluster] === 1'b1 && cycle - start < 40_000) @(posedge clk);
  check(fence[Cluster] !== 1'b1, "fence held 40,000 cycles after power returned");
  repeat (2) @(posedge clk);
  $display("MEASURE release after power good cluster %0d = %0d cycles, chain loaded after %0d, repair chain %0d bits",
           Cluster, fence_fall[Cluster] - up_at, loaded_rise[Cluster] - up_at,
           Srams * RepairWordWidth);
  check(loaded_rise[Cluster] > up_at && fence_fall[Cluster] >= loaded_rise[Cluster] &&
        fence_fall[Cluster] - up_at >= Srams * RepairWordWidth,
        $sformatf("fence fell %0d cycles after power good, chain loaded after %0d",
                  fence_fall[Cluster] - up_at, loaded_rise[Cluster] - up_at));
  read_cl_ctrl(Cluster, ctrl);
  check(ctrl.state == FENCE_ACTIVE && ctrl.causes == '0 && ctrl.units == '0 && !ctrl.pending,
        $sformatf("CL_CTRL %08h after the release took effect", ctrl));
  host_read(HOST_APB, cl_reg(REG_CL_STATUS, Cluster), value, "CL_STATUS");
  check(value[0] && !value[1] && value[12] && value[4:2] == 3'(CtrlQueuePackets) &&
        value[7:5] == 3'(ScanQueuePackets), $sformatf("CL_STATUS %08h after the release", value));

  // A host fence of an idle cluster, and its release
  rises = irq_rises;
  off_at = cycle;
  host_write(HOST_APB, cl_reg(REG_CL_CTRL, Cluster), 32'h2, "host fence");
  measure_fence(Cluster, rises, off_at, "host fence");
  check_fenced(Cluster, CauseHost, '0, "host fence");
  clear_fence_irq();
  release_fence(Cluster, "host fence");

  run_job_ok(Cluster, 2, "after the release");
  release_lock(HOST_APB);
endtask

// ============================================================================
// Power off while body flits hold a VC
// ============================================================================

localparam int unsigned VcOthers[3] = '{0, 5, 10};

task automatic test_fence_power_vc();
  localparam int unsigned Victim = 15;
  share_job_t      victim_job;
  share_job_t      other_jobs[3];
  link_counts_t    at_fence;
  longint unsigned head_at;
  longint unsigned off_at;
  int unsigned     count;
  int unsigned     rises;
  bit              ended;

  fence_setup();
  victim_job = make_job(Victim, SharePatterns);
  start_job(victim_job);
  for (int k = 0; k < 3; k++) begin
    other_jobs[k] = make_job(VcOthers[k], 8);
    start_job(other_jobs[k]);
  end
  wait_data_packets(Victim, 40);

  // Power falls in the cycle after a SCAN_DATA head left for the far corner
  count = u_link.data_packets[Victim];
  while (u_link.data_packets[Victim] == count) @(posedge clk);
  head_at = u_link.last_head[Victim];
  rises   = irq_rises;
  power_off(Victim);
  off_at = cycle;
  note($sformatf("SCAN_DATA head to cluster %0d at cycle %0d, power off at %0d", Victim, head_at,
                 off_at));
  measure_fence(Victim, rises, off_at, "power off behind a head");
  check_fenced(Victim, CausePower, '0, "power off behind a head");
  check_credits_home(Victim, 1'b0, "power off behind a head");
  // A packet chosen before the drain started is still sent whole, so only
  // the FENCED state guarantees that no packet is on its way
  note($sformatf("last head to cluster %0d at cycle %0d, drain from %0d, FENCED at %0d", Victim,
                 u_link.last_head[Victim], fence_rise[Victim], irq_rise));
  head_at = u_link.last_head[Victim];
  check(head_at <= irq_rise, $sformatf("a packet head went to cluster %0d at cycle %0d, after it was FENCED at %0d",
                                        Victim, head_at, irq_rise));

  // The mesh drains and the others go on
  @(negedge clk);
  at_fence = u_link.flits;
  repeat (5_000) @(posedge clk);
  for (int k = 0; k < 3; k++) begin
    check(u_link.flits[VcOthers[k]] > at_fence[VcOthers[k]],
          $sformatf("cluster %0d had no flit in 5,000 cycles after the fence", VcOthers[k]));
  end
  wait_job_end(victim_job, 20_000, ended);
  if (ended) check_job_end(victim_job, STATUS_FENCED, "power off behind a head");
  for (int k = 0; k < 3; k++) begin
    wait_job_end(other_jobs[k], 200_000, ended);
    if (ended) check_job_end(other_jobs[k], STATUS_OK, "beside the powered-off cluster");
  end
  clear_fence_irq();

  // Power back, released, and a job through the same routers
  check(u_link.last_head[Victim] == head_at,
        $sformatf("a packet head went to FENCED cluster %0d at cycle %0d", Victim,
                  u_link.last_head[Victim]));
  power_up(Victim);
  release_fence(Victim, "after power returned");
  run_job_ok(Victim, 2, "after power returned");
  release_lock(HOST_APB);
endtask

// ============================================================================
// Fence while a spare request is outstanding
// ============================================================================

task automatic test_fence_lrc();
  localparam int unsigned Cluster = 15;
  localparam int unsigned Sram    = 1;
  localparam int unsigned Row     = 9;
  // Routers from the allocator's port to the cluster, at 2 cycles each at best
  localparam int unsigned Routers = 7;
  march_program_t  none;
  march_result_t   result;
  hw_path_packet   run;
  hw_path_packet   packets[$];
  logic [31:0]     value;
  lrc_status_t     status;
  repair_t         entry;
  repair_word_t    want;
  hw_ref_march     model;
  longint unsigned start;
  int unsigned     rises;
  bit              seen;

  foreach (none[i]) none[i] = '0;
  check(Clusters == MaxClusters, "the fencing tests need the large build");
  claim(HOST_APB);
  host_write(HOST_APB, REG_IRQ_ENABLE, 32'(1 << IRQ_FENCE), "IRQ_ENABLE");

  // Boot from blank fuses, every cache empty, then a quota for each cluster
  start = cycle;
  do begin
    host_read(HOST_APB, REG_ALLOC_STATUS, value, "ALLOC_STATUS");
    if (!value[0]) repeat (100) @(posedge clk);
  end while (!value[0] && cycle - start < 100_000);
  check(value[0], $sformatf("allocator boot not done, ALLOC_STATUS %08h", value));
  start = cycle;
  do begin
    read_cluster_reg(Cluster, cluster_reg(UNIT_LRC, CREG_LRC_STATUS), value);
    status = lrc_status_t'(value);
  end while (!(status.boot_done && status.chain_loaded) && cycle - start < 50_000);
  check(status.boot_done && status.chain_loaded && status.entries == 0,
        $sformatf("cluster %0d cache after boot: LRC_STATUS %08h", Cluster, value));
  for (int c = 0; c < Clusters; c++) begin
    host_write(HOST_APB, REG_ALLOC_SETTING + 12'(4 * c), 32'h4, $sformatf("ALLOC_SETTING[%0d]", c));
  end
  host_write(HOST_APB, REG_ALLOC_CTRL, 32'h1, "ALLOC_CTRL commit");
  start = cycle;
  do begin
    host_read(HOST_APB, REG_ALLOC_STATUS, value, "ALLOC_STATUS");
  end while (value[6] && cycle - start < 10_000);
  check(value[1] == 1'b0 && value[6] == 1'b0, $sformatf("settings commit: ALLOC_STATUS %08h", value));

  // Three failing bits in one word take spare row 0
  for (int b = 0; b < 3; b++) begin
    plant_defect(Cluster, Sram, make_cell_defect(DEFECT_SA1, Row, 2, 3 + b));
  end
  mbist_packet(Cluster, Sram, 5, 2, MARCH_C_MINUS, 1, none, run, result);
  cluster_settle();
  check(result.status == STATUS_FAIL, "the March model passes the planted row");
  packets.push_back(run);
  rises = irq_rises;

  // The host fences the cluster as soon as its request leaves the tile
  fork
    run_packets(HOST_APB, packets);
    begin
      start = cycle;
      while (req_left[Cluster] == 0 && cycle - start < 200_000) @(posedge clk);
      check(req_left[Cluster] == 1, $sformatf("%0d spare requests from cluster %0d",
                                             req_left[Cluster], Cluster));
      host_write(HOST_APB, cl_reg(REG_CL_CTRL, Cluster), 32'h2, "fence with a request out");
    end
  join
  note($sformatf("request left the tile at cycle %0d, reached the allocator at %0d, fence from cycle %0d",
                 req_left_cycle[Cluster], req_head_cycle[Cluster], fence_rise[Cluster]));
  wait_fence_irq(rises, 20_000, seen);
  check(seen, "no fence interrupt after the host fence");
  check(grant_heads[Cluster] == 1 && req_heads[Cluster] == 1,
        $sformatf("%0d requests from cluster %0d at the allocator, %0d grants", req_heads[Cluster],
                  Cluster, grant_heads[Cluster]));
  $display("MEASURE grant left the allocator %0d cycles after the fence rose, cluster %0d %0d routers away",
           longint'(grant_head_cycle[Cluster]) - longint'(fence_rise[Cluster]), Cluster, Routers);
  check(fence_rises[Cluster] == 1 && fence_rise[Cluster] < grant_head_cycle[Cluster] + 2 * Routers,
        $sformatf("fence rose at cycle %0d, grant left the allocator at %0d: not fenced on arrival",
                  fence_rise[Cluster], grant_head_cycle[Cluster]));
  check_fenced(Cluster, CauseHost, '0, "request outstanding");
  clear_fence_irq();

  // The grant reaches the wrapper through the chain while the cluster is fenced
  want         = '0;
  want.row0_en = 1'b1;
  want.row0    = RowWidth'(Row);
  start = cycle;
  while (u_harness.repair_words[Cluster][Sram] != want && cycle - start < 20_000) @(posedge clk);
  check(u_harness.repair_words[Cluster][Sram] == want,
        $sformatf("SRAM %0d repair word %010h while fenced, expected %010h", Sram,
                  u_harness.repair_words[Cluster][Sram], want));
  check(fence[Cluster] === 1'b1, "fence fell before the release");

  // Released: one soft entry, owned once by the allocator
  release_fence(Cluster, "request outstanding");
  read_cluster_reg(Cluster, cluster_reg(UNIT_LRC, CREG_LRC_STATUS), value);
  status = lrc_status_t'(value);
  check(status.boot_done && status.chain_loaded && !status.outstanding && !status.busy &&
        status.entries == 1 && !status.protocol_error && !status.retry_limit_hit &&
        !status.no_entry, $sformatf("LRC_STATUS %08h after the fenced grant", value));
  read_cluster_reg(Cluster, cluster_reg(UNIT_LRC, CREG_LRC_ENTRY), value);
  entry = repair_t'(value[RepairWidth-1:0]);
  check(value[20:18] == ENTRY_GRANTED && entry.sram == SramWidth'(Sram) && entry.kind == REPAIR_ROW &&
        entry.spare == 1'b0 && entry.address == RowWidth'(Row) && value[31:20] == '0,
        $sformatf("LRC_ENTRY[0] %08h, expected soft row spare 0 at row %0d", value, Row));
  read_cluster_reg(Cluster, cluster_reg(UNIT_LRC, CREG_LRC_ENTRY + 8'h4), value);
  check(value == '0, $sformatf("LRC_ENTRY[1] %08h, expected free", value));
  host_read(HOST_APB, REG_ALLOC_ACTIVE + 12'(4 * Cluster), value, "ALLOC_ACTIVE");
  check(value[20:16] == 5'd1, $sformatf("ALLOC_ACTIVE[%0d] %08h, expected one record owned",
                                        Cluster, value));

  // The repaired SRAM passes
  model = march_model(Cluster, Sram);
  model.set_repair(want);
  packets.delete();
  mbist_packet(Cluster, Sram, 5, 2, MARCH_C_MINUS, 1, none, run, result);
  cluster_settle();
  check(result.status == STATUS_OK, "the March model fails the repaired row");
  packets.push_back(run);
  run_packets(HOST_APB, packets);
  release_lock(HOST_APB);
endtask
