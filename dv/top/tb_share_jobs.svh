// ============================================================================
// tb_share_jobs.svh  Pattern memory, descriptor rings and job ends
// ============================================================================

// ============================================================================
// Memory map and job sizes
// ============================================================================

localparam logic [31:0] PatternBase = 32'h1000_0000;
localparam logic [31:0] RingArea    = 32'h0100_0000;
localparam logic [31:0] RingSpacing = 32'h0000_1000;
localparam logic [31:0] LogBase     = 32'h0200_0000;
localparam int unsigned RingSlots   = 8;
localparam int unsigned LogRecords  = 64;

// Every job reads a prefix of one pattern block, so jobs of any pattern
// count up to SharePatterns share it. Window N of a shorter job shifts the
// stimulus of pattern N, which is never captured, and compares pattern N-1.
localparam int unsigned ShareLength   = 2048;
localparam int unsigned SharePatterns = 19;
localparam int unsigned JobCost       = 100;

// Capture fault of the one failing job
localparam int unsigned FaultPattern  = 2;
localparam int unsigned FaultChain    = 5;
localparam int unsigned FaultPosition = 700;

// Descriptor words 6 and 7 hold a marker that the DMA must never change
localparam logic [31:0] UnusedMarker = 32'h5EA7_0000;

typedef struct {
  int unsigned cluster;
  int unsigned index;
  logic [31:0] desc_addr;
  logic [31:0] data_addr;
  int unsigned length;
  int unsigned patterns;
  int unsigned cost;
  bit          faulty;
} share_job_t;

// End of a job as written to its descriptor
typedef struct {
  bit                done;
  pdma_desc_status_t status;
  logic [31:0]       results;
  logic [31:0]       unused6;
  logic [31:0]       unused7;
} job_end_t;

hw_ref_scan  pattern_run;
hw_ref_scan  faulty_run;
int unsigned ring_tail[MaxClusters];
bit          ring_enabled[MaxClusters];

task automatic jobs_init();
  foreach (ring_tail[c]) begin
    ring_tail[c]    = 0;
    ring_enabled[c] = 1'b0;
  end

  // Cluster traffic mixes with the jobs here, so the path model's sweeps,
  // which assume host packets alone, are not used
  sweep_every = '1;
endtask

// ============================================================================
// Memory model, driven from one process
// ============================================================================

typedef enum int unsigned {
  MEM_WRITE32,
  MEM_READ32,
  MEM_PATTERNS,
  MEM_LATENCY
} mem_call_e;

mem_call_e   mem_kind;
logic [31:0] mem_addr;
logic [31:0] mem_data;
int unsigned mem_value;
int unsigned mem_calls = 0;
int unsigned mem_returns = 0;

initial begin : mem_process
  forever begin
    wait (mem_calls != mem_returns);
    case (mem_kind)
      MEM_WRITE32: u_harness.u_mem.write32(mem_addr, mem_data);
      MEM_READ32:  u_harness.u_mem.read32(mem_addr, mem_data);
      MEM_PATTERNS: begin
        for (int unsigned i = 0; i < pattern_run.total_slices(); i++) begin
          u_harness.u_mem.write64(PatternBase + 32'(8 * i), 64'(pattern_run.slice(i)));
        end
      end
      default:     u_harness.u_mem.set_read_latency(mem_value);
    endcase
    mem_returns++;
  end
end

task automatic mem_run(input mem_call_e kind);
  int unsigned ticket;
  mem_kind = kind;
  ticket   = ++mem_calls;
  wait (mem_returns >= ticket);
endtask

task automatic mem_claim();
  while (mem_returns != mem_calls) wait (mem_returns == mem_calls);
endtask

task automatic mem_write(input logic [31:0] addr, input logic [31:0] data);
  mem_claim();
  mem_addr = addr;
  mem_data = data;
  mem_run(MEM_WRITE32);
endtask

task automatic mem_read(input logic [31:0] addr, output logic [31:0] data);
  mem_claim();
  mem_addr = addr;
  mem_run(MEM_READ32);
  data = mem_data;
