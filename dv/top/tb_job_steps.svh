// ============================================================================
// tb_job_steps.svh  Rings, job posting and the end-of-job scoreboard
// ============================================================================

// ============================================================================
// Ring and log models
// ============================================================================

hw_ref_job_log log;

logic [31:0]   ring_base[MaxClusters];
int unsigned   ring_size[MaxClusters];
int unsigned   ring_head[MaxClusters];
int unsigned   ring_tail[MaxClusters];
bit            ring_enabled[MaxClusters];
bit            ring_stopped[MaxClusters];
hw_ref_job     ring_planned[MaxClusters][$];
hw_ref_job     ring_posted[MaxClusters][$];
hw_ref_job     ring_last[MaxClusters];

// Chain length of each cluster and the captures planned since it was set
int unsigned   chain_length[MaxClusters];
int unsigned   capture_base[MaxClusters];
bit            captures_known[MaxClusters];

logic [31:0]   data_next;
bit            data_gaps;
int unsigned   jobs_checked;

// Counters and interrupts the DMA must show, since reset or the last clear
int unsigned   jobs_ended;
int unsigned   jobs_error_lo;
int unsigned   jobs_error_hi;
int unsigned   malformed_seen;
int unsigned   axi_error_lo;
int unsigned   axi_error_hi;
bit            irq_done_due;
bit            irq_error_due;

logic [TagWidth-1:0] host_tag;

task automatic job_init();
  log = new();
  foreach (ring_base[c]) begin
    ring_base[c]      = '0;
    ring_size[c]      = 2;
    ring_head[c]      = 0;
    ring_tail[c]      = 0;
    ring_enabled[c]   = 1'b0;
    ring_stopped[c]   = 1'b0;
    ring_last[c]      = null;
    chain_length[c]   = 0;
    capture_base[c]   = 0;
    captures_known[c] = 1'b0;
  end
  foreach (accesses[host]) accesses[host] = 0;
  data_next     = 32'h0100_0000;
  data_gaps     = 1'b1;
  jobs_checked  = 0;
  host_tag      = 8'hC0;
  jobs_ended    = 0;
  irq_done_due  = 1'b0;
  irq_error_due = 1'b0;
  counts_cleared();
endtask

// The counts of PDMA_COUNTS, which a write of PDMA_CTRL clears
function automatic void counts_cleared();
  jobs_error_lo  = 0;
  jobs_error_hi  = 0;
  malformed_seen = 0;
  axi_error_lo   = 0;
  axi_error_hi   = 0;
endfunction

function automatic logic [31:0] alloc_data(int unsigned bytes);
  logic [31:0] addr;
  addr      = data_next + (data_gaps ? 32'(SlotBytes * $urandom_range(3, 0)) : 32'h0);
  data_next = addr + 32'(((bytes + SlotBytes - 1) / SlotBytes) * SlotBytes);
  return addr;
endfunction

// A job at the next free place of the cluster's ring. Its chain length must
// be that of the cluster's chains.
function automatic hw_ref_job plan_job(int unsigned cluster, int unsigned patterns,
                                       int unsigned cost, bit irq = 1'b0, bit stop = 1'b0);
  hw_ref_job   job;
  int unsigned index;
  int unsigned bytes;
  index = (ring_tail[cluster] + ring_planned[cluster].size()) % ring_size[cluster];
  bytes = 8 * (patterns + 1) * chain_length[cluster];
  job   = new(cluster, index, ring_base[cluster] + 32'(DescBytes * index), alloc_data(bytes),
              chain_length[cluster], patterns, cost, irq, stop);
  ring_planned[cluster].push_back(job);
  capture_base[cluster] += patterns;
  return job;
endfunction

// A capture fault in the chains, at the job's pattern
task automatic plant_capture_fault(input hw_ref_job job, input int unsigned pattern,
                                   input int unsigned chain, input int unsigned position);
  int unsigned capture;
  capture = capture_base[job.cluster] - job.patterns + pattern;
  cluster_op(job.cluster, CL_OP_SCAN_FAULT, capture, chain, position);
  job.capture_fault(pattern, chain, position);
