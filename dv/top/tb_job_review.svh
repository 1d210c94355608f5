// ============================================================================
// tb_job_review.svh  Full staging, late log errors, power off at reset
// ============================================================================

// ============================================================================
// Staging full while answer reservations hold the link
// ============================================================================

// PDMA_STATUS samples, taken back to back while the jobs run
typedef struct {
  longint unsigned at;
  int unsigned     slots;
  int unsigned     reads;
} dma_sample_t;

task automatic test_slots_full();
  localparam int unsigned ShortJobs = 4;
  localparam int unsigned ShortPatterns = 16;
  localparam int unsigned LongPatterns = 800;
  hw_ref_job       job;
  dma_sample_t     samples[$];
  dma_sample_t     sample;
  logic [31:0]     value;
  longint unsigned start;
  int unsigned     full_samples;
  int unsigned     reads_at_full;
  int unsigned     behind;
  int unsigned     first_read;
  int              earlier;
  string           seen;

  job_setup(64, 8);
  mem_setting(MEM_READY_CHANCE, 100);
  mem_setting(MEM_READ_LATENCY, 100);

  // Chains of one cell: each data packet reserves 8 answer entries, so two
  // packets hold all 16 of their cluster's own. Slow chains keep the
  // reservations for long, and
  // the long jobs of clusters 1 to 3 fill the staging buffer. Cluster 0 runs
  // short jobs, so its ring reads each next descriptor behind that traffic.
  for (int c = 0; c < Clusters; c++) set_chains(c, 1, 10);
  for (int c = 0; c < Clusters; c++) begin
    for (int j = 0; j < ((c == 0) ? int'(ShortJobs) : 1); j++) begin
      job = plan_job(c, (c == 0) ? ShortPatterns : LongPatterns, 200, (j == 0));
      job.flip_expected($urandom_range(job.patterns - 1, 0), $urandom_range(15, 0), 0);
    end
    post(c, (c == 0) ? ShortJobs : 1);
  end
  first_read = desc_read_cycles.size();
  enable_all();

  // Sample the staging slots and reads until every job has ended
  start = cycle;
  while (open_unended() != 0 && cycle - start < 300_000) begin
    reg_read(REG_PDMA_STATUS, value, "PDMA_STATUS");
    sample.at    = cycle;
    sample.slots = value[21:16];
    sample.reads = value[4:0];
    samples.push_back(sample);
  end
  wait_all(1_000);
  check_all();

  // Descriptor reads issued while the samples on both sides show every slot
  // in use
  full_samples  = 0;
  reads_at_full = 0;
  foreach (samples[i]) begin
    if (samples[i].slots == StagingSlots) full_samples++;
    if (samples[i].slots == StagingSlots && samples[i].reads != 0) reads_at_full++;
  end
  behind = 0;
  seen   = "";
  for (int i = int'(first_read); i < desc_read_cycles.size(); i++) begin
    earlier = -1;
    foreach (samples[k]) if (samples[k].at <= desc_read_cycles[i]) earlier = k;
    if (earlier >= 0 && earlier + 1 < samples.size()) begin
      seen = $sformatf("%s %0d/%0d", seen, samples[earlier].slots, samples[earlier+1].slots);
      if (samples[earlier].slots == StagingSlots && samples[earlier+1].slots == StagingSlots) begin
        behind++;
      end
    end
  end
  $display("MEASURE full staging: %0d of %0d samples with %0d slots in use, %0d of them with reads outstanding, %0d of %0d descriptor reads issued between two such samples, %0d R beats held",
           full_samples, samples.size(), StagingSlots, reads_at_full, behind,
           desc_read_cycles.size() - first_read, r_waits);
  note($sformatf("slots in use in the samples around each descriptor read:%s", seen));
  check(full_samples != 0, "the staging buffer never held all its slots");
  check(behind != 0, "no descriptor read was issued while every staging slot was in use");
  check(r_waits == 0, $sformatf("%0d R beats waited for r_ready, whose slot or buffer is reserved",
                                r_waits));
endtask

function automatic int unsigned open_unended();
  int unsigned count;
  count = 0;
  foreach (ring_posted[c]) begin
    foreach (ring_posted[c][i]) if (!job_ended(ring_posted[c][i])) count++;
  end
  return count;
endfunction

// ============================================================================
// Log write answered after the job's end event
// ============================================================================

task automatic test_late_log();
  localparam int unsigned WriteLatency = 1_500;
  localparam int unsigned Patterns = 6;
  hw_ref_job   first;
  hw_ref_job   second;
  hw_ref_job   broken;
  hw_ref_job   held;
  int unsigned cluster;
  int          number;
  int          next;
  int unsigned responses;
  longint unsigned start;
  longint unsigned last_shift;

  cluster = 1 % Clusters;
  job_setup(64, 8);
  set_chains(cluster, 8, 100);
  mem_setting(MEM_WRITE_LATENCY, WriteLatency);

  // The last pattern fails, so the job's only log write is answered long
  // after its last result. The status write must follow that answer, and
  // the next job of the ring must not be admitted before the status write
  // is answered.
  first = plan_job(cluster, Patterns, 300);
  first.flip_expected(Patterns - 1, 2, 2);
  second = plan_job(cluster, 4, 300);
  responses = log_response_cycles.size();
  post(cluster, 2);
  ring_ctrl(cluster, 32'h1);

  // The job behind cannot shift before the log write is answered, so the
  // last shift seen then is the first job's
  start = cycle;
  while (log_response_cycles.size() == responses && cycle - start < 30_000) @(posedge clk);
  last_shift = last_shift_cycle[cluster];
  wait_jobs(cluster, 2, 60_000);
  number = job_number(first);
  next   = job_number(second);
  check(log_response_cycles.size() == responses + 1,
        $sformatf("%0d log writes answered, want 1", log_response_cycles.size() - responses));
  if (log_response_cycles.size() == responses + 1 && status_write_cycle.exists(number) &&
      end_cycle.exists(number)) begin
    $display("MEASURE late log write: last shift at %0d, log write answered at %0d, status written at %0d and answered at %0d, next job's first data read at %0d",
             last_shift, log_response_cycles[responses], status_write_cycle[number],
             end_cycle[number], first_data_read.exists(next) ? first_data_read[next] : 0);
    check(log_response_cycles[responses] > last_shift + 500,
          "the log write was answered less than 500 cycles after the job's last shift");
    check(status_write_cycle[number] > log_response_cycles[responses],
          "status written before the job's log write was answered");
    check(first_data_read.exists(next) && first_data_read[next] > end_cycle[number],
          "the next job read its data before the status write of the job ahead was answered");
  end
  check_all();

  // The same late answer with an error ends the job ERROR AXI_LOG with all
  // its results, stops the ring, and the job behind it waits for a restart
  broken = plan_job(cluster, Patterns, 300, 1'b1);
  broken.flip_expected(Patterns - 1, 1, 1);
  broken.expect_error(JOB_CAUSE_AXI_LOG, JOB_END_WHOLE);
  broken.log_unchecked = 1'b1;
  held = plan_job(cluster, 4, 300);
  held.flip_expected(0, 3, 3);
  mem_add_error(log.base, log.base + 32'(LogRecordBytes * log.size) - 1, AxiSlverr, 1'b1);
  axi_error_lo = 1;
  axi_error_hi = 1;
  post(cluster, 2);
  wait_jobs(cluster, 1, 60_000);
  number = job_number(broken);
  next   = job_number(held);
  check(log_write_errors == 1, $sformatf("%0d log writes answered with an error",
                                         log_write_errors));
  check(status_write_cycle.exists(number) && status_write_cycle[number] > log_error_cycle,
        "status written before the failed log write was answered");
  repeat (3_000) @(posedge clk);
  check(!job_ended(held) && !first_data_read.exists(next),
        "the job behind a late log error ran without a restart");
  for (int c = 0; c < Clusters; c++) check_ends(c);
  mem_setting(MEM_CLEAR_ERRORS, 0);
  mem_setting(MEM_WRITE_LATENCY, 20);

  // A fresh log ring takes the next job's record
  program_log(log.base + 32'h400, 32);
  restart_and_finish(cluster);
endtask

// ============================================================================
// Cluster powered off through a fabric reset
// ============================================================================

task automatic test_off_at_reset();
  localparam int unsigned Settle = 3_000;
  hw_ref_job   job;
  hw_ref_job   other;
  int unsigned cluster;
  int unsigned running;
  logic [31:0] value;

  cluster = Clusters - 1;
  running = 0;

  // Power off, then a fabric reset: the cluster leaves reset powered off
  power_on[cluster] = 1'b0;
  repeat (20) @(posedge clk);
  check(pwr_ok[cluster] === 1'b0, "power good still high after the switch went off");
  #0.3;
  rst_n = 1'b0;
  repeat (16) @(posedge clk);
  #0.3;
  rst_n = 1'b1;
  repeat (4) @(posedge clk);
  foreach (ring_posted[c]) begin
    ring_posted[c].delete();
    ring_planned[c].delete();
    ring_enabled[c] = 1'b0;
    ring_stopped[c] = 1'b0;
    ring_last[c]    = null;
  end
  log = new();
  jobs_ended    = 0;
  irq_done_due  = 1'b0;
  irq_error_due = 1'b0;
  counts_cleared();
  job_setup(64, 8);
  reg_write(REG_IRQ_ENABLE, 32'h0000_0032, "IRQ_ENABLE");

  // With no job the cluster is not fenced, however long it stays off
  repeat (Settle) @(posedge clk);
  reg_expect(REG_CL_CTRL + 12'(4 * cluster), 32'h0, 32'h0000_3FF7,
             $sformatf("CL_CTRL[%0d] off since reset, no job", cluster));
  reg_expect(REG_FENCE_STATUS, 32'h0, 32'hFFFF_FFFF, "FENCE_STATUS off since reset, no job");
  reg_read(REG_IRQ_STATUS, value, "IRQ_STATUS");
  check(!value[IRQ_FENCE], $sformatf("fence interrupt with no job, IRQ_STATUS %08h", value));

  // A ready job fences the cluster with cause power and ends FENCED with no
  // result. The job of another cluster runs past it.
  job = plan_job(cluster, 6, 300, 1'b1);
  job.expect_fenced(1'b0);
  other = plan_job(running, 6, 300);
  other.flip_expected(2, 4, 4);
  post(cluster);
  post(running);
  ring_ctrl(cluster, 32'h1);
  ring_ctrl(running, 32'h1);
  wait_jobs(cluster, 1, 20_000);
  wait_jobs(running, 1, 20_000);
  wait_fence_state(cluster, FENCE_FENCED);
  reg_expect(REG_CL_CTRL + 12'(4 * cluster), 32'h0000_0012, 32'h0000_3FF7,
             $sformatf("CL_CTRL[%0d] fenced for power", cluster));
  reg_read(REG_IRQ_STATUS, value, "IRQ_STATUS");
  check(value[IRQ_FENCE], $sformatf("no fence interrupt, IRQ_STATUS %08h", value));
  reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_FENCE, "IRQ_STATUS clear");
  check_all(32'h1 << cluster);

  // Power returns and a release brings the cluster back for a whole job
  power_on[cluster] = 1'b1;
  host_release(cluster);
  set_chains(cluster, chain_length[cluster], 100);
  job = plan_job(cluster, 5, 300);
  job.flip_expected(3, 5, 0);
  post(cluster);
  wait_jobs(cluster, 1, 20_000);
  check_all();
  check_chains(cluster);
endtask