endtask

task automatic mem_latency(input int unsigned cycles);
  mem_claim();
  mem_value = cycles;
  mem_run(MEM_LATENCY);
endtask

// ============================================================================
// Pattern block from the scan reference
// ============================================================================

// The faulty copy is the scoreboard of the job whose chains flip one
// captured bit, which is made a compared bit in the shared data
task automatic patterns_init();
  pattern_run = new(ShareLength, SharePatterns, '0, path.cluster_endpoint(0),
                    path.controller_endpoint());
  pattern_run.fill_random(85);
  pattern_run.set_compare(FaultPattern, FaultChain, FaultPosition, 1'b1);
  pattern_run.compute_results();

  faulty_run = new(ShareLength, SharePatterns, '0, path.cluster_endpoint(0),
                   path.controller_endpoint());
  faulty_run.stimulus = pattern_run.stimulus;
  faulty_run.response = pattern_run.response;
  faulty_run.expected = pattern_run.expected;
  faulty_run.mask     = pattern_run.mask;
  faulty_run.plant_fault(FaultPattern, FaultChain, FaultPosition);
  faulty_run.compute_results();
  check(pattern_run.fail_patterns == 0 && faulty_run.fail_patterns == 1,
        $sformatf("scan reference: %0d failing patterns fault-free, %0d with the fault",
                  pattern_run.fail_patterns, faulty_run.fail_patterns));

  mem_claim();
  mem_run(MEM_PATTERNS);
  note($sformatf("pattern block of %0d slices at %08h", pattern_run.total_slices(), PatternBase));
endtask

// Failing patterns among the first patterns of a job
function automatic int unsigned expected_failing(share_job_t job);
  int unsigned count;
  count = 0;
  if (!job.faulty) return 0;
  for (int unsigned p = 0; p < job.patterns; p++) count += faulty_run.results[p].fail;
  return count;
endfunction

// ============================================================================
// Rings and descriptors
// ============================================================================

function automatic logic [RegAddrWidth-1:0] ring_reg(logic [RegAddrWidth-1:0] base,
                                                     int unsigned cluster);
  return base + RegAddrWidth'(RingRegStride * cluster);
endfunction

function automatic logic [RegAddrWidth-1:0] cl_reg(logic [RegAddrWidth-1:0] base,
                                                   int unsigned cluster);
  return base + RegAddrWidth'(4 * cluster);
endfunction

function automatic logic [31:0] ring_base(int unsigned cluster);
  return RingArea + RingSpacing * cluster;
endfunction

// Log ring and the DMA's counts
task automatic log_init();
  host_write(HOST_APB, REG_LOG_BASE, LogBase, "LOG_BASE");
  host_write(HOST_APB, REG_LOG_SIZE, LogRecords, "LOG_SIZE");
endtask

task automatic ring_init(input int unsigned cluster);
  host_write(HOST_APB, ring_reg(REG_RING_BASE, cluster), ring_base(cluster),
             $sformatf("RING_BASE[%0d]", cluster));
  host_write(HOST_APB, ring_reg(REG_RING_SIZE, cluster), RingSlots,
             $sformatf("RING_SIZE[%0d]", cluster));
  ring_tail[cluster] = 0;
endtask

function automatic share_job_t make_job(int unsigned cluster, int unsigned patterns,
                                        bit faulty = 1'b0);
  share_job_t job;
  job.cluster   = cluster;
  job.index     = 0;
  job.desc_addr = '0;
  job.data_addr = PatternBase;
  job.length    = ShareLength;
  job.patterns  = patterns;
  job.cost      = JobCost;
  job.faulty    = faulty;
  return job;
endfunction

// Chains of the job's length, always ready, and the capture fault if any
task automatic chains_for(input share_job_t job);
  cluster_op(job.cluster, CL_OP_SCAN_LENGTH, job.length);
  cluster_op(job.cluster, CL_OP_SCAN_READY, 100);
  cluster_op(job.cluster, CL_OP_SCAN_HOLD, 0);
  if (job.faulty) cluster_op(job.cluster, CL_OP_SCAN_FAULT, FaultPattern, FaultChain,
                             FaultPosition);
endtask

// Descriptor at the tail, then the tail moves and the ring is enabled
task automatic post_job(inout share_job_t job);
  pdma_desc_t         desc;
  scan_setup_fields_t setup;
  pdma_desc_ctrl_t    ctrl;
  int unsigned        cluster;
  cluster       = job.cluster;
  job.index     = ring_tail[cluster];
  job.desc_addr = ring_base(cluster) + 32'(DescBytes * job.index);

  setup           = '0;
  setup.length_m1 = ChainLengthWidth'(job.length - 1);
  setup.patterns  = PatternWidth'(job.patterns);
  ctrl            = '0;
  ctrl.cost       = JobCostWidth'(job.cost);
  desc            = '0;
  desc.addr       = job.data_addr;
  desc.length     = 32'(8 * (job.patterns + 1) * job.length);
  desc.setup      = setup;
  desc.ctrl       = ctrl;

  mem_write(job.desc_addr, desc[31:0]);
  mem_write(job.desc_addr + 4, desc[63:32]);
  mem_write(job.desc_addr + 8, desc[95:64]);
  mem_write(job.desc_addr + 12, desc[127:96]);
  mem_write(job.desc_addr + 16, 32'h0);
  mem_write(job.desc_addr + 20, 32'h0);
  mem_write(job.desc_addr + 24, UnusedMarker | 32'(cluster));
  mem_write(job.desc_addr + 28, UnusedMarker | 32'(job.index));

  ring_tail[cluster] = (ring_tail[cluster] + 1) % RingSlots;
  host_write(HOST_APB, ring_reg(REG_RING_TAIL, cluster), ring_tail[cluster],
             $sformatf("RING_TAIL[%0d]", cluster));
  if (!ring_enabled[cluster]) begin
    host_write(HOST_APB, ring_reg(REG_RING_CTRL, cluster), 32'h1,
               $sformatf("RING_CTRL[%0d] enable", cluster));
    ring_enabled[cluster] = 1'b1;
  end
endtask

// ============================================================================
// Job ends
// ============================================================================

task automatic read_job_end(input share_job_t job, output job_end_t image);
  logic [31:0] word;
  mem_read(job.desc_addr + 16, word);
  image.status = pdma_desc_status_t'(word);
  image.done   = image.status.done;
  mem_read(job.desc_addr + 20, image.results);
  mem_read(job.desc_addr + 24, image.unused6);
  mem_read(job.desc_addr + 28, image.unused7);
endtask

// Polls the descriptor in memory, which costs no bus cycle
task automatic do_wait_job_end(input share_job_t job, input longint unsigned limit,
                            output bit ended);
  job_end_t        image;
  longint unsigned start;
  start = cycle;
  ended = 1'b0;
  while (cycle - start < limit) begin
    read_job_end(job, image);
    if (image.done) begin
      ended = 1'b1;
      break;
    end
    repeat (200) @(posedge clk);
  end
  if (!ended) begin
    fail($sformatf("cluster %0d job %0d not ended after %0d cycles", job.cluster, job.index,
                   limit));
  end
endtask

// OK and FAIL jobs end with all their results, FENCED ones with fewer
task automatic do_check_job_end(input share_job_t job, input status_e want, input string where);
  job_end_t    image;
  int unsigned failing;
  status_e     expected;
  string       text;
  read_job_end(job, image);
  failing  = expected_failing(job);
  expected = want;
  if (want == STATUS_OK && failing != 0) expected = STATUS_FAIL;
  text = $sformatf("%s: cluster %0d job %0d ended done %0d status %0d cause %0d failing %0d results %0d",
                   where, job.cluster, job.index, image.done, image.status.status,
                   image.status.cause, image.status.failing, image.results);
  note(text);
  check(image.done && image.status.status == expected && image.status.cause == JOB_CAUSE_NONE &&
        image.status.zero == '0, $sformatf("%s, expected status %0d cause 0", text, expected));
  if (want == STATUS_FENCED) begin
    check(image.results < job.patterns && image.status.failing == 0,
          $sformatf("%s, expected fewer than %0d results and none failing", text,
                    job.patterns));
  end else begin
    check(image.results == job.patterns && image.status.failing == failing,
          $sformatf("%s, expected %0d results and %0d failing", text, job.patterns, failing));
  end
  check(image.unused6 == (UnusedMarker | 32'(job.cluster)) &&
        image.unused7 == (UnusedMarker | 32'(job.index)),
        $sformatf("%s: descriptor words 6 and 7 changed to %08h %08h", where, image.unused6,
                  image.unused7));
endtask

// The one failing result of the faulty job, first in the log ring
task automatic check_fault_log(input share_job_t job, input int unsigned records);
  logic [31:0] words[4];
  logic [31:0] value;
  pdma_log_t   want;
  want            = '0;
  want.cluster    = ClusterWidth'(job.cluster);
  want.index      = RingIndexWidth'(job.index);
  want.pattern    = PatternWidth'(FaultPattern);
  want.fail_bits  = faulty_run.results[FaultPattern].fail_bits;
  want.addr       = job.data_addr;
  want.seq_number = '0;
  for (int i = 0; i < 4; i++) mem_read(LogBase + 32'(4 * i), words[i]);
  check({words[3], words[2], words[1], words[0]} == want,
        $sformatf("log record 0: %08h %08h %08h %08h, expected %032h", words[0], words[1],
                  words[2], words[3], want));
  host_read(HOST_APB, REG_LOG_TAIL, value, "LOG_TAIL");
  check(value == records, $sformatf("LOG_TAIL %0d, expected %0d", value, records));
  host_read(HOST_APB, REG_LOG_DROPPED, value, "LOG_DROPPED");
  check(value == 0, $sformatf("LOG_DROPPED %0d", value));
endtask

// ============================================================================
// Scheduler registers
// ============================================================================

typedef struct packed {
  logic [17:0]  zero_high;
  logic [1:0]   job_state;
  logic [3:0]   units;
  logic [3:0]   causes;
  logic [0:0]   zero_low;
  logic         pending;
  fence_state_e state;
} cl_ctrl_read_t;

localparam int unsigned CausePower    = 0;
localparam int unsigned CauseProgress = 1;
localparam int unsigned CauseJobTimer = 2;
localparam int unsigned CauseHost     = 3;

task automatic read_cl_ctrl(input int unsigned cluster, output cl_ctrl_read_t value);
  logic [31:0] word;
  host_read(HOST_APB, cl_reg(REG_CL_CTRL, cluster), word, $sformatf("CL_CTRL[%0d]", cluster));
  value = cl_ctrl_read_t'(word);
endtask

task automatic set_weight(input int unsigned cluster, input int unsigned weight);
  logic [31:0] value;
  host_write(HOST_APB, cl_reg(REG_CL_WEIGHT, cluster), weight,
             $sformatf("CL_WEIGHT[%0d]", cluster));
  host_read(HOST_APB, cl_reg(REG_CL_WEIGHT, cluster), value,
            $sformatf("CL_WEIGHT[%0d]", cluster));
  check(value == weight, $sformatf("CL_WEIGHT[%0d] reads %0d after writing %0d", cluster, value,
                                   weight));
endtask

// Fenced and draining bits of one cluster in FENCE_STATUS
task automatic read_fence_status(input int unsigned cluster, output bit fenced,
                                 output bit draining, output logic [31:0] value);
  host_read(HOST_APB, REG_FENCE_STATUS, value, "FENCE_STATUS");
  fenced   = value[cluster];
  draining = value[16+cluster];
endtask

// State, causes and unit bits of a cluster that the test fenced
task automatic do_check_fenced(input int unsigned cluster, input int unsigned cause,
                            input logic [3:0] units, input string where);
  cl_ctrl_read_t   ctrl;
  logic [31:0]     status;
  bit              fenced;
  bit              draining;
  read_cl_ctrl(cluster, ctrl);
  check(ctrl.state == FENCE_FENCED && ctrl.causes == 4'(1 << cause) && ctrl.units == units &&
        !ctrl.pending, $sformatf("%s: CL_CTRL[%0d] %08h, expected FENCED, causes %04b, units %04b",
                                 where, cluster, ctrl, 4'(1 << cause), units));
  read_fence_status(cluster, fenced, draining, status);
  check(fenced && !draining && (status & ~(32'h1 << cluster)) == 0,
        $sformatf("%s: FENCE_STATUS %08h, expected cluster %0d FENCED alone", where, status,
                  cluster));
endtask

// Credits home after a fence: CL_STATUS of the cluster
task automatic do_check_credits_home(input int unsigned cluster, input bit pwr, input string where);
  logic [31:0] value;
  cl_status_t  status;
  host_read(HOST_APB, cl_reg(REG_CL_STATUS, cluster), value, $sformatf("CL_STATUS[%0d]", cluster));
  status = value;
  check(status.ctrl_credits == CtrlQueuePackets && status.scan_credits == ScanQueuePackets &&
        status.units == '0 && status.fenced && status.pwr_ok == pwr,
        $sformatf("%s: CL_STATUS[%0d] %08h, expected fenced with every credit home", where,
                  cluster, value));
endtask

// Release of a FENCED cluster whose power and chain are good
task automatic do_release_fence(input int unsigned cluster, input string where);
  cl_ctrl_read_t   ctrl;
  longint unsigned start;
  host_write(HOST_APB, cl_reg(REG_CL_CTRL, cluster), 32'h1,
             $sformatf("CL_CTRL[%0d] release", cluster));
  start = cycle;
  do begin
    read_cl_ctrl(cluster, ctrl);
  end while (ctrl.state != FENCE_ACTIVE && cycle - start < 20_000);
  check(ctrl.state == FENCE_ACTIVE && ctrl.causes == '0 && ctrl.units == '0 && !ctrl.pending,
        $sformatf("%s: CL_CTRL[%0d] %08h after the release, expected ACTIVE with no cause",
                  where, cluster, ctrl));
endtask

// Waits for the interrupt pin, with only the fence bit enabled
task automatic wait_fence_irq(input int unsigned rises_before, input longint unsigned limit,
                              output bit seen);
  longint unsigned start;
  start = cycle;
  while (irq_rises == rises_before && cycle - start < limit) @(posedge clk);
  seen = (irq_rises != rises_before);
endtask

task automatic do_clear_fence_irq();
  logic [31:0] value;
  host_write(HOST_APB, REG_IRQ_STATUS, 32'(1 << IRQ_FENCE), "IRQ_STATUS clear fence");
  host_read(HOST_APB, REG_IRQ_STATUS, value, "IRQ_STATUS");
  check(value[IRQ_FENCE] == 1'b0, $sformatf("IRQ_STATUS %08h after clearing the fence bit",
                                            value));
endtask

// Power switched between clock edges, so the synchronizer sees an asynchronous edge
task automatic power_off(input int unsigned cluster);
  #0.7;
  power_on[cluster] = 1'b0;
  note($sformatf("cluster %0d switched off at cycle %0d", cluster, cycle));
endtask

task automatic power_up(input int unsigned cluster);
  @(posedge clk);
  #0.9;
  power_on[cluster] = 1'b1;
  wait (pwr_ok[cluster] === 1'b1);
  note($sformatf("cluster %0d power good at cycle %0d", cluster, cycle));
endtask

// ============================================================================
// Job steps, run in a process of their own
// ============================================================================

// The steps that the tests call most are run by one process, as the host
// accesses are, because a Verilator build copies a task into every call.
// Step bodies call only accesses and each other's bodies.
typedef enum int unsigned {
  STEP_START_JOB,
  STEP_WAIT_END,
  STEP_CHECK_END,
  STEP_RUN_JOB_OK,
  STEP_CHECK_FENCED,
  STEP_CREDITS_HOME,
  STEP_RELEASE,
  STEP_CLEAR_IRQ
} job_step_e;

job_step_e       step_kind;
share_job_t      step_job;
int unsigned     step_cluster;
int unsigned     step_value;
logic [3:0]      step_units;
bit              step_flag;
status_e         step_status;
longint unsigned step_limit;
string           step_where;
int unsigned     step_calls = 0;
int unsigned     step_returns = 0;

initial begin : job_step_process
  forever begin
    wait (step_calls != step_returns);
    case (step_kind)
      STEP_START_JOB:    do_start_job(step_job, step_flag);
      STEP_WAIT_END:     do_wait_job_end(step_job, step_limit, step_flag);
      STEP_CHECK_END:    do_check_job_end(step_job, step_status, step_where);
      STEP_RUN_JOB_OK:   do_run_job_ok(step_cluster, step_value, step_where);
      STEP_CHECK_FENCED: do_check_fenced(step_cluster, step_value, step_units, step_where);
      STEP_CREDITS_HOME: do_check_credits_home(step_cluster, step_flag, step_where);
      STEP_RELEASE:      do_release_fence(step_cluster, step_where);
      default:           do_clear_fence_irq();
    endcase
    step_returns++;
  end
end

task automatic step_claim();
  while (step_returns != step_calls) wait (step_returns == step_calls);
endtask

task automatic step_run(input job_step_e kind);
  int unsigned ticket;
  step_kind = kind;
  ticket    = ++step_calls;
  wait (step_returns >= ticket);
endtask

// Chains set for the job, its ring set up once, and the descriptor posted
task automatic do_start_job(inout share_job_t job, input bit hold);
  chains_for(job);
  if (hold) cluster_op(job.cluster, CL_OP_SCAN_HOLD, 1);
  cluster_settle();
  if (!ring_enabled[job.cluster]) ring_init(job.cluster);
  post_job(job);
endtask

task automatic do_run_job_ok(input int unsigned cluster, input int unsigned patterns,
                             input string where);
  share_job_t job;
  bit         ended;
  job = make_job(cluster, patterns);
  do_start_job(job, 1'b0);
  do_wait_job_end(job, 200_000, ended);
  if (ended) do_check_job_end(job, STATUS_OK, where);
endtask

task automatic start_job(inout share_job_t job, input bit hold = 1'b0);
  step_claim();
  step_job  = job;
  step_flag = hold;
  step_run(STEP_START_JOB);
  job = step_job;
endtask

task automatic wait_job_end(input share_job_t job, input longint unsigned limit,
                            output bit ended);
  step_claim();
  step_job   = job;
  step_limit = limit;
  step_run(STEP_WAIT_END);
  ended = step_flag;
endtask

task automatic check_job_end(input share_job_t job, input status_e want, input string where);
  step_claim();
  step_job    = job;
  step_status = want;
  step_where  = where;
  step_run(STEP_CHECK_END);
endtask

task automatic run_job_ok(input int unsigned cluster, input int unsigned patterns,
                          input string where);
  step_claim();
  step_cluster = cluster;
  step_value   = patterns;
  step_where   = where;
  step_run(STEP_RUN_JOB_OK);
endtask

task automatic check_fenced(input int unsigned cluster, input int unsigned cause,
                            input logic [3:0] units, input string where);
  step_claim();
  step_cluster = cluster;
  step_value   = cause;
  step_units   = units;
  step_where   = where;
  step_run(STEP_CHECK_FENCED);
endtask

task automatic check_credits_home(input int unsigned cluster, input bit pwr, input string where);
  step_claim();
  step_cluster = cluster;
  step_flag    = pwr;
  step_where   = where;
  step_run(STEP_CREDITS_HOME);
endtask

task automatic release_fence(input int unsigned cluster, input string where);
  step_claim();
  step_cluster = cluster;
  step_where   = where;
  step_run(STEP_RELEASE);
endtask

task automatic clear_fence_irq();
  step_claim();
  step_run(STEP_CLEAR_IRQ);
endtask
