// ============================================================================
// tb_job_errors.svh  Malformed descriptors, AXI errors and the fabric reset
// ============================================================================

localparam logic [1:0] AxiSlverr = 2'd2;
localparam logic [1:0] AxiDecerr = 2'd3;

// Passing jobs on every cluster but one, to show that other rings go on
task automatic plan_bystanders(input int unsigned skip, input int unsigned jobs);
  hw_ref_job job;
  for (int c = 0; c < Clusters; c++) begin
    if (c == int'(skip)) continue;
    for (int j = 0; j < int'(jobs); j++) begin
      job = plan_job(c, $urandom_range(8, 3), 200);
    end
    post(c, jobs);
    ring_ctrl(c, 32'h1);
  end
endtask

// The job of a stopped ring after a restart, then every ring checked
task automatic restart_and_finish(input int unsigned cluster);
  ring_ctrl(cluster, 32'h4);
  wait_all();
  check_all();
endtask

// ============================================================================
// Malformed descriptors
// ============================================================================

task automatic test_malformed();
  hw_ref_job   bad;
  hw_ref_job   good;
  job_form_e   kind;
  int unsigned cluster;
  int unsigned touched;
  longint      last_byte;

  cluster = $urandom_range(Clusters - 1, 0);
  job_setup(64, 16);
  set_chains(cluster, 8, 100);
  ring_ctrl(cluster, 32'h1);
  plan_bystanders(cluster, 2);

  // Each kind ends ERROR MALFORMED without a data read and stops the ring.
  // The good job behind it runs after the restart.
  for (int k = int'(JOB_FORM_MISALIGNED); k <= int'(JOB_FORM_NO_COST); k++) begin
    kind = job_form_e'(k);
    mem_setting(MEM_CLEAR_COUNTERS, 0);
    bad  = plan_job(cluster, (kind == JOB_FORM_PAST_END) ? 4 : $urandom_range(6, 2), 100);
    bad.malform(kind);
    good = plan_job(cluster, 3, 100);
    if (k % 2 == 0) good.flip_expected(1, k, 2);
    post(cluster, 2);
    wait_jobs(cluster, 1, 20_000);
    repeat (600) @(posedge clk);
    check(!job_ended(good), $sformatf("%s: the job behind it ran without a restart", bad.name));
    check(!data_reads.exists(job_number(good)),
          $sformatf("%s: data of the job behind it read on a stopped ring", bad.name));
    last_byte = longint'(bad.desc.addr) + longint'(bad.data_bytes()) - 1;
    if (last_byte > 64'hFFFF_FFFF) last_byte = 64'hFFFF_FFFF;
    mem_reads_touching(bad.desc.addr, 32'(last_byte), touched);
    check(touched == 0, $sformatf("%s: %0d reads of its pattern data", bad.name, touched));
    check_ends(cluster);
    ring_ctrl(cluster, 32'h4);
    wait_jobs(cluster, 1);
    check_ends(cluster);
  end
  wait_all();
  check_all();

  // Pattern data that ends exactly at the top of the address space is well
  // formed
  data_next = 32'hFFFF_FF00;
  data_gaps = 1'b0;
  good      = plan_job(cluster, 3, 100, 1'b1);
  data_gaps = 1'b1;
  good.flip_expected(2, 6, 7);
  check(good.data_addr + 32'(good.data_bytes()) == 32'h0,
        $sformatf("job at %08h of %0d bytes does not end at the top", good.data_addr,
                  good.data_bytes()));
  post(cluster);
  wait_jobs(cluster, 1);
  check_all();
endtask

// ============================================================================
// Error response on a descriptor read
// ============================================================================

task automatic test_axi_err_desc();
  hw_ref_job   leading;
  hw_ref_job   broken;
  hw_ref_job   trailing;
  int unsigned cluster;

  cluster = Clusters - 1;
  job_setup(64, 8);
  leading  = plan_job(cluster, 8, 300, 1'b1);
  broken = plan_job(cluster, 5, 300);
  broken.expect_error(JOB_CAUSE_AXI_DESC, JOB_END_NONE);
  trailing  = plan_job(cluster, 4, 300);
  trailing.flip_expected(3, 3, 3);
  mem_add_error(broken.desc_addr, broken.desc_addr + DescBytes - 1, AxiSlverr, 1'b0);
  axi_error_lo = 1;
  axi_error_hi = 2;
  post(cluster, 3);
  ring_ctrl(cluster, 32'h1);
  plan_bystanders(cluster, 3);

  wait_jobs(cluster, 2);
  repeat (600) @(posedge clk);
  check(!job_ended(trailing), "job after a descriptor error ran without a restart");
  check(!data_reads.exists(job_number(broken)), "data read for a job whose descriptor failed");
  for (int c = 0; c < Clusters; c++) if (c != int'(cluster)) wait_jobs(c, 3);
  for (int c = 0; c < Clusters; c++) check_ends(c);
  mem_setting(MEM_CLEAR_ERRORS, 0);
  restart_and_finish(cluster);
endtask

// ============================================================================
// Error response on a pattern data read
// ============================================================================

// The ring is restarted without ending the stopped job's scan run first, so
// the next job's SCAN_SETUP ends that run and is answered COMPL ERROR. That
// answer is counted but leaves the job's status alone, so the job runs its
// own patterns and ends as planned. A host set-up of no patterns before the
// next restart leaves the scan host idle.
task automatic test_axi_err_data();
  hw_ref_job   broken;
  hw_ref_job   follower;
  hw_ref_job   last;
  int unsigned cluster;
  int unsigned slot;
  int          number;

  cluster = 1;
  job_setup(64, 8);
  set_chains(cluster, 8, 100);
  broken = plan_job(cluster, 12, 300);
  slot   = 5;
  broken.flip_expected(1, 4, 4);
  broken.flip_expected(2, 5, 5);
  broken.flip_expected(10, 6, 6);
  broken.expect_error(JOB_CAUSE_AXI_DATA, JOB_END_PREFIX, broken.results_before_slot(slot));
  follower = plan_job(cluster, 4, 300);
  last = plan_job(cluster, 6, 300, 1'b1);
  last.flip_expected(5, 15, 0);
  mem_add_error(broken.data_addr + SlotBytes * slot, broken.data_addr + SlotBytes * (slot + 1) - 1,
                AxiDecerr, 1'b0);
  axi_error_lo = 1;
  axi_error_hi = 4;
  post(cluster, 3);
  ring_ctrl(cluster, 32'h1);
  plan_bystanders(cluster, 2);

  // No read of the job is raised after its error response
  wait_jobs(cluster, 1);
  number = job_number(broken);
  check(first_error_cycle.exists(number), "no error response seen on the job's data");
  if (first_error_cycle.exists(number)) begin
    check(last_data_raise[number] <= first_error_cycle[number] + 2,
          $sformatf("data read raised at %0d, after the error response at %0d",
                    last_data_raise[number], first_error_cycle[number]));
  end
  repeat (600) @(posedge clk);
  check(!job_ended(follower), "job after a data error ran without a restart");
  check_ends(cluster);
  mem_setting(MEM_CLEAR_ERRORS, 0);

  // Restart straight away: the unfinished run costs the next job
  ring_ctrl(cluster, 32'h4);
  wait_jobs(cluster, 1);
  check_ends(cluster);

  // Restart after a set-up of no patterns
  end_run(cluster);
  restart_and_finish(cluster);
endtask

// ============================================================================
// Error response on a log record write
// ============================================================================

task automatic test_axi_err_log();
  hw_ref_job   broken;
  hw_ref_job   trailing;
  int unsigned cluster;
  int          number;

  cluster = 2 % Clusters;
  job_setup(64, 8);
  set_chains(cluster, 8, 100);

  // The only failing result early in a long job, every other job passing
  broken = plan_job(cluster, 12, 300, 1'b1);
  broken.flip_expected(1, 9, 1);
  broken.expect_error(JOB_CAUSE_AXI_LOG, JOB_END_PREFIX, broken.patterns);
  broken.log_unchecked = 1'b1;
  trailing = plan_job(cluster, 6, 300);
  trailing.flip_expected(0, 1, 1);
  trailing.flip_expected(5, 2, 2);
  mem_add_error(log.base, log.base + 32'(LogRecordBytes * log.size) - 1, AxiSlverr, 1'b1);
  axi_error_lo = 1;
  axi_error_hi = 1;
  post(cluster, 2);
  ring_ctrl(cluster, 32'h1);
  plan_bystanders(cluster, 2);

  wait_jobs(cluster, 1);
  number = job_number(broken);
  check(log_write_errors == 1, $sformatf("%0d log writes answered with an error", log_write_errors));
  if (data_reads.exists(number) && log_write_errors != 0) begin
    check(last_data_raise[number] <= log_error_cycle + 2,
          $sformatf("data read raised at %0d, after the log write error at %0d",
                    last_data_raise[number], log_error_cycle));
  end
  repeat (600) @(posedge clk);
  check(!job_ended(trailing), "job after a log error ran without a restart");
  for (int c = 0; c < Clusters; c++) if (c != int'(cluster)) wait_jobs(c, 2);
  for (int c = 0; c < Clusters; c++) check_ends(c);
  mem_setting(MEM_CLEAR_ERRORS, 0);

  // A fresh log ring, whose sequence numbers go on past the failing result
  // whose record was lost
  program_log(log.base + 32'h400, 32);
  end_run(cluster);
  restart_and_finish(cluster);
endtask

// ============================================================================
// Error response on a status write
// ============================================================================

task automatic test_axi_err_status();
  hw_ref_job   broken;
  hw_ref_job   trailing;
  int unsigned cluster;

  cluster = 0;
  job_setup(64, 8);
  broken = plan_job(cluster, 6, 300);
  broken.flip_expected(2, 2, 2);
  broken.status_write_fails = 1'b1;
  trailing = plan_job(cluster, 5, 300, 1'b1);
  mem_add_error(broken.desc_addr + JobStatusOffset, broken.desc_addr + DescBytes - 1, AxiSlverr,
                1'b1);
  axi_error_lo = 1;
  axi_error_hi = 1;
  post(cluster, 2);
  ring_ctrl(cluster, 32'h1);
  plan_bystanders(cluster, 2);

  wait_jobs(cluster, 1);
  repeat (600) @(posedge clk);
  check(!job_ended(trailing), "job after a status write error ran without a restart");
  for (int c = 0; c < Clusters; c++) if (c != int'(cluster)) wait_jobs(c, 2);
  for (int c = 0; c < Clusters; c++) check_ends(c);
  mem_setting(MEM_CLEAR_ERRORS, 0);
  restart_and_finish(cluster);
endtask

// ============================================================================
// Fabric reset with reads outstanding
// ============================================================================

task automatic test_reset();
  hw_ref_job       job;
  logic [31:0]     value;
  logic            error;
  longint unsigned start;
  int unsigned     open_reads;

  job_setup(64, 8);
  for (int c = 0; c < Clusters; c++) begin
    set_chains(c, 16, 50);
    for (int j = 0; j < 2; j++) begin
      job = plan_job(c, 12, 200);
      job.flip_expected(j, c, 0);
    end
    post(c, 2);
  end
  enable_all();

  // Reset in the middle of a read burst with several reads outstanding
  start = cycle;
  while (!(reads_open.size() >= 4 && reads_open[0].beats != 0 && !reads_open[0].is_desc) &&
         cycle - start < 20_000) begin
    @(posedge clk);
  end
  check(reads_open.size() >= 4, $sformatf("only %0d reads outstanding before the reset",
                                          reads_open.size()));
  open_reads = reads_open.size();
  note($sformatf("fabric reset with %0d reads outstanding, %0d beats of the oldest taken",
                 open_reads, reads_open[0].beats));
  #0.3;
  rst_n = 1'b0;
  repeat (16) @(posedge clk);

  // The first APB access has its setup phase in the first cycle after reset
  #0.3;
  rst_n = 1'b1;
  apb_transfer(1'b0, REG_RING_CTRL, '0, 4'h0, value, error);
  accesses[HOST_APB]++;
  check(error === 1'b0 && value[24:0] == '0,
        $sformatf("RING_CTRL[0] %08h error %b in the first cycle after reset", value, error));

  // Every job in flight is gone with the reset, and the DMA starts afresh
  foreach (ring_posted[c]) ring_posted[c].delete();
  foreach (ring_planned[c]) ring_planned[c].delete();
  log = new();
  jobs_ended    = 0;
  irq_done_due  = 1'b0;
  irq_error_due = 1'b0;
  counts_cleared();
  repeat (20) @(posedge clk);
  check(!u_harness.u_mem.first_transfer_after_reset_seen, "AXI transfer before the rings were programmed");
  reg_expect(REG_LOCK, 32'h0, 32'h3, "LOCK after reset");
  reg_expect(REG_PDMA_STATUS, 32'd0, 32'h003F_1F1F, "PDMA_STATUS after reset");
  reg_expect(REG_PDMA_JOBS, 32'd0, 32'h0000_FFFF, "PDMA_JOBS after reset");
  reg_expect(REG_JOB_STATUS, 32'd0, 32'h1F1F_1FFF, "JOB_STATUS after reset");
  reg_expect(REG_LOG_TAIL, 32'd0, 32'h0000_FFFF, "LOG_TAIL after reset");
  for (int c = 0; c < Clusters; c++) begin
    reg_expect(REG_RING_SIZE + 12'(RingRegStride * c), 32'd2, 32'h0000_01FF,
               $sformatf("RING_SIZE[%0d] after reset", c));
    reg_expect(REG_RING_CTRL + 12'(RingRegStride * c), 32'd0, 32'h01FF_FFFF,
               $sformatf("RING_CTRL[%0d] after reset", c));
    ring_enabled[c] = 1'b0;
    ring_stopped[c] = 1'b0;
    ring_last[c]    = null;
  end

  // Rings programmed again at new places. The first transfer after the
  // reset completes and every job runs to its end.
  claim();
  program_log(LogArea + 32'h1000, 64);
  for (int c = 0; c < Clusters; c++) begin
    set_chains(c, $urandom_range(16, 6), 100);
    program_ring(c, ring_area(c) + 32'h2000, 8);
  end
  for (int c = 0; c < Clusters; c++) begin
    job = plan_job(c, $urandom_range(8, 3), 200, 1'b1);
    if (c % 2 == 1) job.flip_expected(0, 0, 0);
    post(c);
  end
  enable_all();
  wait_all();
  check(u_harness.u_mem.first_transfer_after_reset_seen, "no AXI transfer after the reset");
  check_all();
  for (int c = 0; c < Clusters; c++) check_chains(c);
endtask
