// ============================================================================
// tb_job_host.svh  Register accesses and memory calls through processes
// ============================================================================

// Each model (hosts and memory) and the checked register access are driven
// from one process, as in the other top-level testbenches, so that Verilator
// expands their tasks once. A caller hands over a request and waits.

typedef enum int unsigned {
  ACCESS_OK,
  ACCESS_ERROR,
  ACCESS_DENIED,
  ACCESS_ABORTED,
  ACCESS_BUSY
} access_e;

// Expected answer of a checked access
typedef enum int unsigned {
  EXPECT_OK,
  EXPECT_NO_LOCK,
  EXPECT_REFUSED,
  EXPECT_ANY
} access_expect_e;

int unsigned accesses[3];

task automatic host_access(input host_e host, input bit write, input logic [11:0] addr,
                           input logic [31:0] wdata, output logic [31:0] rdata,
                           output access_e result);
  accesses[host]++;
  if (host == HOST_APB) begin
    logic error;
    apb_transfer(write, addr, write ? wdata : '0, write ? 4'hF : 4'h0, rdata, error);
    result = (error === 1'b0) ? ACCESS_OK : ACCESS_ERROR;
  end else begin
    jtag_status_e status;
    jtag_fabric_start(write, addr, wdata);
    jtag_fabric_wait(status, rdata);
    case (status)
      JTAG_OK:      result = ACCESS_OK;
      JTAG_DENIED:  result = ACCESS_DENIED;
      JTAG_ERROR:   result = ACCESS_ERROR;
      JTAG_ABORTED: result = ACCESS_ABORTED;
      default:      result = ACCESS_BUSY;
    endcase
  end
endtask

function automatic string host_name(host_e host);
  return (host == HOST_JTAG) ? "JTAG" : "APB";
endfunction

// ============================================================================
// Checked register access
// ============================================================================

access_expect_e access_expect;
host_e          access_host;
bit             access_write;
logic [11:0]    access_addr;
logic [31:0]    access_wdata;
logic [31:0]    access_rdata;
access_e        access_result;
string          access_what;
int unsigned    access_calls = 0;
int unsigned    access_returns = 0;

initial begin : access_process
  bit good;
  forever begin
    wait (access_calls != access_returns);
    host_access(access_host, access_write, access_addr, access_wdata, access_rdata,
                access_result);
    case (access_expect)
      EXPECT_OK: good = (access_result == ACCESS_OK);
      // A write by a host without the lock: PSLVERR on APB, DENIED on JTAG
      EXPECT_NO_LOCK:
      good = (access_result == ((access_host == HOST_JTAG) ? ACCESS_DENIED : ACCESS_ERROR));
      // A write the unit refuses, or an unmapped address
      EXPECT_REFUSED: good = (access_result == ACCESS_ERROR || access_result == ACCESS_DENIED);
      default: good = 1'b1;
    endcase
    check(good, $sformatf("%s %s %03h %s: %s, want %s", host_name(access_host),
                          access_write ? "write" : "read", access_addr, access_what,
                          access_result.name(), access_expect.name()));
    access_returns++;
  end
end

task automatic checked_access(input access_expect_e expect_kind, input host_e host,
                              input bit write, input logic [11:0] addr,
                              input logic [31:0] wdata, output logic [31:0] rdata,
                              input string what);
  int unsigned ticket;
  while (access_returns != access_calls) wait (access_returns == access_calls);
  access_expect = expect_kind;
  access_host   = host;
  access_write  = write;
  access_addr   = addr;
  access_wdata  = wdata;
  access_what   = what;
  ticket        = ++access_calls;
  wait (access_returns >= ticket);
  rdata = access_rdata;
endtask

task automatic reg_write(input logic [11:0] addr, input logic [31:0] wdata,
                         input string what = "", input host_e host = HOST_APB);
  logic [31:0] unused_rdata;
  checked_access(EXPECT_OK, host, 1'b1, addr, wdata, unused_rdata, what);
endtask

task automatic reg_read(input logic [11:0] addr, output logic [31:0] rdata,
                        input string what = "", input host_e host = HOST_APB);
  checked_access(EXPECT_OK, host, 1'b0, addr, '0, rdata, what);
endtask

task automatic reg_write_refused(input logic [11:0] addr, input logic [31:0] wdata,
                                 input string what = "", input host_e host = HOST_APB);
  logic [31:0] unused_rdata;
  checked_access(EXPECT_REFUSED, host, 1'b1, addr, wdata, unused_rdata, what);
endtask

task automatic reg_read_unmapped(input logic [11:0] addr, input string what = "",
                                 input host_e host = HOST_APB);
  logic [31:0] unused_rdata;
  checked_access(EXPECT_REFUSED, host, 1'b0, addr, '0, unused_rdata, what);
endtask

task automatic reg_write_no_lock(input logic [11:0] addr, input logic [31:0] wdata,
                                 input string what, input host_e host);
  logic [31:0] unused_rdata;
  checked_access(EXPECT_NO_LOCK, host, 1'b1, addr, wdata, unused_rdata, what);
endtask

// A read that must return a value under a mask
task automatic reg_expect(input logic [11:0] addr, input logic [31:0] value,
                          input logic [31:0] mask, input string what,
                          input host_e host = HOST_APB);
  logic [31:0] rdata;
  reg_read(addr, rdata, what, host);
  check((rdata & mask) == (value & mask), $sformatf("%s reads %08h, want %08h under %08h", what,
                                                    rdata, value, mask));
endtask

function automatic logic [31:0] lock_word(lock_op_e op, logic [15:0] key = 16'h0000);
  lock_wr_t word;
  word     = '0;
  word.op  = op;
  word.key = key;
  return word;
endfunction

// ============================================================================
// Memory model calls
// ============================================================================

typedef enum int unsigned {
  MEM_WRITE_JOB,
  MEM_READ_WORDS,
  MEM_WRITE_WORD,
  MEM_READ_LATENCY,
  MEM_WRITE_LATENCY,
  MEM_READY_CHANCE,
  MEM_ADD_ERROR,
  MEM_CLEAR_ERRORS,
  MEM_CLEAR_COUNTERS,
  MEM_READS_TOUCHING
} mem_call_e;

mem_call_e   mem_kind;
hw_ref_job   mem_job;
logic [31:0] mem_addr;
logic [31:0] mem_addr_hi;
int unsigned mem_count;
logic [1:0]  mem_resp;
bit          mem_is_write;
logic [31:0] mem_words[$];
int unsigned mem_calls = 0;
int unsigned mem_returns = 0;

initial begin : mem_process
  logic [31:0] word;
  logic [63:0] slice;
  forever begin
    wait (mem_calls != mem_returns);
    case (mem_kind)
      MEM_WRITE_JOB: begin
        for (int w = 0; w < int'(JobDescWords); w++) begin
          u_harness.u_mem.write32(mem_job.desc_addr + 32'(4 * w), mem_job.words[w]);
        end
        if (mem_job.form == JOB_FORM_GOOD) begin
          for (int unsigned i = 0; i < mem_job.slices(); i++) begin
            slice = mem_job.slice_word(i);
            u_harness.u_mem.write32(mem_job.data_addr + 32'(8 * i), slice[31:0]);
            u_harness.u_mem.write32(mem_job.data_addr + 32'(8 * i + 4), slice[63:32]);
          end
        end
      end
      MEM_READ_WORDS: begin
        mem_words.delete();
        for (int unsigned i = 0; i < mem_count; i++) begin
          u_harness.u_mem.read32(mem_addr + 32'(4 * i), word);
          mem_words.push_back(word);
        end
      end
      MEM_WRITE_WORD:     u_harness.u_mem.write32(mem_addr, mem_words[0]);
      MEM_READ_LATENCY:   u_harness.u_mem.set_read_latency(mem_count);
      MEM_WRITE_LATENCY:  u_harness.u_mem.set_write_latency(mem_count);
      MEM_READY_CHANCE:   u_harness.u_mem.set_ready_chance(mem_count);
      MEM_ADD_ERROR:      u_harness.u_mem.add_error(mem_addr, mem_addr_hi, mem_resp, mem_is_write);
      MEM_CLEAR_ERRORS:   u_harness.u_mem.clear_errors();
      MEM_READS_TOUCHING: mem_count = u_harness.u_mem.reads_touching(mem_addr, mem_addr_hi);
      default:            u_harness.u_mem.clear_counters();
    endcase
    mem_returns++;
  end
end

task automatic mem_claim();
  while (mem_returns != mem_calls) wait (mem_returns == mem_calls);
endtask

task automatic mem_run(input mem_call_e kind);
  int unsigned ticket;
  mem_kind = kind;
  ticket   = ++mem_calls;
  wait (mem_returns >= ticket);
endtask

task automatic mem_write_job(input hw_ref_job job);
  mem_claim();
  mem_job = job;
  mem_run(MEM_WRITE_JOB);
endtask

task automatic mem_read_words(input logic [31:0] addr, input int unsigned count,
                              output logic [31:0] words[$]);
  mem_claim();
  mem_addr  = addr;
  mem_count = count;
  mem_run(MEM_READ_WORDS);
  words = mem_words;
endtask

task automatic mem_write_word(input logic [31:0] addr, input logic [31:0] word);
  mem_claim();
  mem_addr  = addr;
  mem_words = '{word};
  mem_run(MEM_WRITE_WORD);
endtask

task automatic mem_setting(input mem_call_e kind, input int unsigned value);
  mem_claim();
  mem_count = value;
  mem_run(kind);
endtask

// Every burst touching [lo, hi] of the access kind answers SLVERR or DECERR
task automatic mem_add_error(input logic [31:0] lo, input logic [31:0] hi, input logic [1:0] resp,
                             input bit is_write);
  mem_claim();
  mem_addr     = lo;
  mem_addr_hi  = hi;
  mem_resp     = resp;
  mem_is_write = is_write;
  mem_run(MEM_ADD_ERROR);
endtask

// Read bursts since the last counter clear that touch [lo, hi]
task automatic mem_reads_touching(input logic [31:0] lo, input logic [31:0] hi,
                                  output int unsigned count);
  mem_claim();
  mem_addr    = lo;
  mem_addr_hi = hi;
  mem_run(MEM_READS_TOUCHING);
  count = mem_count;
endtask

// ============================================================================
// Cluster model settings, applied at the next falling edge
// ============================================================================

task automatic cluster_op(input int unsigned cluster, input cluster_op_e kind,
                          input int unsigned first = 0, input int unsigned second = 0,
                          input int unsigned third = 0, input sram_defect_t defect = '0);
  cluster_op_t op;
  op.kind   = kind;
  op.first  = first;
  op.second = second;
  op.third  = third;
  op.defect = defect;
  u_harness.cluster_ops[cluster].push_back(op);
endtask

task automatic cluster_settle();
  repeat (2) @(posedge clk);
endtask
