// ============================================================================
// tb_job_monitor.svh  AXI use, job ends and scan activity at pins
// ============================================================================

typedef struct {
  logic [31:0]     addr;
  logic [7:0]      len;
  int              job;
  bit              is_desc;
  int unsigned     beats;
} axi_read_t;

typedef struct {
  logic [31:0] addr;
  logic [7:0]  len;
} axi_addr_t;

typedef struct {
  logic [AxiDataWidth-1:0]   data;
  logic [AxiDataWidth/8-1:0] strb;
  logic                      last;
} axi_data_t;

// Every job posted since reset, numbered in posting order. The DMA's
// addresses are mapped to them as they are posted.
hw_ref_job       all_jobs[$];
int              desc_job[logic [31:0]];
int              slot_job[logic [31:0]];
logic [31:0]     log_lo;
logic [31:0]     log_hi;

// Reads from the AR handshake to the last R beat, writes from AW to B
axi_read_t       reads_open[$];
axi_addr_t       aw_waiting[$];
axi_data_t       w_waiting[$];
axi_addr_t       writes_open[$];
int unsigned     axi_reads_max;
int unsigned     axi_writes_max;
int unsigned     axi_errors;
string           axi_first_error;
longint unsigned ar_raised;
bit              ar_pending;

// Per job: status write answered, its response, data reads, error responses
longint unsigned end_cycle[int];
logic [1:0]      end_resp[int];
int unsigned     ends_seen[MaxClusters];
int unsigned     data_reads[int];
int unsigned     desc_reads[int];
longint unsigned last_data_raise[int];
longint unsigned first_error_cycle[int];
int unsigned     log_writes;
int unsigned     log_write_errors;
longint unsigned log_error_cycle;

// Cycles of descriptor reads (AR), of each job's status write (AW and W
// taken) and first data read (AR), and of every log write's response
longint unsigned desc_read_cycles[$];
longint unsigned status_write_cycle[int];
longint unsigned first_data_read[int];
longint unsigned log_response_cycles[$];

// Cycles in which an R beat waited for r_ready
int unsigned     r_waits;

// Scan shifts at the cluster pins since the last mark
int unsigned     pin_shifts[MaxClusters];
bit              shift_seen[MaxClusters];
longint unsigned first_shift_cycle[MaxClusters];
longint unsigned last_shift_cycle[MaxClusters];

initial begin
  axi_errors      = 0;
  axi_first_error = "";
  axi_reads_max   = 0;
  axi_writes_max  = 0;
  ar_pending      = 1'b0;
  ar_raised       = 0;
  log_writes      = 0;
  log_write_errors = 0;
  log_error_cycle  = 0;
  r_waits          = 0;
  log_lo          = 32'hFFFF_FFFF;
  log_hi          = 32'h0;
  foreach (ends_seen[c]) begin
    ends_seen[c]         = 0;
    pin_shifts[c]        = 0;
    shift_seen[c]        = 1'b0;
    first_shift_cycle[c] = 0;
    last_shift_cycle[c]  = 0;
  end
end

function automatic void axi_fault(input string message);
  axi_errors++;
  if (axi_errors == 1) axi_first_error = message;
  $error("%s: AXI %s", test_name, message);
endfunction

function automatic void shift_mark();
  foreach (shift_seen[c]) begin
    pin_shifts[c] = 0;
    shift_seen[c] = 1'b0;
  end
endfunction

function automatic void axi_clear_max();
  axi_reads_max  = reads_open.size();
  axi_writes_max = writes_open.size() + aw_waiting.size();
endfunction

// ============================================================================
// AXI master
// ============================================================================

