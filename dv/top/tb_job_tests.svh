// ============================================================================
// tb_job_tests.svh  Registers, normal jobs, admission and fencing tests
// ============================================================================

// ============================================================================
// Common set-up and waits
// ============================================================================

localparam logic [31:0] RingArea = 32'h0010_0000;
localparam logic [31:0] RingStride = 32'h0000_4000;
localparam logic [31:0] LogArea = 32'h0008_0000;

function automatic logic [31:0] ring_area(int unsigned cluster);
  return RingArea + RingStride * cluster + 32'(DescBytes * $urandom_range(31, 0));
endfunction

// Lock, memory back-pressure, the log ring, and each cluster's chains and ring
task automatic job_setup(input int unsigned log_records = 64, input int unsigned entries = 8);
  claim();
  mem_setting(MEM_READY_CHANCE, 70);
  mem_setting(MEM_READ_LATENCY, $urandom_range(110, 90));
  program_log(LogArea + 32'(LogRecordBytes * $urandom_range(63, 0)), log_records);
  for (int c = 0; c < Clusters; c++) begin
    set_chains(c, $urandom_range(16, 6), $urandom_range(100, 85));
    program_ring(c, ring_area(c), entries);
  end
  reg_write(REG_IRQ_ENABLE, 32'h0000_0030, "IRQ_ENABLE");
endtask

task automatic enable_all();
  for (int c = 0; c < Clusters; c++) ring_ctrl(c, 32'h1);
endtask

task automatic wait_all(input longint unsigned limit = 50_000);
  for (int c = 0; c < Clusters; c++) wait_jobs(c, ring_posted[c].size(), limit);
endtask

// Polls JOB_STATUS until its ready count is reached
task automatic wait_ready_count(input int unsigned count, input longint unsigned limit = 20_000);
  logic [31:0]     value;
  longint unsigned start;
  start = cycle;
  forever begin
    reg_read(REG_JOB_STATUS, value, "JOB_STATUS");
    if (value[28:24] == 5'(count) || cycle - start > limit) break;
    repeat (10) @(posedge clk);
  end
  check(value[28:24] == 5'(count), $sformatf("JOB_STATUS %08h, want %0d jobs ready", value,
                                             count));
endtask

task automatic wait_shifting(input int unsigned cluster, input int unsigned shifts,
                             input longint unsigned limit = 20_000);
  longint unsigned start;
  start = cycle;
  while (pin_shifts[cluster] < shifts && cycle - start < limit) @(posedge clk);
  check(pin_shifts[cluster] >= shifts, $sformatf("cluster %0d: %0d shifts after %0d cycles",
                                                 cluster, pin_shifts[cluster], limit));
endtask

// Job states of CL_CTRL[13:12] for every cluster, 0 none to 3 ending
task automatic expect_job_states(input int unsigned states[MaxClusters]);
  for (int c = 0; c < Clusters; c++) begin
    reg_expect(REG_CL_CTRL + 12'(4 * c), {18'h0, 2'(states[c]), 12'h0}, 32'h0000_3000,
               $sformatf("CL_CTRL[%0d] job state", c));
  end
endtask

task automatic expect_job_status(input int unsigned cost, input int unsigned admitted,
                                 input int unsigned ready);
  reg_expect(REG_JOB_STATUS, {3'h0, 5'(ready), 3'h0, 5'(admitted), 3'h0, 13'(cost)},
             32'h1F1F_1FFF, "JOB_STATUS");
endtask

task automatic measure_reads(input string where);
  logic [31:0] value;
  reg_read(REG_PDMA_STATUS, value, "PDMA_STATUS");
  $display("MEASURE reads_outstanding_max = %0d (target 16) %s: memory model %0d, PDMA_STATUS %0d, pins %0d",
           u_harness.u_mem.reads_outstanding_max, where, u_harness.u_mem.reads_outstanding_max, value[12:8],
           axi_reads_max);
  check(32'(value[12:8]) == axi_reads_max && u_harness.u_mem.reads_outstanding_max == axi_reads_max,
        $sformatf("most reads outstanding: PDMA_STATUS %0d, memory model %0d, pins %0d",
                  value[12:8], u_harness.u_mem.reads_outstanding_max, axi_reads_max));
endtask

// ============================================================================
// Registers of the scheduler and the DMA as a host sees them
// ============================================================================

// The register test is a list of accesses run by one loop, so that the
// access tasks are expanded only once in the Verilator build
typedef enum int unsigned {
  REG_OP_EXPECT,
  REG_OP_WRITE,
  REG_OP_REFUSED,
  REG_OP_NO_LOCK,
  REG_OP_UNMAPPED,
  REG_OP_ANY_WRITE,
  REG_OP_CLAIM,
  REG_OP_IDLE
} reg_op_e;

typedef struct {
  reg_op_e     kind;
  logic [11:0] addr;
  logic [31:0] value;
  logic [31:0] mask;
  string       name;
  host_e       host;
} reg_op_t;

function automatic void add_op(ref reg_op_t ops[$], input reg_op_e kind,
                               input logic [11:0] addr = '0, input logic [31:0] value = '0,
                               input logic [31:0] mask = '1, input string name = "",
                               input host_e host = HOST_APB);
  reg_op_t op;
  op.kind  = kind;
  op.addr  = addr;
  op.value = value;
  op.mask  = mask;
  op.name  = name;
  op.host  = host;
  ops.push_back(op);
endfunction

task automatic run_reg_ops(input reg_op_t ops[$]);
  logic [31:0] unused_rdata;
  foreach (ops[i]) begin
    case (ops[i].kind)
      REG_OP_EXPECT:   reg_expect(ops[i].addr, ops[i].value, ops[i].mask, ops[i].name, ops[i].host);
      REG_OP_WRITE:    reg_write(ops[i].addr, ops[i].value, ops[i].name, ops[i].host);
      REG_OP_REFUSED:  reg_write_refused(ops[i].addr, ops[i].value, ops[i].name, ops[i].host);
      REG_OP_NO_LOCK:  reg_write_no_lock(ops[i].addr, ops[i].value, ops[i].name, ops[i].host);
      REG_OP_UNMAPPED: reg_read_unmapped(ops[i].addr, ops[i].name, ops[i].host);
      REG_OP_ANY_WRITE:
      checked_access(EXPECT_ANY, ops[i].host, 1'b1, ops[i].addr, ops[i].value, unused_rdata,
                     ops[i].name);
      REG_OP_CLAIM:    claim();
      default: begin
        repeat (ops[i].value) @(posedge clk);
        check(u_harness.u_mem.reads_issued == 0, $sformatf("%0d reads from empty rings", u_harness.u_mem.reads_issued));
      end
    endcase
  end
endtask

task automatic test_regs();
  reg_op_t     ops[$];
  logic [11:0] regs;
  logic [11:0] weight;
  logic [11:0] control;
  logic [31:0] value;

  // The log ring registers have no defined reset value, so LOG_SIZE is only printed
  reg_read(REG_LOG_SIZE, value, "LOG_SIZE");
  note($sformatf("LOG_SIZE reads %08h after reset", value));

  // Reset values, read by both hosts
  add_op(ops, REG_OP_EXPECT, REG_PROGRESS_TIMEOUT, 32'd1024, 32'h0000_FFFF, "PROGRESS_TIMEOUT");
  add_op(ops, REG_OP_EXPECT, REG_POWER_BUDGET, 32'd4095, 32'h0000_0FFF, "POWER_BUDGET");
  add_op(ops, REG_OP_EXPECT, REG_HOST_WEIGHT, 32'd1, 32'h0000_000F, "HOST_WEIGHT");
  add_op(ops, REG_OP_EXPECT, REG_JOB_TIMEOUT, 32'd0, 32'hFFFF_FFFF, "JOB_TIMEOUT");
  add_op(ops, REG_OP_EXPECT, REG_JOB_STATUS, 32'd0, 32'h1F1F_1FFF, "JOB_STATUS");
  add_op(ops, REG_OP_EXPECT, REG_FENCE_STATUS, 32'd0, 32'hFFFF_FFFF, "FENCE_STATUS");
  add_op(ops, REG_OP_EXPECT, REG_PDMA_STATUS, 32'd0, 32'h003F_1F1F, "PDMA_STATUS");
  add_op(ops, REG_OP_EXPECT, REG_PDMA_COUNTS, 32'd0, 32'h00FF_FFFF, "PDMA_COUNTS");
  add_op(ops, REG_OP_EXPECT, REG_PDMA_JOBS, 32'd0, 32'h0000_FFFF, "PDMA_JOBS");
  add_op(ops, REG_OP_EXPECT, REG_LOG_HEAD, 32'd0, 32'h0000_FFFF, "LOG_HEAD");
  add_op(ops, REG_OP_EXPECT, REG_LOG_TAIL, 32'd0, 32'h0000_FFFF, "LOG_TAIL");
  add_op(ops, REG_OP_EXPECT, REG_LOG_DROPPED, 32'd0, 32'h0000_FFFF, "LOG_DROPPED");
  for (int c = 0; c < Clusters; c++) begin
    regs    = 12'(RingRegStride * c);
    weight  = REG_CL_WEIGHT + 12'(4 * c);
    control = REG_CL_CTRL + 12'(4 * c);
    add_op(ops, REG_OP_EXPECT, weight, 32'd1, 32'h0000_000F, $sformatf("CL_WEIGHT[%0d]", c));
    add_op(ops, REG_OP_EXPECT, control, 32'd0, 32'h0000_3FF7, $sformatf("CL_CTRL[%0d]", c));
    add_op(ops, REG_OP_EXPECT, REG_RING_BASE + regs, 32'd0, 32'hFFFF_FFE0,
           $sformatf("RING_BASE[%0d]", c));
    add_op(ops, REG_OP_EXPECT, REG_RING_SIZE + regs, 32'd2, 32'h0000_01FF,
           $sformatf("RING_SIZE[%0d]", c));
    add_op(ops, REG_OP_EXPECT, REG_RING_TAIL + regs, 32'd0, 32'h0000_00FF,
           $sformatf("RING_TAIL[%0d]", c));
    add_op(ops, REG_OP_EXPECT, REG_RING_CTRL + regs, 32'd0, 32'h01FF_FFFF,
           $sformatf("RING_CTRL[%0d]", c));
  end
  add_op(ops, REG_OP_EXPECT, REG_POWER_BUDGET, 32'd4095, 32'h0000_0FFF, "POWER_BUDGET", HOST_JTAG);
  add_op(ops, REG_OP_EXPECT, REG_RING_SIZE, 32'd2, 32'h0000_01FF, "RING_SIZE[0]", HOST_JTAG);
  add_op(ops, REG_OP_EXPECT, REG_JOB_STATUS, 32'd0, 32'h1F1F_1FFF, "JOB_STATUS", HOST_JTAG);

  // Writes need the lock
  add_op(ops, REG_OP_NO_LOCK, REG_POWER_BUDGET, 32'd100, '1, "POWER_BUDGET", HOST_APB);
  add_op(ops, REG_OP_NO_LOCK, REG_RING_BASE, 32'h0004_0000, '1, "RING_BASE[0]", HOST_JTAG);
  add_op(ops, REG_OP_CLAIM);
  add_op(ops, REG_OP_NO_LOCK, REG_LOG_BASE, 32'h0004_0000, '1, "LOG_BASE", HOST_JTAG);
  add_op(ops, REG_OP_NO_LOCK, REG_RING_CTRL, 32'h1, '1, "RING_CTRL[0]", HOST_JTAG);
  add_op(ops, REG_OP_EXPECT, REG_POWER_BUDGET, 32'd4095, 32'h0000_0FFF, "POWER_BUDGET kept");
  add_op(ops, REG_OP_EXPECT, REG_RING_BASE, 32'd0, 32'hFFFF_FFE0, "RING_BASE[0] kept");
  add_op(ops, REG_OP_EXPECT, REG_LOG_BASE, 32'd0, 32'hFFFF_FFF0, "LOG_BASE kept");
  add_op(ops, REG_OP_EXPECT, REG_RING_CTRL, 32'd0, 32'h0000_0100, "RING_CTRL[0] not enabled");

  // Scheduler values and their refusals
  add_op(ops, REG_OP_REFUSED, REG_PROGRESS_TIMEOUT, 32'd1023, '1, "PROGRESS_TIMEOUT below 1,024");
  add_op(ops, REG_OP_EXPECT, REG_PROGRESS_TIMEOUT, 32'd1024, 32'h0000_FFFF, "PROGRESS_TIMEOUT");
  add_op(ops, REG_OP_WRITE, REG_PROGRESS_TIMEOUT, 32'd1024, '1, "PROGRESS_TIMEOUT");
  add_op(ops, REG_OP_EXPECT, REG_PROGRESS_TIMEOUT, 32'd1024, 32'h0000_FFFF, "PROGRESS_TIMEOUT");
  add_op(ops, REG_OP_WRITE, REG_PROGRESS_TIMEOUT, 32'd65535, '1, "PROGRESS_TIMEOUT");
  add_op(ops, REG_OP_EXPECT, REG_PROGRESS_TIMEOUT, 32'd65535, 32'h0000_FFFF, "PROGRESS_TIMEOUT");
  add_op(ops, REG_OP_WRITE, REG_PROGRESS_TIMEOUT, 32'd1024, '1, "PROGRESS_TIMEOUT");
  add_op(ops, REG_OP_WRITE, REG_POWER_BUDGET, 32'h0000_0ABC, '1, "POWER_BUDGET");
  add_op(ops, REG_OP_EXPECT, REG_POWER_BUDGET, 32'h0000_0ABC, 32'h0000_0FFF, "POWER_BUDGET");
  add_op(ops, REG_OP_WRITE, REG_POWER_BUDGET, 32'd4095, '1, "POWER_BUDGET");
  add_op(ops, REG_OP_WRITE, REG_JOB_TIMEOUT, 32'hDEAD_BEEF, '1, "JOB_TIMEOUT");
  add_op(ops, REG_OP_EXPECT, REG_JOB_TIMEOUT, 32'hDEAD_BEEF, 32'hFFFF_FFFF, "JOB_TIMEOUT");
  add_op(ops, REG_OP_WRITE, REG_JOB_TIMEOUT, 32'd0, '1, "JOB_TIMEOUT");
  add_op(ops, REG_OP_REFUSED, REG_HOST_WEIGHT, 32'd0, '1, "HOST_WEIGHT of 0");
  add_op(ops, REG_OP_EXPECT, REG_HOST_WEIGHT, 32'd1, 32'h0000_000F, "HOST_WEIGHT");
  add_op(ops, REG_OP_WRITE, REG_HOST_WEIGHT, 32'd15, '1, "HOST_WEIGHT");
  add_op(ops, REG_OP_EXPECT, REG_HOST_WEIGHT, 32'd15, 32'h0000_000F, "HOST_WEIGHT");
  add_op(ops, REG_OP_WRITE, REG_HOST_WEIGHT, 32'd1, '1, "HOST_WEIGHT");
  for (int c = 0; c < Clusters; c++) begin
    weight  = REG_CL_WEIGHT + 12'(4 * c);
    control = REG_CL_CTRL + 12'(4 * c);
    add_op(ops, REG_OP_REFUSED, weight, 32'd0, '1, $sformatf("CL_WEIGHT[%0d] of 0", c));
    add_op(ops, REG_OP_EXPECT, weight, 32'd1, 32'h0000_000F, $sformatf("CL_WEIGHT[%0d]", c));
    add_op(ops, REG_OP_WRITE, weight, 32'(c % 14 + 2), '1, $sformatf("CL_WEIGHT[%0d]", c));
    add_op(ops, REG_OP_EXPECT, weight, 32'(c % 14 + 2), 32'h0000_000F,
           $sformatf("CL_WEIGHT[%0d]", c));
    add_op(ops, REG_OP_REFUSED, control, 32'h3, '1, $sformatf("CL_CTRL[%0d] both bits", c));
    add_op(ops, REG_OP_REFUSED, control, 32'h1, '1,
           $sformatf("CL_CTRL[%0d] release while ACTIVE", c));
    add_op(ops, REG_OP_EXPECT, control, 32'd0, 32'h0000_3FF7, $sformatf("CL_CTRL[%0d]", c));
  end
  add_op(ops, REG_OP_EXPECT, REG_FENCE_STATUS, 32'd0, 32'hFFFF_FFFF, "FENCE_STATUS");

  // Ring registers
  add_op(ops, REG_OP_REFUSED, REG_RING_SIZE, 32'd1, '1, "RING_SIZE[0] of 1");
  add_op(ops, REG_OP_REFUSED, REG_RING_SIZE, 32'd0, '1, "RING_SIZE[0] of 0");
  add_op(ops, REG_OP_REFUSED, REG_RING_SIZE, 32'd257, '1, "RING_SIZE[0] of 257");
  add_op(ops, REG_OP_EXPECT, REG_RING_SIZE, 32'd2, 32'h0000_01FF, "RING_SIZE[0]");
  add_op(ops, REG_OP_WRITE, REG_RING_SIZE, 32'd256, '1, "RING_SIZE[0]");
  add_op(ops, REG_OP_EXPECT, REG_RING_SIZE, 32'd256, 32'h0000_01FF, "RING_SIZE[0]");
  add_op(ops, REG_OP_WRITE, REG_RING_TAIL, 32'd255, '1, "RING_TAIL[0]");
  add_op(ops, REG_OP_EXPECT, REG_RING_TAIL, 32'd255, 32'h0000_00FF, "RING_TAIL[0]");
  add_op(ops, REG_OP_WRITE, REG_RING_SIZE, 32'd4, '1, "RING_SIZE[0]");
  add_op(ops, REG_OP_EXPECT, REG_RING_TAIL, 32'd0, 32'h0000_00FF, "RING_TAIL[0] after RING_SIZE");
  add_op(ops, REG_OP_REFUSED, REG_RING_TAIL, 32'd4, '1, "RING_TAIL[0] at RING_SIZE");
  add_op(ops, REG_OP_WRITE, REG_RING_TAIL, 32'd3, '1, "RING_TAIL[0]");
  add_op(ops, REG_OP_EXPECT, REG_RING_TAIL, 32'd3, 32'h0000_00FF, "RING_TAIL[0]");
  add_op(ops, REG_OP_WRITE, REG_RING_SIZE, 32'd4, '1, "RING_SIZE[0]");
  add_op(ops, REG_OP_EXPECT, REG_RING_TAIL, 32'd0, 32'h0000_00FF, "RING_TAIL[0] after RING_SIZE");
  add_op(ops, REG_OP_WRITE, REG_RING_BASE, 32'h0004_0020, '1, "RING_BASE[0]");
  add_op(ops, REG_OP_EXPECT, REG_RING_BASE, 32'h0004_0020, 32'hFFFF_FFE0, "RING_BASE[0]");

  // An empty enabled ring fetches nothing and refuses base and size
  add_op(ops, REG_OP_WRITE, REG_RING_CTRL, 32'h1, '1, "RING_CTRL[0] enable");
  add_op(ops, REG_OP_EXPECT, REG_RING_CTRL, 32'h0000_0100, 32'h01FF_FFFF, "RING_CTRL[0] enabled");
  add_op(ops, REG_OP_REFUSED, REG_RING_BASE, 32'h0004_0040, '1, "RING_BASE[0] while enabled");
  add_op(ops, REG_OP_REFUSED, REG_RING_SIZE, 32'd8, '1, "RING_SIZE[0] while enabled");
  add_op(ops, REG_OP_EXPECT, REG_RING_BASE, 32'h0004_0020, 32'hFFFF_FFE0, "RING_BASE[0]");
  add_op(ops, REG_OP_EXPECT, REG_RING_SIZE, 32'd4, 32'h0000_01FF, "RING_SIZE[0]");
  add_op(ops, REG_OP_WRITE, REG_RING_CTRL, 32'h2, '1, "RING_CTRL[0] disable");
  add_op(ops, REG_OP_EXPECT, REG_RING_CTRL, 32'd0, 32'h01FF_FFFF, "RING_CTRL[0] disabled");
  add_op(ops, REG_OP_WRITE, REG_RING_SIZE, 32'd8, '1, "RING_SIZE[0]");
  add_op(ops, REG_OP_EXPECT, REG_RING_SIZE, 32'd8, 32'h0000_01FF, "RING_SIZE[0]");
  add_op(ops, REG_OP_IDLE, '0, 32'd300);

  // Log registers
  add_op(ops, REG_OP_WRITE, REG_LOG_BASE, 32'h0004_1230, '1, "LOG_BASE");
  add_op(ops, REG_OP_EXPECT, REG_LOG_BASE, 32'h0004_1230, 32'hFFFF_FFF0, "LOG_BASE");
  add_op(ops, REG_OP_WRITE, REG_LOG_SIZE, 32'd8, '1, "LOG_SIZE");
  add_op(ops, REG_OP_EXPECT, REG_LOG_SIZE, 32'd8, 32'h0000_FFFF, "LOG_SIZE");
  add_op(ops, REG_OP_REFUSED, REG_LOG_HEAD, 32'd8, '1, "LOG_HEAD at LOG_SIZE");
  add_op(ops, REG_OP_WRITE, REG_LOG_HEAD, 32'd7, '1, "LOG_HEAD");
  add_op(ops, REG_OP_EXPECT, REG_LOG_HEAD, 32'd7, 32'h0000_FFFF, "LOG_HEAD");
  add_op(ops, REG_OP_WRITE, REG_LOG_SIZE, 32'd8, '1, "LOG_SIZE");
  add_op(ops, REG_OP_EXPECT, REG_LOG_HEAD, 32'd0, 32'h0000_FFFF, "LOG_HEAD after LOG_SIZE");
  add_op(ops, REG_OP_EXPECT, REG_LOG_TAIL, 32'd0, 32'h0000_FFFF, "LOG_TAIL after LOG_SIZE");

  // Read-only registers keep their values, whatever the answer
  add_op(ops, REG_OP_ANY_WRITE, REG_PDMA_STATUS, 32'hFFFF_FFFF, '1, "PDMA_STATUS");
  add_op(ops, REG_OP_ANY_WRITE, REG_LOG_TAIL, 32'h0000_0005, '1, "LOG_TAIL");
  add_op(ops, REG_OP_ANY_WRITE, REG_JOB_STATUS, 32'hFFFF_FFFF, '1, "JOB_STATUS");
  add_op(ops, REG_OP_EXPECT, REG_PDMA_STATUS, 32'd0, 32'h003F_1F1F, "PDMA_STATUS after a write");
  add_op(ops, REG_OP_EXPECT, REG_LOG_TAIL, 32'd0, 32'h0000_FFFF, "LOG_TAIL after a write");
  add_op(ops, REG_OP_EXPECT, REG_JOB_STATUS, 32'd0, 32'h1F1F_1FFF, "JOB_STATUS after a write");
  add_op(ops, REG_OP_WRITE, REG_PDMA_CTRL, 32'h1, '1, "PDMA_CTRL clear");
  add_op(ops, REG_OP_EXPECT, REG_PDMA_COUNTS, 32'd0, 32'h00FF_FFFF, "PDMA_COUNTS after the clear");

  // Unmapped addresses of the scheduler's and the DMA's windows
  add_op(ops, REG_OP_UNMAPPED, 12'h624, '0, '1, "0x624");
  add_op(ops, REG_OP_UNMAPPED, 12'h6FC, '0, '1, "0x6FC");
  add_op(ops, REG_OP_REFUSED, 12'h640, 32'h1, '1, "0x640");
  for (int c = Clusters; c < int'(MaxClusters); c += 5) begin
    regs = 12'(RingRegStride * c);
    add_op(ops, REG_OP_UNMAPPED, REG_RING_BASE + regs, '0, '1, $sformatf("RING_BASE[%0d]", c));
    add_op(ops, REG_OP_UNMAPPED, REG_RING_CTRL + regs, '0, '1, $sformatf("RING_CTRL[%0d]", c));
    add_op(ops, REG_OP_REFUSED, REG_RING_SIZE + regs, 32'd4, '1, $sformatf("RING_SIZE[%0d]", c));
    add_op(ops, REG_OP_UNMAPPED, REG_CL_CTRL + 12'(4 * c), '0, '1, $sformatf("CL_CTRL[%0d]", c));
  end
  add_op(ops, REG_OP_UNMAPPED, 12'h500, '0, '1, "0x500");
  add_op(ops, REG_OP_UNMAPPED, 12'h128, '0, '1, "0x128");
  add_op(ops, REG_OP_ANY_WRITE, REG_SLOT_IDLE, 32'hFFFF_FFFF, '1, "SLOT_IDLE");
  add_op(ops, REG_OP_EXPECT, REG_SLOT_IDLE, 32'd0, 32'hFFFF_0000, "SLOT_IDLE upper bits");
  add_op(ops, REG_OP_EXPECT, REG_JOB_STATUS, 32'd0, 32'h1F1F_1FFF, "JOB_STATUS at the end");
  run_reg_ops(ops);
endtask

// ============================================================================
// One job passing, one failing, and the ring's stop bit
// ============================================================================

task automatic test_one();
  hw_ref_job   job;
  hw_ref_job   held;
  int unsigned cluster;
  logic [31:0] value;

  cluster = $urandom_range(Clusters - 1, 0);
  job_setup();
  ring_ctrl(cluster, 32'h1);

  // Passing job with the end interrupt, seen running on the way
  set_chains(cluster, chain_length[cluster], 60);
  job = plan_job(cluster, 6, 200, 1'b1);
  post(cluster);
  shift_mark();
  wait_shifting(cluster, 1);
  expect_job_status(200, 1, 0);
  reg_expect(REG_CL_CTRL + 12'(4 * cluster), 32'h0000_2000, 32'h0000_3000,
             "CL_CTRL job state while the job runs");
  reg_expect(REG_RING_CTRL + 12'(RingRegStride * cluster), 32'h0000_0500, 32'h0000_07FF,
             "RING_CTRL while the job runs");
  check(!job_ended(job), "job ended before its state was read");
  wait_jobs(cluster, 1);
  repeat (20) @(posedge clk);
  check(irq === 1'b1, "irq_o low after a job that asks for its interrupt");
  check_ends(cluster);
  check_log();
  check_chains(cluster);
  check_irq();
  repeat (4) @(posedge clk);
  check(irq === 1'b0, "irq_o high after the job interrupt was cleared");

  // Failing job: capture faults in two patterns, and a pattern whose every
  // compared bit fails
  set_chains(cluster, chain_length[cluster], 100);
  job = plan_job(cluster, 8, 200);
  plant_capture_fault(job, 1, 3, 0);
  plant_capture_fault(job, 1, 12, chain_length[cluster] - 1);
  plant_capture_fault(job, 4, 15, chain_length[cluster] / 2);
  job.fail_pattern(7);
  post(cluster);
  wait_jobs(cluster, 1);
  check_ends(cluster);
  check_log();
  check_chains(cluster);
  check_irq();

  // A host SCAN packet for the cluster waits until the job has ended, so
  // the job keeps its scan run
  set_chains(cluster, chain_length[cluster], 40);
  job = plan_job(cluster, 10, 200);
  job.flip_expected(9, 0, 0);
  post(cluster);
  shift_mark();
  wait_shifting(cluster, 8);
  fork
    end_run(cluster);
  join_none
  repeat (60) @(posedge clk);
  reg_read(REG_INJ_STATUS, value, "INJ_STATUS");
  check(value[0] && !job_ended(job),
        $sformatf("INJ_STATUS %08h while the job runs: host SCAN packet not pending", value));
  wait_jobs(cluster, 1);
  wait (step_returns == step_calls);
  check_ends(cluster);
  check_log();

  // A job with the stop bit holds back the next one until a restart
  set_chains(cluster, chain_length[cluster], 100);
  job  = plan_job(cluster, 3, 100, 1'b1, 1'b1);
  held = plan_job(cluster, 4, 100);
  held.flip_expected(2, 5, 1);
  post(cluster, 2);
  wait_jobs(cluster, 1);
  repeat (1500) @(posedge clk);
  check(!job_ended(held), "job after a stop bit ran without a restart");
  check_ends(cluster);
  ring_ctrl(cluster, 32'h4);
  wait_jobs(cluster, 1);
  check_all();
  check_chains(cluster);

  // The longest chain, at a cost equal to the whole budget
  set_chains(cluster, MaxChainLength, 100);
  job = plan_job(cluster, 1, 4095, 1'b1);
  job.flip_expected(0, 7, MaxChainLength - 1);
  post(cluster);
  wait_jobs(cluster, 1);
  check_all();
  check_chains(cluster);
endtask

// ============================================================================
// Every cluster at once, several jobs a ring
// ============================================================================

task automatic test_all();
  hw_ref_job   job;
  int unsigned patterns;

  job_setup(64, 8);
  reg_write(REG_PDMA_CTRL, 32'h1, "PDMA_CTRL clear");
  mem_setting(MEM_CLEAR_COUNTERS, 0);
  axi_clear_max();
  // Chains of 16 cells, and of 1, 7 and 13, whose packets cause other
  // numbers of results
  for (int c = 0; c < Clusters; c++) set_chains(c, (c % 4 == 0) ? 16 : 6 * (c % 4) - 5, 100);
  for (int c = 0; c < Clusters; c++) begin
    for (int j = 0; j < 4; j++) begin
      patterns = $urandom_range(14, 8);
      job = plan_job(c, patterns, $urandom_range(900, 100), (j == 3));
      case ((c + j) % 3)
        0: ;
        1: begin
          plant_capture_fault(job, $urandom_range(patterns - 1, 0), $urandom_range(15, 0),
                              $urandom_range(chain_length[c] - 1, 0));
          plant_capture_fault(job, patterns - 1, $urandom_range(15, 0), 0);
        end
        default: job.flip_expected($urandom_range(patterns - 1, 0), $urandom_range(15, 0),
                                   $urandom_range(chain_length[c] - 1, 0));
      endcase
    end
    post(c, 4);
  end
  enable_all();
  wait_all();
  check_all();
  for (int c = 0; c < Clusters; c++) check_chains(c);
  measure_reads("with every cluster admitted");
endtask

// ============================================================================
// One ring's queue never holds back another's jobs
// ============================================================================

task automatic test_ring_isolation();
  hw_ref_job       busy[$];
  hw_ref_job       others[MaxClusters];
  hw_ref_job       late;
  logic [31:0]     value;
  longint unsigned start;

  job_setup(64, 4);
  set_chains(0, 16, 50);

  // Cluster 0 holds three long jobs, the most its ring of 4 takes
  for (int j = 0; j < 3; j++) begin
    busy.push_back(plan_job(0, 16, 300, 1'b0));
    if (j == 1) busy[j].flip_expected(3, 9, 4);
  end
  post(0, 3);
  ring_ctrl(0, 32'h1);
  shift_mark();
  wait_shifting(0, 1);

  // Every other cluster gets one job while cluster 0's queue is full
  for (int c = 1; c < Clusters; c++) begin
    others[c] = plan_job(c, 5, 300);
    if (c == 2) others[c].flip_expected(0, 1, 0);
    post(c);
    ring_ctrl(c, 32'h1);
  end
  for (int c = 1; c < Clusters; c++) wait_jobs(c, 1);
  for (int c = 1; c < Clusters; c++) begin
    check(first_shift_cycle[c] < job_end(busy[1]),
          $sformatf("cluster %0d started shifting at %0d, after cluster 0's second job ended at %0d",
                    c, first_shift_cycle[c], job_end(busy[1])));
    check(job_end(others[c]) < job_end(busy[2]),
          $sformatf("cluster %0d's job ended at %0d, after cluster 0's third queued job at %0d",
                    c, job_end(others[c]), job_end(busy[2])));
  end

  // More jobs for cluster 0 as its head moves on, wrapping the ring
  wait_jobs(0, 1);
  check_ends(0);
  busy.push_back(plan_job(0, 6, 300));
  post(0);
  wait_jobs(0, 2);
  check_ends(0);
  busy.push_back(plan_job(0, 16, 300));
  busy[4].flip_expected(5, 0, 2);
  post(0);
  wait_jobs(0, 1);
  check_ends(0);

  // Disabled while its last posted job runs: that job ends, and a job
  // posted meanwhile is not fetched until the ring is enabled again
  start = cycle;
  while (!data_reads.exists(job_number(busy[4])) && cycle - start < 5_000) @(posedge clk);
  check(!job_ended(busy[4]), "job ended before the disable could meet it");
  ring_ctrl(0, 32'h2);
  late = plan_job(0, 4, 300);
  post(0);
  wait_jobs(0, 1);
  repeat (1500) @(posedge clk);
  check(!job_ended(late), "job ran on a disabled ring");
  check(!desc_reads.exists(job_number(late)), "descriptor fetched from a disabled ring");
  reg_read(REG_RING_CTRL, value, "RING_CTRL[0]");
  check(value[8] == 1'b0 && value[10] == 1'b0,
        $sformatf("RING_CTRL[0] %08h: enabled or job in progress after the disable", value));
  check_ends(0);
  ring_ctrl(0, 32'h1);
  wait_all();
  check_all();
endtask

// ============================================================================
// Admission under the power budget
// ============================================================================

// Oldest ready first: a younger job that would fit waits behind an older
// one that does not. A job above the budget ends at once and blocks nothing.
task automatic test_budget();
  hw_ref_job   first;
  hw_ref_job   waiting;
  hw_ref_job   fits;
  hw_ref_job   over;
  int unsigned states[MaxClusters];

  job_setup(64, 4);
  reg_write(REG_POWER_BUDGET, 32'd100, "POWER_BUDGET");
  set_chains(0, 16, 30);
  enable_all();

  first = plan_job(0, 30, 60, 1'b1);
  post(0);
  shift_mark();
  wait_shifting(0, 1);
  expect_job_status(60, 1, 0);

  // Over the budget: ended at once while cluster 0 still runs
  over = plan_job(3 % Clusters, 4, 150);
  over.expect_error(JOB_CAUSE_OVER_BUDGET, JOB_END_NONE);
  post(3 % Clusters);
  wait_jobs(3 % Clusters, 1, 5_000);
  check(!job_ended(first), "over-budget job ended only after the admitted job");

  // Cluster 1 does not fit, and cluster 2 would but is younger
  waiting = plan_job(1, 6, 50);
  waiting.flip_expected(2, 7, 3);
  post(1);
  wait_ready_count(1);
  fits = plan_job(2, 6, 30);
  post(2);
  wait_ready_count(2);
  expect_job_status(60, 1, 2);
  states = '{default: 0};
  states[0] = JOB_ADMITTED;
  states[1] = JOB_READY;
  states[2] = JOB_READY;
  expect_job_states(states);
  check(!job_ended(first), "admitted job ended before the ready jobs were seen");

  wait_all();
  check(first_shift_cycle[1] > last_shift_cycle[0],
        $sformatf("cluster 1 shifted at %0d, before cluster 0's last shift at %0d",
                  first_shift_cycle[1], last_shift_cycle[0]));
  check(first_shift_cycle[2] > last_shift_cycle[0],
        $sformatf("younger cluster 2 shifted at %0d, before cluster 0's last shift at %0d",
                  first_shift_cycle[2], last_shift_cycle[0]));
  check(!shift_seen[3 % Clusters], "over-budget job shifted");
  check_all();
endtask

// A lower budget ends the ready jobs above it, lets the admitted job run on,
// and holds the others until enough cost is released
task automatic test_budget_lower();
  hw_ref_job   running;
  hw_ref_job   wide;
  hw_ref_job   narrow;
  hw_ref_job   over;
  int unsigned states[MaxClusters];

  job_setup(64, 4);
  reg_write(REG_POWER_BUDGET, 32'd200, "POWER_BUDGET");
  set_chains(0, 16, 25);
  set_chains(1, 12, 60);
  enable_all();

  running = plan_job(0, 32, 150);
  running.flip_expected(10, 2, 2);
  post(0);
  shift_mark();
  wait_shifting(0, 1);

  wide = plan_job(1, 8, 100, 1'b1);
  post(1);
  wait_ready_count(1);
  narrow = plan_job(2, 5, 40);
  post(2);
  wait_ready_count(2);
  over = plan_job(3 % Clusters, 5, 130);
  over.expect_error(JOB_CAUSE_OVER_BUDGET, JOB_END_NONE);
  post(3 % Clusters);
  wait_ready_count(3);
  expect_job_status(150, 1, 3);

  // The budget falls below the admitted cost
  reg_write(REG_POWER_BUDGET, 32'd120, "POWER_BUDGET");
  wait_jobs(3 % Clusters, 1, 2_000);
  check(!job_ended(running), "admitted job ended when the budget fell");
  expect_job_status(150, 1, 2);
  states = '{default: 0};
  states[0] = JOB_ADMITTED;
  states[1] = JOB_READY;
  states[2] = JOB_READY;
  expect_job_states(states);
  check(!job_ended(running), "admitted job ended before the ready jobs were seen");

  wait_all();
  check(first_shift_cycle[1] > last_shift_cycle[0],
        $sformatf("cluster 1 shifted at %0d, before cluster 0's last shift at %0d",
                  first_shift_cycle[1], last_shift_cycle[0]));
  check(first_shift_cycle[2] > last_shift_cycle[1],
        $sformatf("cluster 2 shifted at %0d, before cluster 1's last shift at %0d, over the new budget",
                  first_shift_cycle[2], last_shift_cycle[1]));
  check_all();
endtask

// ============================================================================
// Jobs of a fenced cluster
// ============================================================================

task automatic wait_fence_state(input int unsigned cluster, input fence_state_e state,
                                input longint unsigned limit = 20_000);
  logic [31:0]     value;
  longint unsigned start;
  start = cycle;
  forever begin
    reg_read(REG_CL_CTRL + 12'(4 * cluster), value, $sformatf("CL_CTRL[%0d]", cluster));
    if (value[1:0] == state || cycle - start > limit) break;
    repeat (20) @(posedge clk);
  end
  check(value[1:0] == state, $sformatf("CL_CTRL[%0d] %08h, want state %s", cluster, value,
                                       state.name()));
endtask

// Host fence, then the fence interrupt and status
task automatic do_fence(input int unsigned cluster);
  logic [31:0] value;
  reg_write(REG_CL_CTRL + 12'(4 * cluster), 32'h2, $sformatf("CL_CTRL[%0d] fence", cluster));
  wait_fence_state(cluster, FENCE_FENCED);
  reg_expect(REG_CL_CTRL + 12'(4 * cluster), 32'h0000_0082, 32'h0000_00F7,
             $sformatf("CL_CTRL[%0d] fenced by the host", cluster));
  reg_read(REG_IRQ_STATUS, value, "IRQ_STATUS");
  check(value[IRQ_FENCE], $sformatf("fence interrupt not set, IRQ_STATUS %08h", value));
  reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_FENCE, "IRQ_STATUS clear");
endtask

// Release, which waits for power good and the loaded repair chain
task automatic do_release(input int unsigned cluster);
  reg_write(REG_CL_CTRL + 12'(4 * cluster), 32'h1, $sformatf("CL_CTRL[%0d] release", cluster));
  wait_fence_state(cluster, FENCE_ACTIVE);
  reg_expect(REG_CL_CTRL + 12'(4 * cluster), 32'h0, 32'h0000_0FF7,
             $sformatf("CL_CTRL[%0d] after the release", cluster));
endtask

task automatic do_wait_chain_loaded(input int unsigned cluster, input longint unsigned limit);
  logic [31:0]     value;
  longint unsigned start;
  start = cycle;
  forever begin
    reg_read(REG_CL_STATUS + 12'(4 * cluster), value, $sformatf("CL_STATUS[%0d]", cluster));
    if (value[12] || cycle - start > limit) break;
    repeat (100) @(posedge clk);
  end
  check(value[12], $sformatf("CL_STATUS[%0d] %08h: repair chain not loaded", cluster, value));
endtask

task automatic test_fenced();
  hw_ref_job   job;
  hw_ref_job   fenced_jobs[$];
  hw_ref_job   others[MaxClusters];
  int unsigned target;
  int unsigned running;

  target  = 1;
  running = Clusters - 1;
  job_setup(64, 8);
  wait_chain_loaded(target);
  wait_chain_loaded(running);
  reg_write(REG_POWER_BUDGET, 32'd1000, "POWER_BUDGET");

  // Jobs queued for a cluster the host has fenced end FENCED at once, and
  // the others are admitted past them
  host_fence(target);
  for (int j = 0; j < 2; j++) begin
    job = plan_job(target, 6, 900, (j == 1));
    job.expect_fenced(1'b0);
    fenced_jobs.push_back(job);
  end
  post(target, 2);
  ring_ctrl(target, 32'h1);
  for (int c = 0; c < Clusters; c++) begin
    if (c == int'(target)) continue;
    others[c] = plan_job(c, 6, 300);
    if (c == 0) others[c].flip_expected(4, 4, 4);
    post(c);
    ring_ctrl(c, 32'h1);
  end
  wait_all();
  check_all(32'h1 << target);

  // After the release the cluster runs a job again
  host_release(target);
  job = plan_job(target, 5, 900, 1'b1);
  job.flip_expected(1, 2, 3);
  post(target);
  wait_jobs(target, 1);
  check_all();

  // A job whose cluster is fenced while it runs ends FENCED with the
  // results that arrived
  set_chains(running, 16, 25);
  job = plan_job(running, 24, 500);
  job.expect_fenced(1'b1);
  job.flip_expected(0, 3, 3);
  job.flip_expected(12, 3, 3);
  job.flip_expected(23, 3, 3);
  post(running);
  shift_mark();
  wait_shifting(running, 60);
  host_fence(running);
  wait_jobs(running, 1, 20_000);
  check_all(32'h1 << running);
  host_release(running);
  set_chains(running, 10, 100);
  job = plan_job(running, 5, 500);
  job.flip_expected(4, 0, 9);
  post(running);
  wait_jobs(running, 1);
  check_all();
  check_chains(running);
endtask

// ============================================================================
// Log ring overflow and sequence numbers
// ============================================================================

task automatic test_log_overflow();
  hw_ref_job   job;
  int unsigned cluster;
  logic [31:0] value;

  cluster = $urandom_range(Clusters - 1, 0);
  job_setup(4, 8);
  ring_ctrl(cluster, 32'h1);

  // Eight failing results into a ring of 4: three written, five dropped
  job = plan_job(cluster, 10, 100);
  for (int p = 1; p < 9; p++) job.flip_expected(p, p, 0);
  post(cluster);
  wait_jobs(cluster, 1);
  check_ends(cluster);
  reg_read(REG_PDMA_STATUS, value, "PDMA_STATUS");
  check(value[24], $sformatf("PDMA_STATUS %08h: log ring full not shown", value));
  check_log();
  reg_read(REG_PDMA_STATUS, value, "PDMA_STATUS");
  check(!value[24], $sformatf("PDMA_STATUS %08h: log ring full after LOG_HEAD moved", value));

  // Two more, wrapping the ring, with sequence numbers past the dropped ones
  job = plan_job(cluster, 6, 100);
  job.flip_expected(0, 15, 1);
  job.flip_expected(5, 14, 2);
  post(cluster);
  wait_jobs(cluster, 1);
  check_ends(cluster);
  check_log();

  // A ring of one record drops every record
  program_log(log.base + 32'h100, 1);
  job = plan_job(cluster, 5, 100);
  job.flip_expected(1, 0, 0);
  job.flip_expected(3, 0, 0);
  post(cluster);
  wait_jobs(cluster, 1);
  check_ends(cluster);
  check_log();

  // A fresh ring, then the clear of PDMA_CTRL resets the drop count
  program_log(log.base + 32'h200, 16);
  job = plan_job(cluster, 7, 100, 1'b1);
  job.fail_pattern(0);
  job.fail_pattern(6);
  job.flip_expected(3, 8, 0);
  post(cluster);
  wait_jobs(cluster, 1);
  check_ends(cluster);
  check_log();
  reg_write(REG_PDMA_CTRL, 32'h1, "PDMA_CTRL clear");
  log.dropped = 0;
  counts_cleared();
  reg_expect(REG_LOG_DROPPED, 32'h0, 32'h0000_FFFF, "LOG_DROPPED after the clear");
  check_all();
endtask

// ============================================================================
// Random jobs
// ============================================================================

// Rounds of random jobs on every cluster, with random memory timing, budget,
// chain lengths and failures. The last job of a ring may carry the stop bit
// or a cost above the budget, and the ring is restarted after the round.
task automatic test_random();
  hw_ref_job   job;
  int unsigned budget;
  int unsigned jobs;
  int unsigned patterns;
  int unsigned latency;
  int unsigned ending;

  job_setup(128, 8);
  enable_all();
  for (int round = 0; round < 4; round++) begin
    case ($urandom_range(2, 0))
      0:       latency = $urandom_range(4, 1);
      1:       latency = $urandom_range(40, 10);
      default: latency = $urandom_range(160, 60);
    endcase
    mem_setting(MEM_READ_LATENCY, latency);
    mem_setting(MEM_READY_CHANCE, $urandom_range(100, 30));
    budget = $urandom_range(4095, 600);
    reg_write(REG_POWER_BUDGET, 32'(budget), "POWER_BUDGET");
    note($sformatf("round %0d: read latency %0d, budget %0d", round, latency, budget));
    for (int c = 0; c < Clusters; c++) begin
      set_chains(c, ($urandom_range(9, 0) == 0) ? $urandom_range(160, 40) : $urandom_range(20, 1),
                 $urandom_range(100, 50));
      jobs = $urandom_range(3, 1);
      for (int j = 0; j < int'(jobs); j++) begin
        patterns = $urandom_range(10, 1);
        ending   = (j == int'(jobs) - 1) ? $urandom_range(5, 0) : 5;
        if (ending == 0 && budget == 4095) ending = 5;
        job = plan_job(c, patterns, (ending == 0) ? $urandom_range(4095, budget + 1) :
                       $urandom_range(budget / 2, 1), 1'($urandom_range(1, 0)), ending == 1);
        if (ending == 0) job.expect_error(JOB_CAUSE_OVER_BUDGET, JOB_END_NONE);
        if ($urandom_range(1, 0) == 1) begin
          job.flip_expected($urandom_range(patterns - 1, 0), $urandom_range(15, 0),
                            $urandom_range(chain_length[c] - 1, 0));
        end
        if ($urandom_range(3, 0) == 0) job.fail_pattern($urandom_range(patterns - 1, 0));
      end
      post(c, jobs);
    end
    wait_all();
    check_all();
    for (int c = 0; c < Clusters; c++) begin
      if (ring_stopped[c]) ring_ctrl(c, 32'h4);
    end
  end
endtask