endtask

// New chain length, which restarts the chains' capture count and clears faults
task automatic set_chains(input int unsigned cluster, input int unsigned length,
                          input int unsigned ready_percent);
  chain_length[cluster]   = length;
  capture_base[cluster]   = 0;
  captures_known[cluster] = 1'b1;
  cluster_op(cluster, CL_OP_SCAN_LENGTH, length);
  cluster_op(cluster, CL_OP_SCAN_READY, ready_percent);
  cluster_op(cluster, CL_OP_SCAN_HOLD, 0);
  cluster_settle();
endtask

function automatic int unsigned open_jobs();
  int unsigned count;
  count = 0;
  foreach (ring_posted[c]) count += ring_posted[c].size();
  return count;
endfunction

function automatic string open_jobs_text();
  string text;
  text = $sformatf("%0d jobs open:", open_jobs());
  foreach (ring_posted[c]) begin
    for (int i = 0; i < ring_posted[c].size() && i < 3; i++) begin
      text = {text, " ", ring_posted[c][i].name};
    end
  end
  return text;
endfunction

// Waits until the first count posted jobs of a cluster have had their
// status written
task automatic wait_jobs(input int unsigned cluster, input int unsigned count,
                         input longint unsigned limit = 50_000);
  longint unsigned start;
  bit              done;
  start = cycle;
  forever begin
    done = (ring_posted[cluster].size() >= count);
    for (int i = 0; i < int'(count) && done; i++) begin
      if (!end_cycle.exists(job_number(ring_posted[cluster][i]))) done = 1'b0;
    end
    if (done) break;
    if (cycle - start > limit) begin
      fail($sformatf("cluster %0d: %0d jobs not ended after %0d cycles, %s", cluster, count,
                     limit, open_jobs_text()));
      diagnose(cluster);
      break;
    end
    @(posedge clk);
  end
endtask

function automatic int job_number(hw_ref_job job);
  foreach (all_jobs[i]) if (all_jobs[i] == job) return i;
  return -1;
endfunction

function automatic bit job_ended(hw_ref_job job);
  return end_cycle.exists(job_number(job));
endfunction

function automatic longint unsigned job_end(hw_ref_job job);
  int number;
  number = job_number(job);
  return end_cycle.exists(number) ? end_cycle[number] : 64'hFFFF_FFFF_FFFF_FFFF;
endfunction

// ============================================================================
// Steps, run in a process of their own
// ============================================================================

typedef enum int unsigned {
  STEP_CLAIM,
  STEP_PROGRAM_LOG,
  STEP_PROGRAM_RING,
  STEP_POST,
  STEP_RING_CTRL,
  STEP_FENCE,
  STEP_RELEASE,
  STEP_CHAIN_LOADED,
  STEP_END_RUN
} job_step_e;

typedef enum int unsigned {
  CHECK_ENDS,
  CHECK_LOG,
  CHECK_IRQ,
  CHECK_COUNTS,
  CHECK_QUIET,
  CHECK_CHAINS,
  CHECK_DIAGNOSE
} job_check_e;

// Set-up steps and checks run in two processes, which call only register
// accesses and the memory
typedef struct {
  int unsigned cluster;
  int unsigned count;
  logic [31:0] addr;
  logic [31:0] value;
} step_args_t;

job_step_e   step_kind;
step_args_t  step_args;
int unsigned step_calls = 0;
int unsigned step_returns = 0;
job_check_e  check_kind;
step_args_t  check_args;
int unsigned check_calls = 0;
int unsigned check_returns = 0;

initial begin : step_process
  forever begin
    wait (step_calls != step_returns);
    case (step_kind)
      STEP_CLAIM:        do_claim();
      STEP_PROGRAM_LOG:  do_program_log(step_args.addr, step_args.count);
      STEP_PROGRAM_RING: do_program_ring(step_args.cluster, step_args.addr, step_args.count);
      STEP_POST:         do_post(step_args.cluster, step_args.count);
      STEP_RING_CTRL:    do_ring_ctrl(step_args.cluster, step_args.value);
      STEP_FENCE:        do_fence(step_args.cluster);
      STEP_RELEASE:      do_release(step_args.cluster);
      STEP_CHAIN_LOADED: do_wait_chain_loaded(step_args.cluster, 50_000);
      default:           do_end_run(step_args.cluster);
    endcase
    step_returns++;
  end
end

initial begin : check_process
  forever begin
    wait (check_calls != check_returns);
    case (check_kind)
      CHECK_ENDS:   do_check_ends(check_args.cluster);
      CHECK_LOG:    do_check_log();
      CHECK_IRQ:    do_check_irq();
      CHECK_COUNTS: do_check_counts();
      CHECK_QUIET:  do_check_quiet(check_args.value);
      CHECK_CHAINS: do_check_chains(check_args.cluster);
      default:      do_diagnose(check_args.cluster);
    endcase
    check_returns++;
  end
end

task automatic step_run(input job_step_e kind, input int unsigned cluster = 0,
                        input int unsigned count = 0, input logic [31:0] addr = '0,
                        input logic [31:0] value = '0);
  int unsigned ticket;
  while (step_returns != step_calls) wait (step_returns == step_calls);
  step_kind         = kind;
  step_args.cluster = cluster;
  step_args.count   = count;
  step_args.addr    = addr;
  step_args.value   = value;
  ticket            = ++step_calls;
  wait (step_returns >= ticket);
endtask

task automatic check_run(input job_check_e kind, input int unsigned cluster = 0,
                         input logic [31:0] value = '0);
  int unsigned ticket;
  while (check_returns != check_calls) wait (check_returns == check_calls);
  check_kind         = kind;
  check_args.cluster = cluster;
  check_args.value   = value;
  ticket             = ++check_calls;
  wait (check_returns >= ticket);
endtask

task automatic claim();
  step_run(STEP_CLAIM);
endtask

task automatic program_log(input logic [31:0] base, input int unsigned records);
  step_run(STEP_PROGRAM_LOG, 0, records, base);
endtask

task automatic program_ring(input int unsigned cluster, input logic [31:0] base,
                            input int unsigned size);
  step_run(STEP_PROGRAM_RING, cluster, size, base);
endtask

task automatic post(input int unsigned cluster, input int unsigned count = 1);
  step_run(STEP_POST, cluster, count);
endtask

task automatic ring_ctrl(input int unsigned cluster, input logic [31:0] value);
  step_run(STEP_RING_CTRL, cluster, 0, '0, value);
endtask

task automatic end_run(input int unsigned cluster);
  step_run(STEP_END_RUN, cluster);
endtask

task automatic host_fence(input int unsigned cluster);
  step_run(STEP_FENCE, cluster);
endtask

task automatic host_release(input int unsigned cluster);
  step_run(STEP_RELEASE, cluster);
endtask

task automatic wait_chain_loaded(input int unsigned cluster);
  step_run(STEP_CHAIN_LOADED, cluster);
endtask

task automatic check_ends(input int unsigned cluster);
  check_run(CHECK_ENDS, cluster);
endtask

task automatic check_log();
  check_run(CHECK_LOG);
endtask

task automatic check_irq();
  check_run(CHECK_IRQ);
endtask

task automatic check_counts();
  check_run(CHECK_COUNTS);
endtask

task automatic check_quiet(input logic [31:0] fenced = '0);
  check_run(CHECK_QUIET, 0, fenced);
endtask

task automatic check_chains(input int unsigned cluster);
  check_run(CHECK_CHAINS, cluster);
endtask

task automatic diagnose(input int unsigned cluster);
  check_run(CHECK_DIAGNOSE, cluster);
endtask

// Ends, log, interrupts and counters of every cluster
task automatic check_all(input logic [31:0] fenced = '0);
  for (int c = 0; c < Clusters; c++) check_ends(c);
  check_log();
  check_irq();
  check_counts();
  check_quiet(fenced);
endtask

// ============================================================================
// Step bodies
// ============================================================================

task automatic do_claim();
  reg_write(REG_LOCK, lock_word(LOCK_OP_CLAIM), "LOCK claim");
  reg_expect(REG_LOCK, 32'(HOST_APB), 32'h3, "LOCK");
endtask

task automatic do_program_log(input logic [31:0] base, input int unsigned records);
  reg_write(REG_LOG_BASE, base, "LOG_BASE");
  reg_write(REG_LOG_SIZE, 32'(records), "LOG_SIZE");
  reg_expect(REG_LOG_BASE, base, 32'hFFFF_FFF0, "LOG_BASE");
  reg_expect(REG_LOG_SIZE, 32'(records), 32'h0000_FFFF, "LOG_SIZE");
  reg_expect(REG_LOG_HEAD, 32'h0, 32'h0000_FFFF, "LOG_HEAD after LOG_SIZE");
  reg_expect(REG_LOG_TAIL, 32'h0, 32'h0000_FFFF, "LOG_TAIL after LOG_SIZE");
  log.program_ring(base, records);
  log_lo = base;
  log_hi = base + 32'(LogRecordBytes * records) - 1;
endtask

task automatic do_program_ring(input int unsigned cluster, input logic [31:0] base,
                               input int unsigned size);
  logic [11:0] regs;
  regs = 12'(RingRegStride * cluster);
  reg_write(REG_RING_BASE + regs, base, $sformatf("RING_BASE[%0d]", cluster));
  reg_write(REG_RING_SIZE + regs, 32'(size), $sformatf("RING_SIZE[%0d]", cluster));
  reg_expect(REG_RING_BASE + regs, base, 32'hFFFF_FFE0, $sformatf("RING_BASE[%0d]", cluster));
  reg_expect(REG_RING_SIZE + regs, 32'(size), 32'h0000_01FF, $sformatf("RING_SIZE[%0d]", cluster));
  reg_expect(REG_RING_TAIL + regs, 32'h0, 32'h0000_00FF, $sformatf("RING_TAIL[%0d]", cluster));
  reg_expect(REG_RING_CTRL + regs, 32'h0, 32'h0000_00FF,
             $sformatf("RING_CTRL[%0d] head", cluster));
  ring_base[cluster] = base;
  ring_size[cluster] = size;
  ring_head[cluster] = 0;
  ring_tail[cluster] = 0;
  ring_planned[cluster].delete();
endtask

task automatic do_post(input int unsigned cluster, input int unsigned count);
  hw_ref_job job;
  int        number;
  for (int unsigned i = 0; i < count; i++) begin
    if (ring_planned[cluster].size() == 0) begin
      fail($sformatf("cluster %0d: no planned job to post", cluster));
      break;
    end
    if (ring_posted[cluster].size() + 1 >= ring_size[cluster]) begin
      fail($sformatf("cluster %0d: ring of %0d is full", cluster, ring_size[cluster]));
      break;
    end
    job = ring_planned[cluster].pop_front();
    job.prepare();
    number = all_jobs.size();
    all_jobs.push_back(job);
    desc_job[job.desc_addr] = number;
    if (job.form == JOB_FORM_GOOD) begin
      for (int unsigned slot = 0; slot < job.data_packets(); slot++) begin
        slot_job[job.data_addr + 32'(SlotBytes * slot)] = number;
      end
    end
    mem_write_job(job);
    ring_posted[cluster].push_back(job);
    ring_tail[cluster] = (ring_tail[cluster] + 1) % ring_size[cluster];
  end
  reg_write(REG_RING_TAIL + 12'(RingRegStride * cluster), 32'(ring_tail[cluster]),
            $sformatf("RING_TAIL[%0d]", cluster));
endtask

// Write: [0] enable, [1] disable, [2] restart
task automatic do_ring_ctrl(input int unsigned cluster, input logic [31:0] value);
  reg_write(REG_RING_CTRL + 12'(RingRegStride * cluster), value,
            $sformatf("RING_CTRL[%0d]", cluster));
  if (value[0]) ring_enabled[cluster] = 1'b1;
  if (value[1]) ring_enabled[cluster] = 1'b0;
  if (value[2]) ring_stopped[cluster] = 1'b0;
endtask

// Every posted job of the cluster whose status write was answered, in ring
// order, then RING_CTRL once no job of the ring can be running
task automatic do_check_ends(input int unsigned cluster);
  hw_ref_job   job;
  logic [31:0] words[$];
  logic [31:0] image[JobDescWords];
  logic [31:0] value;
  logic [31:0] want;
  int          number;
  string       problem;
  while (ring_posted[cluster].size() != 0) begin
    job    = ring_posted[cluster][0];
    number = job_number(job);
    if (!end_cycle.exists(number)) break;
    void'(ring_posted[cluster].pop_front());
    mem_read_words(job.desc_addr, JobDescWords, words);
    foreach (image[w]) image[w] = words[w];
    check(job.status_write_fails == (end_resp[number] != 2'b00),
          $sformatf("%s: status write answered %0d", job.name, end_resp[number]));
    if (job.status_write_fails) job.results = job.patterns;
    problem = job.check_end(image);
    check(problem == "", problem);
    if (job.log_unchecked) log.skip(job.failing);
    else log.add_job(job);
    jobs_checked++;
    jobs_ended++;
    ring_head[cluster] = (ring_head[cluster] + 1) % ring_size[cluster];
    ring_last[cluster] = job;
    if (job.want_status == STATUS_ERROR || job.status_write_fails) begin
      irq_error_due = 1'b1;
      ring_stopped[cluster] = 1'b1;
    end else if (job.desc.ctrl.irq) begin
      irq_done_due = 1'b1;
    end
    if (job.desc.ctrl.stop) ring_stopped[cluster] = 1'b1;
    if (job.want_status == STATUS_ERROR) begin
      jobs_error_lo++;
      jobs_error_hi++;
    end else if (job.status_write_fails) begin
      jobs_error_hi++;
    end
    if (job.form != JOB_FORM_GOOD) malformed_seen++;
  end

  // The ring's own view, once it is still
  if (ring_posted[cluster].size() == 0 || ring_stopped[cluster]) begin
    reg_read(REG_RING_CTRL + 12'(RingRegStride * cluster), value,
             $sformatf("RING_CTRL[%0d]", cluster));
    want        = '0;
    want[7:0]   = 8'(ring_head[cluster]);
    want[8]     = ring_enabled[cluster];
    want[9]     = ring_stopped[cluster];
    if (ring_last[cluster] != null) begin
      job = ring_last[cluster];
      want[13:11] = job.status_write_fails ? STATUS_ERROR : job.want_status;
      want[23:16] = job.status_write_fails ? JOB_CAUSE_AXI_STATUS : job.want_cause;
      want[24]    = job.status_write_fails;
    end
    check(value[24:0] == want[24:0],
          $sformatf("RING_CTRL[%0d] %08h, want %08h (head, enabled, stopped, in progress, status, cause, status write)",
                    cluster, value, want));
  end
endtask

// Records between the log's tail and the DMA's new tail, which software
// then takes by moving LOG_HEAD
task automatic do_check_log();
  logic [31:0]    tail;
  logic [31:0]    dropped;
  logic [31:0]    words[$];
  job_log_words_t found[$];
  int unsigned    slot;
  string          problem;
  reg_read(REG_LOG_TAIL, tail, "LOG_TAIL");
  reg_read(REG_LOG_DROPPED, dropped, "LOG_DROPPED");
  check(tail[31:16] == '0 && dropped[31:16] == '0,
        $sformatf("LOG_TAIL %08h or LOG_DROPPED %08h above bit 15", tail, dropped));
  slot = log.tail;
  while (slot != tail[15:0] && found.size() < log.size) begin
    mem_read_words(log.record_addr(slot), JobLogWords, words);
    found.push_back({words[3], words[2], words[1], words[0]});
    slot = (slot + 1) % log.size;
  end
  problem = log.check_records(found, dropped[15:0] - log.dropped, tail[15:0]);
  check(problem == "", $sformatf("log: %s", problem));
  reg_write(REG_LOG_HEAD, {16'h0, tail[15:0]}, "LOG_HEAD");
  reg_expect(REG_LOG_HEAD, {16'h0, tail[15:0]}, 32'h0000_FFFF, "LOG_HEAD");
  log.head = tail[15:0];
endtask

task automatic do_check_irq();
  logic [31:0] value;
  reg_read(REG_IRQ_STATUS, value, "IRQ_STATUS");
  check(value[IRQ_JOB_DONE] == irq_done_due && value[IRQ_JOB_ERROR] == irq_error_due &&
        !value[IRQ_FENCE] && !value[IRQ_INJ_ERROR],
        $sformatf("IRQ_STATUS %08h, want job done %0b, job error %0b, no fence or injection error",
                  value, irq_done_due, irq_error_due));
  reg_write(REG_IRQ_STATUS, 32'h0000_0030, "IRQ_STATUS clear");
  reg_expect(REG_IRQ_STATUS, 32'h0, 32'h0000_0030, "IRQ_STATUS after the clear");
  irq_done_due  = 1'b0;
  irq_error_due = 1'b0;
endtask

task automatic do_check_counts();
  logic [31:0] value;
  reg_expect(REG_PDMA_JOBS, 32'(jobs_ended), 32'h0000_FFFF, "PDMA_JOBS");
  reg_read(REG_PDMA_COUNTS, value, "PDMA_COUNTS");
  check(value[15:8] == 8'(malformed_seen) && value[23:16] >= 8'(jobs_error_lo) &&
        value[23:16] <= 8'(jobs_error_hi) && value[7:0] >= 8'(axi_error_lo) &&
        value[7:0] <= 8'(axi_error_hi),
        $sformatf("PDMA_COUNTS %08h, want %0d malformed, %0d to %0d jobs ended ERROR, %0d to %0d AXI errors",
                  value, malformed_seen, jobs_error_lo, jobs_error_hi, axi_error_lo,
                  axi_error_hi));
endtask

// Nothing admitted or ready, no read outstanding, staging empty
task automatic do_check_quiet(input logic [31:0] fenced);
  logic [31:0] value;
  reg_expect(REG_JOB_STATUS, 32'h0, 32'h1F1F_1FFF, "JOB_STATUS when quiet");
  reg_read(REG_PDMA_STATUS, value, "PDMA_STATUS");
  check(value[4:0] == 5'd0 && value[21:16] == 6'd0,
        $sformatf("PDMA_STATUS %08h when quiet: reads outstanding or slots in use", value));
  reg_expect(REG_FENCE_STATUS, fenced, 32'hFFFF_FFFF, "FENCE_STATUS");
  for (int c = 0; c < Clusters; c++) begin
    reg_expect(REG_CL_CTRL + 12'(4 * c), 32'h0, 32'h0000_3000,
               $sformatf("CL_CTRL[%0d] job state when quiet", c));
  end
endtask

// Chains after the cluster's last job: the stimulus of window N in every
// cell, and one capture for each pattern since the length was set
task automatic do_check_chains(input int unsigned cluster);
  hw_ref_job job;
  int unsigned mismatches;
  job = ring_last[cluster];
  if (job == null || job.want_end != JOB_END_WHOLE || job.want_status == STATUS_ERROR) begin
    fail($sformatf("cluster %0d: chains checked without a whole run", cluster));
    return;
  end
  cluster_op(cluster, CL_OP_SNAPSHOT, job.length);
  cluster_settle();
  mismatches = 0;
  for (int unsigned i = 0; i < job.length; i++) begin
    if (u_harness.chain_cells[cluster][i] !== job.final_cell(i)) mismatches++;
  end
  check(mismatches == 0, $sformatf("cluster %0d: %0d of %0d chain positions differ after %s",
                                   cluster, mismatches, job.length, job.name));
  if (captures_known[cluster]) begin
    check(u_harness.scan_captures[cluster] == capture_base[cluster],
          $sformatf("cluster %0d: %0d captures, want %0d", cluster, u_harness.scan_captures[cluster],
                    capture_base[cluster]));
  end
endtask

// State of the rings, jobs and fences, printed when a wait times out
task automatic do_diagnose(input int unsigned cluster);
  logic [31:0] ring;
  logic [31:0] control;
  logic [31:0] status;
  logic [31:0] jobs;
  logic [31:0] dma;
  int          number;
  reg_read(REG_JOB_STATUS, jobs, "JOB_STATUS");
  reg_read(REG_PDMA_STATUS, dma, "PDMA_STATUS");
  reg_read(REG_FENCE_STATUS, status, "FENCE_STATUS");
  note($sformatf("waiting for cluster %0d: JOB_STATUS %08h PDMA_STATUS %08h FENCE_STATUS %08h",
                 cluster, jobs, dma, status));
  for (int c = 0; c < Clusters; c++) begin
    reg_read(REG_RING_CTRL + 12'(RingRegStride * c), ring, "RING_CTRL");
    reg_read(REG_CL_CTRL + 12'(4 * c), control, "CL_CTRL");
    reg_read(REG_CL_STATUS + 12'(4 * c), status, "CL_STATUS");
    note($sformatf("cluster %0d: RING_CTRL %08h CL_CTRL %08h CL_STATUS %08h, %0d shifts, %0d captures",
                   c, ring, control, status, pin_shifts[c], u_harness.scan_captures[c]));
    for (int i = 0; i < ring_posted[c].size(); i++) begin
      number = job_number(ring_posted[c][i]);
      note($sformatf("  %s: %0d descriptor reads, %0d data reads of %0d, ended %0b",
                     ring_posted[c][i].name, desc_reads.exists(number) ? desc_reads[number] : 0,
                     data_reads.exists(number) ? data_reads[number] : 0,
                     ring_posted[c][i].data_packets(), end_cycle.exists(number)));
    end
  end
endtask

// A host SCAN_SETUP with no patterns, which ends a run that a stopped job
// left unfinished. Its COMPL ERROR is taken from the completion queue, past
// any cache report that is queued ahead of it.
task automatic do_end_run(input int unsigned cluster);
  logic [PayloadWidth-1:0] head;
  logic [31:0]             value;
  logic [31:0]             info;
  logic [31:0]             fields;
  longint unsigned         start;
  bit                      found;
  cq_info_t                entry;
  compl_fields_t           compl;
  host_tag = (host_tag == 8'hFF) ? 8'hC0 : host_tag + 1;
  head     = job_end_run_head(cluster, MeshX, host_tag);
  reg_write(REG_INJ_DATA, head[31:0], "INJ_DATA[0]");
  reg_write(REG_INJ_DATA + 12'h4, head[63:32], "INJ_DATA[1]");
  reg_write(REG_INJ_COMMIT, {25'h0, VNET_SCAN, 1'b0, 4'd1}, "INJ_COMMIT");
  start = cycle;
  found = 1'b0;
  while (!found && cycle - start < 20_000) begin
    reg_read(REG_CQ_STATUS, value, "CQ_STATUS");
    if (value[5:0] == 0) begin
      repeat (20) @(posedge clk);
      continue;
    end
    reg_read(REG_CQ_INFO, info, "CQ_INFO");
    reg_read(REG_CQ_FIELDS, fields, "CQ_FIELDS");
    reg_write(REG_CQ_POP, 32'h1, "CQ_POP");
    entry = cq_info_t'(info);
    if (entry.mtype == MSG_LRC_REPORT) continue;
    compl = compl_fields_t'(fields);
    check(entry.mtype == MSG_COMPL && entry.tag == host_tag && entry.cluster == 4'(cluster) &&
          compl.status == STATUS_ERROR,
          $sformatf("cluster %0d set-up of no patterns answered CQ_INFO %08h CQ_FIELDS %08h, want COMPL ERROR tag %02h",
                    cluster, info, fields, host_tag));
    found = 1'b1;
  end
  check(found, $sformatf("cluster %0d: no answer to the set-up of no patterns", cluster));
  reg_expect(REG_INJ_STATUS, 32'h0, 32'h0000_0003, "INJ_STATUS after the set-up");
endtask