always @(posedge clk) if (group == GROUP_JOB) begin : axi_monitor
  axi_read_t read;
  axi_addr_t address;
  axi_data_t beat;
  int        job;
  if (!rst_n) begin
    reads_open.delete();
    aw_waiting.delete();
    w_waiting.delete();
    writes_open.delete();
    ar_pending = 1'b0;
  end else begin
    // Read address
    if (axi_req.ar_valid && !ar_pending) begin
      ar_pending = 1'b1;
      ar_raised  = cycle;
    end
    if (axi_req.ar_valid && axi_rsp.ar_ready) begin
      ar_pending   = 1'b0;
      read.addr    = axi_req.ar.addr;
      read.len     = axi_req.ar.len;
      read.beats   = 0;
      read.is_desc = desc_job.exists(read.addr);
      read.job     = -1;
      if (read.is_desc) begin
        read.job = desc_job[read.addr];
        desc_reads[read.job] = desc_reads.exists(read.job) ? desc_reads[read.job] + 1 : 1;
        desc_read_cycles.push_back(cycle);
        if (read.len != 8'd0) axi_fault($sformatf("descriptor read at %08h of %0d beats", read.addr,
                                                  read.len + 1));
      end else if (slot_job.exists(read.addr)) begin
        read.job = slot_job[read.addr];
        data_reads[read.job] = data_reads.exists(read.job) ? data_reads[read.job] + 1 : 1;
        if (!first_data_read.exists(read.job)) first_data_read[read.job] = cycle;
        last_data_raise[read.job] = ar_raised;
        if (read.len != 8'd3) axi_fault($sformatf("data read at %08h of %0d beats", read.addr,
                                                  read.len + 1));
      end else begin
        axi_fault($sformatf("read at %08h, neither a descriptor nor pattern data of a job",
                            read.addr));
      end
      reads_open.push_back(read);
      if (reads_open.size() > axi_reads_max) axi_reads_max = reads_open.size();
      if (reads_open.size() > MaxReadsOutstanding) begin
        axi_fault($sformatf("%0d reads outstanding", reads_open.size()));
      end
    end

    // Read data, in order with the single ID
    if (axi_rsp.r_valid && !axi_req.r_ready) r_waits++;
    if (axi_rsp.r_valid && axi_req.r_ready) begin
      if (reads_open.size() == 0) begin
        axi_fault("R beat with no read outstanding");
      end else begin
        job = reads_open[0].job;
        if (axi_rsp.r.resp != 2'b00 && job >= 0 && !first_error_cycle.exists(job)) begin
          first_error_cycle[job] = cycle;
        end
        reads_open[0].beats++;
        if (axi_rsp.r.last != (reads_open[0].beats == int'(reads_open[0].len) + 1)) begin
          axi_fault($sformatf("read at %08h: last flag %0b on beat %0d of %0d",
                              reads_open[0].addr, axi_rsp.r.last, reads_open[0].beats,
                              reads_open[0].len + 1));
        end
        if (axi_rsp.r.last) void'(reads_open.pop_front());
      end
    end

    // Write address and data, one beat each
    if (axi_req.aw_valid && axi_rsp.aw_ready) begin
      address.addr = axi_req.aw.addr;
      address.len  = axi_req.aw.len;
      if (address.len != 8'd0) axi_fault($sformatf("write at %08h of %0d beats", address.addr,
                                                   address.len + 1));
      aw_waiting.push_back(address);
    end
    if (axi_req.w_valid && axi_rsp.w_ready) begin
      beat.data = axi_req.w.data;
      beat.strb = axi_req.w.strb;
      beat.last = axi_req.w.last;
      if (!beat.last) axi_fault("W beat without last in a one-beat write");
      w_waiting.push_back(beat);
    end
    while (aw_waiting.size() != 0 && w_waiting.size() != 0) begin
      address = aw_waiting.pop_front();
      beat    = w_waiting.pop_front();
      if (desc_job.exists(address.addr - JobStatusOffset)) begin
        if (beat.strb != 16'h00FF) begin
          axi_fault($sformatf("status write at %08h with strobes %04h", address.addr, beat.strb));
        end
        status_write_cycle[desc_job[address.addr-JobStatusOffset]] = cycle;
      end else if (address.addr >= log_lo && address.addr <= log_hi) begin
        log_writes++;
      end else begin
        axi_fault($sformatf("write at %08h, neither a status word nor the log ring",
                            address.addr));
      end
      writes_open.push_back(address);
    end
    if (writes_open.size() + aw_waiting.size() > axi_writes_max) begin
      axi_writes_max = writes_open.size() + aw_waiting.size();
    end
    if (writes_open.size() + aw_waiting.size() > MaxWritesOutstanding) begin
      axi_fault($sformatf("%0d writes outstanding", writes_open.size() + aw_waiting.size()));
    end

    // Write responses, in order
    if (axi_rsp.b_valid && axi_req.b_ready) begin
      if (writes_open.size() == 0) begin
        axi_fault("B response with no write outstanding");
      end else begin
        address = writes_open.pop_front();
        if (desc_job.exists(address.addr - JobStatusOffset)) begin
          job = desc_job[address.addr - JobStatusOffset];
          if (end_cycle.exists(job)) begin
            axi_fault($sformatf("second status write of %s", all_jobs[job].name));
          end
          end_cycle[job] = cycle;
          end_resp[job]  = axi_rsp.b.resp;
          ends_seen[all_jobs[job].cluster]++;
        end else begin
          log_response_cycles.push_back(cycle);
          if (axi_rsp.b.resp != 2'b00) begin
            if (log_write_errors == 0) log_error_cycle = cycle;
            log_write_errors++;
          end
        end
      end
    end
  end
end

// ============================================================================
// MBIST runs on the SRAM test buses
// ============================================================================

logic            test_en_q[MaxClusters];
longint unsigned run_starts[MaxClusters][$];

initial foreach (test_en_q[c]) test_en_q[c] = 1'b0;

always @(posedge clk) if (group == GROUP_JOB) begin : sram_monitor
  for (int c = 0; c < Clusters; c++) begin
    if (sram_req[c].test_en === 1'b1 && !test_en_q[c]) run_starts[c].push_back(cycle);
    test_en_q[c] = (sram_req[c].test_en === 1'b1);
  end
end

// ============================================================================
// Scan shifts, and outputs idle in reset
// ============================================================================

always @(posedge clk) if (group == GROUP_JOB) begin : scan_monitor
  for (int c = 0; c < Clusters; c++) begin
    if (scan_req[c].shift === 1'b1 && scan_rsp[c].ready === 1'b1) begin
      pin_shifts[c]++;
      last_shift_cycle[c] = cycle;
      if (!shift_seen[c]) first_shift_cycle[c] = cycle;
      shift_seen[c] = 1'b1;
    end
  end
end

int unsigned reset_violations;

initial begin
  rst_n_q          = 1'b1;
  reset_violations = 0;
end

always @(posedge clk) if (group == GROUP_JOB) begin : reset_monitor
  if (!rst_n && !rst_n_q) begin
    if (scan_req !== '0 || sram_req !== '0 || pready !== 1'b0 || axi_req.ar_valid !== 1'b0 ||
        axi_req.aw_valid !== 1'b0 || axi_req.w_valid !== 1'b0 || axi_req.r_ready !== 1'b0 ||
        axi_req.b_ready !== 1'b0 || fuse_req.strobe !== 1'b0) begin
      reset_violations++;
      if (reset_violations == 1) begin
        fail($sformatf("outputs active in reset: AXI ar %b aw %b w %b r_ready %b b_ready %b, scan %0h, pready %b",
                       axi_req.ar_valid, axi_req.aw_valid, axi_req.w_valid, axi_req.r_ready,
                       axi_req.b_ready, scan_req, pready));
      end
    end
  end
  rst_n_q <= rst_n;
end
