// ============================================================================
// tb_job_answers.svh  Exact answer counts of job packets
// ============================================================================

// ============================================================================
// Packets taken and results sent
// ============================================================================

// Offer of every packet taken, per cluster in take order
pdma_pkt_t   taken_info[MaxClusters][$];
int unsigned taken_unoffered;

// SCAN_RESULT heads arriving at the controller, per cluster
typedef struct {
  logic [TagWidth-1:0] tag;
  scan_result_fields_t fields;
} seen_result_t;

seen_result_t seen_results[MaxClusters][$];
bit           answers_watch = 1'b0;

// SCAN packets sent to each cluster and SCAN credits back from it, by
// CREDIT message and by result
int unsigned  scan_sent[MaxClusters];
int unsigned  scan_credited[MaxClusters];
int unsigned  result_credits[MaxClusters];

always @(posedge clk) if (group == GROUP_JOB && answers_watch) begin : answer_monitor
  head_t          head;
  int unsigned    cluster;
  seen_result_t   result;
  credit_fields_t credit;

  // Takes, with the offer the DMA showed for the cluster
  if (hw_harness_pkg::pdma_take_valid === 1'b1) begin
    cluster = int'(hw_harness_pkg::pdma_take_cluster);
    if (hw_harness_pkg::pdma_take_offered !== 1'b1 || cluster >= Clusters) taken_unoffered++;
    else taken_info[cluster].push_back(hw_harness_pkg::pdma_take_info);
  end

  // SCAN packet heads leaving the controller
  if (rst_n && ctrl_flit.valid === 1'b1 && ctrl_flit.flit.ctrl.ftype[0] === 1'b1 &&
      ctrl_flit.flit.ctrl.vnet == VNET_SCAN) begin
    head    = head_t'(ctrl_flit.flit.payload);
    cluster = int'(head.dst.y) * MeshX + int'(head.dst.x);
    if (cluster < MaxClusters) scan_sent[cluster]++;
  end

  // SCAN_RESULT and CREDIT are one-flit CTRL messages
  if (rst_n && ctrl_in_flit.valid === 1'b1 && ctrl_in_flit.flit.ctrl.ftype[0] === 1'b1 &&
      ctrl_in_flit.flit.ctrl.vnet == VNET_CTRL) begin
    head    = head_t'(ctrl_in_flit.flit.payload);
    cluster = int'(head.src.y) * MeshX + int'(head.src.x);
    if (head.mtype == MSG_SCAN_RESULT) begin
      result.tag    = head.tag;
      result.fields = scan_result_fields_t'(head.fields);
      if (cluster < MaxClusters) begin
        seen_results[cluster].push_back(result);
        if (result.fields.credit) result_credits[cluster]++;
      end
    end
    if (head.mtype == MSG_CREDIT && cluster < MaxClusters) begin
      credit = credit_fields_t'(head.fields);
      scan_credited[cluster] += int'(credit.scan);
    end
  end
end

// Every SCAN packet sent to the cluster is credited exactly once, by a
// CREDIT message or by the credit bit of its last SCAN_RESULT
task automatic check_scan_credits(input int unsigned cluster);
  longint unsigned start;
  start = cycle;
  while (scan_credited[cluster] + result_credits[cluster] < scan_sent[cluster] &&
         cycle - start < 10_000) begin
    @(posedge clk);
  end
  repeat (100) @(posedge clk);
  $display("MEASURE answers credits: cluster %0d sent %0d SCAN packets, %0d credited by CREDIT, %0d by SCAN_RESULT",
           cluster, scan_sent[cluster], scan_credited[cluster], result_credits[cluster]);
  check(scan_credited[cluster] + result_credits[cluster] == scan_sent[cluster],
        $sformatf("cluster %0d: %0d SCAN packets sent, %0d credited (%0d by CREDIT, %0d by SCAN_RESULT)",
                  cluster, scan_sent[cluster], scan_credited[cluster] + result_credits[cluster],
                  scan_credited[cluster], result_credits[cluster]));
endtask

// Packets taken and results sent for the cluster's jobs, in ring order,
// against the job reference. A job that ended early took a prefix of its
// packets, which ends before the next job's SCAN_SETUP (length 1).
task automatic check_job_packets(input int unsigned cluster, input hw_ref_job jobs[$]);
  pdma_pkt_t           want;
  pdma_pkt_t           got;
  seen_result_t        result;
  scan_result_fields_t expected;
  scan_result_fields_t credit_bit;
  int unsigned         credit_missing;
  int unsigned         credit_extra;
  int unsigned         packets;
  int unsigned         taken;
  int unsigned         given;
  int unsigned         caused;
  int unsigned         wrong;
  int unsigned         results_wrong;
  bit                  prefix;
  string               first;

  foreach (jobs[j]) begin
    prefix         = (jobs[j].want_end == JOB_END_PREFIX);
    packets        = jobs[j].data_packets() + 1;
    taken          = 0;
    given          = 0;
    caused         = 0;
    wrong          = 0;
    results_wrong  = 0;
    credit_missing = 0;
    credit_extra   = 0;
    first          = "";
    for (int unsigned packet = 0; packet < packets; packet++) begin
      want = jobs[j].packet_info(packet);
      if (prefix && packet != 0 &&
          (taken_info[cluster].size() == 0 || taken_info[cluster][0].len == LengthWidth'(1))) begin
        break;
      end
      if (taken_info[cluster].size() == 0) begin
        if (first == "") first = $sformatf("packet %0d of %0d never taken", packet, packets);
        wrong++;
        continue;
      end
      got = taken_info[cluster].pop_front();
      taken++;
      if (packet != 0) begin
        given += int'(got.answers);
        caused += job_packet_answers(jobs[j].length, jobs[j].patterns, packet);
      end
      if (got != want) begin
        if (first == "") begin
          first = $sformatf("packet %0d offered length %0d, %0d answers, last %0b, want %0d, %0d, %0b",
                            packet, got.len, got.answers, got.last, want.len, want.answers,
                            want.last);
        end
        wrong++;
      end
    end
    check(wrong == 0, $sformatf("%s (L = %0d, N = %0d): %0d of %0d offers differ, first %s",
                                jobs[j].name, jobs[j].length, jobs[j].patterns, wrong, taken,
                                first));

    // Every taken packet is sent whole, so an early end still receives the
    // results of the window ends in its taken packets
    if (prefix && jobs[j].length >= JobSlotSlices) begin
      check(jobs[j].results == caused,
            $sformatf("%s: %0d results after %0d data packets taken, whose slices end %0d windows",
                      jobs[j].name, jobs[j].results, taken - 1, caused));
    end

    for (int unsigned pattern = 0; pattern < (prefix ? jobs[j].results : jobs[j].patterns);
         pattern++) begin
      if (seen_results[cluster].size() == 0) begin
        results_wrong++;
        break;
      end
      result   = seen_results[cluster].pop_front();
      expected = jobs[j].run.link_result(pattern, JobSlotSlices);
      if (result.tag != TagWidth'(jobs[j].index) || result.fields != expected) begin
        if (results_wrong == 0) begin
          note($sformatf("%s: SCAN_RESULT %0d tag %02h fields %08h, want tag %02h fields %08h",
                         jobs[j].name, pattern, result.tag, result.fields, jobs[j].index,
                         expected));
        end
        results_wrong++;
      end

      // Credit bit alone
      credit_bit        = '0;
      credit_bit.credit = 1'b1;
      if (result.tag == TagWidth'(jobs[j].index) && (result.fields ^ expected) == credit_bit) begin
        if (expected.credit) credit_missing++;
        else credit_extra++;
      end
    end
    check(results_wrong == 0,
          $sformatf("%s: %0d of %0d SCAN_RESULT messages differ or missing, of which %0d lack the packet's credit and %0d carry one that is not due",
                    jobs[j].name, results_wrong, jobs[j].patterns, credit_missing, credit_extra));

    if (prefix) begin
      $display("MEASURE answers %s: L = %0d, N = %0d, ended early after %0d of %0d data packets, %0d given by the DMA, %0d results",
               jobs[j].name, jobs[j].length, jobs[j].patterns, taken - 1,
               jobs[j].data_packets(), given, jobs[j].results);
    end else begin
      $display("MEASURE answers %s: L = %0d, N = %0d, %0d data packets, entries reserved %0d exact against %0d by the bound 1 + floor(7/L) (%0.3f and %0d a packet), %0d given by the DMA, %0d failing of %0d results",
               jobs[j].name, jobs[j].length, jobs[j].patterns, jobs[j].data_packets(),
               jobs[j].answers_exact(), jobs[j].answers_bound(),
               real'(jobs[j].answers_exact()) / real'(jobs[j].data_packets()),
               job_answer_bound(jobs[j].length), given, jobs[j].run.fail_patterns,
               jobs[j].patterns);
    end
  end
  check(taken_info[cluster].size() == 0,
        $sformatf("cluster %0d: %0d packets taken past its jobs", cluster,
                  taken_info[cluster].size()));
  check(seen_results[cluster].size() == 0,
        $sformatf("cluster %0d: %0d SCAN_RESULT messages past its jobs", cluster,
                  seen_results[cluster].size()));
endtask

// ============================================================================
// One cluster at chain length L beside another cluster's jobs
// ============================================================================

// Capture faults in about a third of the job's patterns and one inverted
// expected bit, with pattern 0 left passing where there are several
task automatic plant_answer_faults(input hw_ref_job job);
  int unsigned faults;
  faults = 0;
  for (int unsigned pattern = (job.patterns > 1) ? 1 : 0; pattern < job.patterns; pattern++) begin
    if ($urandom_range(2, 0) != 0) continue;
    plant_capture_fault(job, pattern, $urandom_range(NumChains - 1, 0),
                        $urandom_range(job.length - 1, 0));
    faults++;
  end
  if (faults == 0) plant_capture_fault(job, job.patterns - 1, 7, job.length - 1);
  job.flip_expected(job.patterns - 1, $urandom_range(NumChains - 1, 0), 0);
endtask

task automatic test_answers(input int unsigned length);
  localparam int unsigned BrokenSlot = 12;
  hw_ref_job   target_jobs[$];
  hw_ref_job   other_jobs[$];
  hw_ref_job   job;
  hw_ref_job   broken;
  int unsigned target;
  int unsigned other;
  int unsigned other_length;
  int unsigned other_patterns;
  int unsigned other_count;
  int unsigned patterns[$];
  int unsigned ready;
  logic [31:0] status;

  // Settings per chain length
  case (length)
    8: begin
      patterns       = {5, 12};
      other_length   = 1;
      other_patterns = 300;
      other_count    = 1;
    end
    9: begin
      patterns       = {6, 9};
      other_length   = 2;
      other_patterns = 150;
      other_count    = 1;
    end
    2048: begin
      patterns       = {3};
      other_length   = 2;
      other_patterns = 1200;
      other_count    = 3;
    end
    default: begin
      patterns       = {20, 13};
      other_length   = 9;
      other_patterns = 40;
      other_count    = 1;
    end
  endcase
  target = Clusters - 1;
  other  = 1;
  ready  = (length > 1_000) ? 100 : $urandom_range(100, 85);

  job_setup(64, 8);
  foreach (taken_info[c]) taken_info[c].delete();
  foreach (seen_results[c]) seen_results[c].delete();
  foreach (scan_sent[c]) begin
    scan_sent[c]      = 0;
    scan_credited[c]  = 0;
    result_credits[c] = 0;
  end
  taken_unoffered = 0;
  answers_watch   = 1'b1;
  set_chains(target, length, ready);
  set_chains(other, other_length, ready);

  // Jobs of both clusters, posted before either ring is enabled
  for (int j = 0; j < int'(other_count); j++) begin
    job = plan_job(other, other_patterns, 100);
    job.flip_expected($urandom_range(other_patterns - 1, 0), $urandom_range(NumChains - 1, 0), 0);
    job.flip_expected($urandom_range(other_patterns - 1, 0), $urandom_range(NumChains - 1, 0), 0);
    other_jobs.push_back(job);
  end
  foreach (patterns[j]) begin
    job = plan_job(target, patterns[j], 100);
    plant_answer_faults(job);
    target_jobs.push_back(job);
  end
  post(other, other_count);
  post(target, patterns.size());
  shift_mark();
  ring_ctrl(other, 32'h1);
  ring_ctrl(target, 32'h1);

  wait_jobs(target, target_jobs.size(), 200_000);
  wait_jobs(other, other_jobs.size(), 200_000);
  $display("MEASURE answers shifts: cluster %0d from %0d to %0d, cluster %0d from %0d to %0d",
           target, first_shift_cycle[target], last_shift_cycle[target], other,
           first_shift_cycle[other], last_shift_cycle[other]);
  check(first_shift_cycle[target] < last_shift_cycle[other] &&
        first_shift_cycle[other] < last_shift_cycle[target],
        "the two clusters' jobs did not shift at the same time");
  check_all();
  check_chains(target);
  check_chains(other);

  // A job ended early by a data read error, then a whole job on the same
  // ring, whose counts must start again from its first packet. The other
  // cluster runs a job meanwhile.
  if (length < MaxChainLength) begin
    set_chains(target, length, ready);
    broken = plan_job(target, 16 + 128 / length, 100);
    plant_answer_faults(broken);
    broken.expect_error(JOB_CAUSE_AXI_DATA, JOB_END_PREFIX, broken.results_before_slot(BrokenSlot));
    target_jobs.push_back(broken);
    mem_add_error(broken.data_addr + SlotBytes * BrokenSlot,
                  broken.data_addr + SlotBytes * (BrokenSlot + 1) - 1, AxiDecerr, 1'b0);
    axi_error_lo = 1;
    axi_error_hi = 4;
    job = plan_job(other, other_patterns, 100);
    job.flip_expected($urandom_range(other_patterns - 1, 0), $urandom_range(NumChains - 1, 0), 0);
    other_jobs.push_back(job);
    post(other);
    post(target);
    wait_jobs(target, 1, 100_000);
    check_ends(target);
    mem_setting(MEM_CLEAR_ERRORS, 0);

    set_chains(target, length, ready);
    job = plan_job(target, patterns[0], 100);
    plant_answer_faults(job);
    target_jobs.push_back(job);
    post(target);
    ring_ctrl(target, 32'h4);
    wait_jobs(target, 1, 100_000);
    wait_jobs(other, 1, 100_000);
    check_all();
    check_chains(target);
    check_chains(other);
  end
  check_scan_credits(target);
  check_scan_credits(other);
  answers_watch = 1'b0;

  check_job_packets(target, target_jobs);
  check_job_packets(other, other_jobs);
  check(taken_unoffered == 0, $sformatf("%0d takes of a cluster with no packet offered",
                                        taken_unoffered));

  // No answer may have found its reservation missing
  reg_read(REG_SCHED_STATUS, status, "SCHED_STATUS");
  $display("MEASURE answers without a reservation %0d, dropped %0d (SCHED_STATUS %08h)",
           status[15:8], status[23:16], status);
  check(status[15:8] == 8'h00 && status[23:16] == 8'h00,
        $sformatf("SCHED_STATUS %08h: %0d messages found no reservation, %0d dropped", status,
                  status[15:8], status[23:16]));
endtask
