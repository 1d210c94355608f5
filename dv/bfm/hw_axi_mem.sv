// ============================================================================
// hw_axi_mem.sv  AXI4 memory slave bus-functional model
// ============================================================================

`timescale 1ns / 1ps

module hw_axi_mem
  import hw_pkg::*;
#(
    parameter int unsigned ReadLatency  = 100,
    parameter int unsigned WriteLatency = 20,
    parameter int unsigned Seed         = 1
) (
    input  logic     clk_i,
    // ARESETn, the fabric reset
    input  logic     rst_ni,
    input  axi_req_t axi_req_i,
    output axi_rsp_t axi_rsp_o
);

  localparam int unsigned BeatBytes = AxiDataWidth / 8;
  localparam int unsigned BeatSize = $clog2(BeatBytes);
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned ReadLimit = MaxReadsOutstanding;
  localparam int unsigned WriteLimit = MaxWritesOutstanding;
  localparam int unsigned LogLimit = 65536;
  // Poison data on error beats
  localparam logic [AxiDataWidth-1:0] ErrorData = {(AxiDataWidth / 32) {32'hBAD0_DA7A}};

  typedef logic [AxiDataWidth-1:0] word_t;
  typedef logic [BeatBytes-1:0] strb_t;

  typedef struct {
    logic [AxiAddrWidth-1:0] lo;
    logic [AxiAddrWidth-1:0] hi;
    logic [1:0]              resp;
    bit                      is_write;
  } error_range_t;

  typedef struct {
    logic [AxiAddrWidth-1:0] addr;
    logic [7:0]              len;
    logic [1:0]              resp;
    longint unsigned         due;
  } read_job_t;

  typedef struct {
    logic [1:0]      resp;
    longint unsigned due;
  } write_answer_t;

  // One accepted burst, as seen on its address channel
  typedef struct {
    logic [AxiAddrWidth-1:0] addr;
    logic [7:0]              len;
    longint unsigned         cycle;
  } burst_log_t;

  // One written beat, after the burst was paired with its address
  typedef struct {
    logic [AxiAddrWidth-1:0] addr;
    word_t                   data;
    strb_t                   strb;
    logic [1:0]              resp;
  } write_log_t;

  // ==========================================================================
  // Memory, settings and counters
  // ==========================================================================

  // Sparse store of 16-byte words, indexed by byte address / 16
  word_t           words                             [int unsigned];

  int unsigned     read_latency;
  int unsigned     write_latency;
  int unsigned     ready_chance;
  error_range_t    errors                            [$];

  int unsigned     reads_outstanding;
  int unsigned     reads_outstanding_max;
  int unsigned     reads_issued;
  int unsigned     reads_done;
  int unsigned     writes_outstanding;
  int unsigned     writes_outstanding_max;
  int unsigned     writes_issued;
  int unsigned     writes_done;
  int unsigned     error_responses;
  int unsigned     protocol_errors;
  bit              first_transfer_after_reset_seen;
  // Edges from the release of reset to the first handshake, that edge included
  longint unsigned first_transfer_after_reset_cycles;
  longint unsigned cycle;

  burst_log_t      read_log                          [$];
  burst_log_t      write_addr_log                    [$];
  write_log_t      write_log                         [$];

  initial begin
    read_latency                      = (ReadLatency == 0) ? 1 : ReadLatency;
    write_latency                     = (WriteLatency == 0) ? 1 : WriteLatency;
    ready_chance                      = 100;
    reads_outstanding                 = 0;
    reads_outstanding_max             = 0;
    reads_issued                      = 0;
    reads_done                        = 0;
    writes_outstanding                = 0;
    writes_outstanding_max            = 0;
    writes_issued                     = 0;
    writes_done                       = 0;
    error_responses                   = 0;
    protocol_errors                   = 0;
    first_transfer_after_reset_seen   = 1'b0;
    first_transfer_after_reset_cycles = 0;
    cycle                             = 0;
  end

  // ==========================================================================
  // Testbench controls
  // ==========================================================================

  function automatic void write_byte(input logic [31:0] addr, input logic [7:0] data);
    word_t word;
    int unsigned index;
    index = int'(addr >> BeatSize);
    word = words.exists(index) ? words[index] : '0;
    word[8*addr[BeatSize-1:0]+:8] = data;
    words[index] = word;
  endfunction

  function automatic logic [7:0] read_byte(input logic [31:0] addr);
    int unsigned index;
    index = int'(addr >> BeatSize);
    if (!words.exists(index)) return '0;
    return words[index][8*addr[BeatSize-1:0]+:8];
  endfunction

  function automatic void write32(input logic [31:0] addr, input logic [31:0] data);
    for (int unsigned i = 0; i < 4; i++) write_byte(addr + i, data[8*i+:8]);
  endfunction

  function automatic void read32(input logic [31:0] addr, output logic [31:0] data);
    for (int unsigned i = 0; i < 4; i++) data[8*i+:8] = read_byte(addr + i);
  endfunction

  function automatic void write64(input logic [31:0] addr, input logic [63:0] data);
    for (int unsigned i = 0; i < 8; i++) write_byte(addr + i, data[8*i+:8]);
  endfunction

  function automatic void read64(input logic [31:0] addr, output logic [63:0] data);
    for (int unsigned i = 0; i < 8; i++) data[8*i+:8] = read_byte(addr + i);
  endfunction

  function automatic logic [31:0] peek32(input logic [31:0] addr);
    logic [31:0] data;
    read32(addr, data);
    return data;
  endfunction

  function automatic logic [63:0] peek64(input logic [31:0] addr);
    logic [63:0] data;
    read64(addr, data);
    return data;
  endfunction

  // Bytes with a value each, from addr up
  function automatic void write_bytes(input logic [31:0] addr, input logic [7:0] data[]);
    foreach (data[i]) write_byte(addr + i, data[i]);
  endfunction

  function automatic void fill(input logic [31:0] addr, input int unsigned bytes,
                               input logic [7:0] value);
    for (int unsigned i = 0; i < bytes; i++) write_byte(addr + i, value);
  endfunction

  // Every word reads as zero again
  function automatic void clear_memory();
    words.delete();
  endfunction

  function automatic void set_read_latency(input int unsigned cycles);
    read_latency = (cycles == 0) ? 1 : cycles;
  endfunction

  function automatic void set_write_latency(input int unsigned cycles);
    write_latency = (cycles == 0) ? 1 : cycles;
  endfunction

  // Chance in percent, each cycle, that a ready is high or a new R or B beat is offered
  function automatic void set_ready_chance(input int unsigned percent);
    ready_chance = (percent > 100) ? 100 : percent;
  endfunction

  // Every burst that touches [addr_lo, addr_hi] answers resp (2 SLVERR, 3 DECERR)
  function automatic void add_error(input logic [31:0] addr_lo, input logic [31:0] addr_hi,
                                    input logic [1:0] resp, input bit is_write);
    error_range_t range;
    range.lo       = addr_lo;
    range.hi       = addr_hi;
    range.resp     = resp;
    range.is_write = is_write;
    errors.push_back(range);
  endfunction

  function automatic void clear_errors();
    errors.delete();
  endfunction

  function automatic void clear_counters();
    reads_outstanding_max  = reads_outstanding;
    writes_outstanding_max = writes_outstanding;
    reads_issued           = 0;
    reads_done             = 0;
    writes_issued          = 0;
    writes_done            = 0;
    error_responses        = 0;
    read_log.delete();
    write_addr_log.delete();
    write_log.delete();
  endfunction

  // Read bursts accepted since the last clear that touch [addr_lo, addr_hi]
  function automatic int unsigned reads_touching(input logic [31:0] addr_lo,
                                                 input logic [31:0] addr_hi);
    int unsigned count;
    count = 0;
    foreach (read_log[i]) begin
      if (overlaps(read_log[i].addr, read_log[i].len, addr_lo, addr_hi)) count++;
    end
    return count;
  endfunction

  function automatic int unsigned writes_touching(input logic [31:0] addr_lo,
                                                  input logic [31:0] addr_hi);
    int unsigned count;
    count = 0;
    foreach (write_addr_log[i]) begin
      if (overlaps(write_addr_log[i].addr, write_addr_log[i].len, addr_lo, addr_hi)) count++;
    end
    return count;
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic [AxiAddrWidth-1:0] beat_addr(input logic [AxiAddrWidth-1:0] addr,
                                                        input int unsigned beat);
    return {addr[AxiAddrWidth-1:BeatSize], BeatSize'(0)} + AxiAddrWidth'(beat * BeatBytes);
  endfunction

  function automatic bit overlaps(input logic [AxiAddrWidth-1:0] addr, input logic [7:0] len,
                                  input logic [31:0] lo, input logic [31:0] hi);
    longint unsigned first;
    longint unsigned last;
    first = addr;
    last  = longint'(beat_addr(addr, 0)) + (longint'(len) + 1) * BeatBytes - 1;
    return first <= hi && last >= lo;
  endfunction

  function automatic logic [1:0] error_of(input logic [AxiAddrWidth-1:0] addr,
                                          input logic [7:0] len, input bit is_write);
    foreach (errors[i]) begin
      if (errors[i].is_write == is_write && errors[i].resp != RespOkay && overlaps(
              addr, len, errors[i].lo, errors[i].hi
          )) begin
        return errors[i].resp;
      end
    end
    return RespOkay;
  endfunction

  function automatic word_t word_at(input logic [AxiAddrWidth-1:0] addr);
    int unsigned index;
    index = int'(addr >> BeatSize);
    return words.exists(index) ? words[index] : '0;
  endfunction

  // Own generator, so a seed gives the same back-pressure in every simulator
  logic [31:0] random_q;

  function automatic bit draw();
    random_q ^= random_q << 13;
    random_q ^= random_q >> 17;
    random_q ^= random_q << 5;
    return (random_q % 100) < ready_chance;
  endfunction

  // ==========================================================================
  // Channels
  // ==========================================================================

  read_job_t       reads_q          [$];
  int unsigned     read_beat;
  burst_log_t      write_addrs_q    [$];
  word_t           write_data_q     [$];
  strb_t           write_strb_q     [$];
  int unsigned     write_bursts_q   [$];
  int unsigned     write_beats_open;
  write_answer_t   write_answers_q  [$];
  axi_rsp_t        rsp_q;
  bit              in_reset;
  longint unsigned release_cycle;

  assign axi_rsp_o = rsp_q;

  initial begin
    random_q         = (Seed == 0) ? 32'h1 : 32'(Seed);
    rsp_q            = '0;
    read_beat        = 0;
    write_beats_open = 0;
    in_reset         = 1'b1;
    release_cycle    = 0;
  end

  function automatic void drop_outstanding();
    reads_q.delete();
    write_addrs_q.delete();
    write_data_q.delete();
    write_strb_q.delete();
    write_bursts_q.delete();
    write_answers_q.delete();
    read_beat          = 0;
    write_beats_open   = 0;
    reads_outstanding  = 0;
    writes_outstanding = 0;
  endfunction

  function automatic void note_transfer();
    if (!first_transfer_after_reset_seen) begin
      first_transfer_after_reset_seen   = 1'b1;
      first_transfer_after_reset_cycles = cycle - release_cycle;
    end
  endfunction

  // Pair complete write bursts with their addresses and apply them
  function automatic void complete_writes();
    burst_log_t    burst;
    write_answer_t answer;
    write_log_t    entry;
    int unsigned   beats;
    while (write_addrs_q.size() != 0 && write_bursts_q.size() != 0) begin
      burst = write_addrs_q.pop_front();
      beats = write_bursts_q.pop_front();
      if (beats != int'(burst.len) + 1) begin
        protocol_errors++;
        $error("axi mem: write at %08h has %0d beats, len %0d", burst.addr, beats, burst.len);
      end
      answer.resp = error_of(burst.addr, burst.len, 1'b1);
      answer.due  = cycle + write_latency;
      if (answer.resp != RespOkay) error_responses++;
      for (int unsigned beat = 0; beat < beats; beat++) begin
        entry.addr = beat_addr(burst.addr, beat);
        entry.data = write_data_q.pop_front();
        entry.strb = write_strb_q.pop_front();
        entry.resp = answer.resp;
        if (answer.resp == RespOkay) begin
          for (int unsigned lane = 0; lane < BeatBytes; lane++) begin
            if (entry.strb[lane]) write_byte(entry.addr + lane, entry.data[8*lane+:8]);
          end
        end
        if (write_log.size() < LogLimit) write_log.push_back(entry);
      end
      write_answers_q.push_back(answer);
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_outstanding();
      first_transfer_after_reset_seen = 1'b0;
      in_reset <= 1'b1;
      rsp_q    <= '0;
    end else begin : edge_step
      axi_rsp_t        next;
      read_job_t       job;
      burst_log_t      burst;
      bit              ar_take;
      bit              r_take;
      bit              aw_take;
      bit              w_take;
      bit              b_take;
      longint unsigned now;

      cycle = cycle + 1;
      now   = cycle;
      if (in_reset) release_cycle = now - 1;
      in_reset <= 1'b0;
      next = rsp_q;

      ar_take = axi_req_i.ar_valid && rsp_q.ar_ready;
      r_take = rsp_q.r_valid && axi_req_i.r_ready;
      aw_take = axi_req_i.aw_valid && rsp_q.aw_ready;
      w_take = axi_req_i.w_valid && rsp_q.w_ready;
      b_take = rsp_q.b_valid && axi_req_i.b_ready;
      if (ar_take || r_take || aw_take || w_take || b_take) note_transfer();

      // Read data
      if (r_take) begin
        next.r_valid = 1'b0;
        if (rsp_q.r.last) begin
          void'(reads_q.pop_front());
          read_beat = 0;
          reads_outstanding--;
          reads_done++;
        end else begin
          read_beat++;
        end
      end

      // Read address
      if (ar_take) begin
        job.addr = axi_req_i.ar.addr;
        job.len  = axi_req_i.ar.len;
        job.resp = error_of(job.addr, job.len, 1'b0);
        job.due  = now + read_latency;
        if (job.resp != RespOkay) error_responses++;
        reads_q.push_back(job);
        burst.addr  = job.addr;
        burst.len   = job.len;
        burst.cycle = now;
        if (read_log.size() < LogLimit) read_log.push_back(burst);
        reads_issued++;
        reads_outstanding++;
        if (reads_outstanding > reads_outstanding_max) reads_outstanding_max = reads_outstanding;
      end

      // Write response
      if (b_take) begin
        next.b_valid = 1'b0;
        void'(write_answers_q.pop_front());
        writes_outstanding--;
        writes_done++;
      end

      // Write address and data
      if (aw_take) begin
        burst.addr  = axi_req_i.aw.addr;
        burst.len   = axi_req_i.aw.len;
        burst.cycle = now;
        write_addrs_q.push_back(burst);
        if (write_addr_log.size() < LogLimit) write_addr_log.push_back(burst);
        writes_issued++;
        writes_outstanding++;
        if (writes_outstanding > writes_outstanding_max) begin
          writes_outstanding_max = writes_outstanding;
        end
      end
      if (w_take) begin
        write_data_q.push_back(axi_req_i.w.data);
        write_strb_q.push_back(axi_req_i.w.strb);
        write_beats_open++;
        if (axi_req_i.w.last) begin
          write_bursts_q.push_back(write_beats_open);
          write_beats_open = 0;
        end
      end
      complete_writes();

      // Next read beat, held until taken
      if (!next.r_valid && reads_q.size() != 0 && reads_q[0].due <= now + 1 && draw()) begin
        job          = reads_q[0];
        next.r_valid = 1'b1;
        next.r.id    = '0;
        next.r.resp  = job.resp;
        next.r.last  = (read_beat == int'(job.len));
        next.r.data  = (job.resp == RespOkay) ? word_at(beat_addr(job.addr, read_beat)) : ErrorData;
      end

      // Next write response, held until taken
      if (!next.b_valid && write_answers_q.size() != 0 && write_answers_q[0].due <= now + 1 &&
          draw()) begin
        next.b_valid = 1'b1;
        next.b.id    = '0;
        next.b.resp  = write_answers_q[0].resp;
      end

      next.ar_ready = draw();
      next.aw_ready = draw();
      next.w_ready  = draw();
      rsp_q <= next;
    end
  end

  // ==========================================================================
  // Protocol checks
  // ==========================================================================

  // Master outputs of a write raised in one cycle, tracked per new transfer
  logic aw_shown_q;
  logic w_shown_q;
  logic w_first_q;
  logic aw_new;
  logic w_new;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_shown_q <= 1'b0;
      w_shown_q  <= 1'b0;
      w_first_q  <= 1'b1;
    end else begin
      aw_shown_q <= axi_req_i.aw_valid && !axi_rsp_o.aw_ready;
      w_shown_q  <= axi_req_i.w_valid && !axi_rsp_o.w_ready;
      if (axi_req_i.w_valid && axi_rsp_o.w_ready) w_first_q <= axi_req_i.w.last;
    end
  end

  assign aw_new = axi_req_i.aw_valid && !aw_shown_q;
  assign w_new  = axi_req_i.w_valid && !w_shown_q && w_first_q;

  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !axi_req_i.aw_valid && !axi_req_i.w_valid &&
                   !axi_req_i.ar_valid && !axi_req_i.r_ready && !axi_req_i.b_ready)
  else begin
    protocol_errors++;
    $error("axi mem: master valid or ready high in reset");
  end

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        axi_req_i.aw_valid,
        axi_req_i.w_valid,
        axi_req_i.ar_valid,
        axi_req_i.r_ready,
        axi_req_i.b_ready
      }
  ))
  else begin
    protocol_errors++;
    $error("axi mem: master valid or ready unknown");
  end

  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_i.ar_valid && !axi_rsp_o.ar_ready |=> axi_req_i.ar_valid && $stable(
      axi_req_i.ar
  ))
  else begin
    protocol_errors++;
    $error("axi mem: AR dropped or changed before ready");
  end

  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_i.aw_valid && !axi_rsp_o.aw_ready |=> axi_req_i.aw_valid && $stable(
      axi_req_i.aw
  ))
  else begin
    protocol_errors++;
    $error("axi mem: AW dropped or changed before ready");
  end

  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_i.w_valid && !axi_rsp_o.w_ready |=> axi_req_i.w_valid && $stable(
      axi_req_i.w
  ))
  else begin
    protocol_errors++;
    $error("axi mem: W dropped or changed before ready");
  end

  a_ar_form :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_i.ar_valid |-> axi_req_i.ar.id == '0 && axi_req_i.ar.burst == BurstIncr &&
                             axi_req_i.ar.size == 3'(BeatSize) &&
                             axi_req_i.ar.cache == 4'b0011 && axi_req_i.ar.prot == '0)
  else begin
    protocol_errors++;
    $error("axi mem: AR %p is not ID 0, INCR, 16-byte beats, cache 0011, prot 0", axi_req_i.ar);
  end

  a_aw_form :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_i.aw_valid |-> axi_req_i.aw.id == '0 && axi_req_i.aw.burst == BurstIncr &&
                             axi_req_i.aw.size == 3'(BeatSize) &&
                             axi_req_i.aw.cache == 4'b0011 && axi_req_i.aw.prot == '0)
  else begin
    protocol_errors++;
    $error("axi mem: AW %p is not ID 0, INCR, 16-byte beats, cache 0011, prot 0", axi_req_i.aw);
  end

  a_ar_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_i.ar_valid |-> 32'(axi_req_i.ar.addr[11:BeatSize]) + 32'(axi_req_i.ar.len) + 1 <=
                             PageBytes / BeatBytes)
  else begin
    protocol_errors++;
    $error("axi mem: read at %08h len %0d crosses 4 KB", axi_req_i.ar.addr, axi_req_i.ar.len);
  end

  a_aw_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_i.aw_valid |-> 32'(axi_req_i.aw.addr[11:BeatSize]) + 32'(axi_req_i.aw.len) + 1 <=
                             PageBytes / BeatBytes)
  else begin
    protocol_errors++;
    $error("axi mem: write at %08h len %0d crosses 4 KB", axi_req_i.aw.addr, axi_req_i.aw.len);
  end

  // Counted after the edge, so a last R beat and a new AR at one edge make no excess
  a_read_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reads_outstanding <= ReadLimit)
  else begin
    protocol_errors++;
    $error("axi mem: %0d reads outstanding, limit %0d", $sampled(reads_outstanding), ReadLimit);
  end

  a_write_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) writes_outstanding <= WriteLimit)
  else begin
    protocol_errors++;
    $error("axi mem: %0d writes outstanding, limit %0d", $sampled(writes_outstanding), WriteLimit);
  end

  a_write_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_new == w_new)
  else begin
    protocol_errors++;
    $error("axi mem: new AW %0b and first W %0b of a write not raised together", $sampled(aw_new),
           $sampled(w_new));
  end

  // Own outputs follow the same rules
  a_r_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rsp_o.r_valid && !axi_req_i.r_ready |=> axi_rsp_o.r_valid && $stable(
      axi_rsp_o.r
  ))
  else $error("axi mem: own R beat dropped or changed");

  a_b_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rsp_o.b_valid && !axi_req_i.b_ready |=> axi_rsp_o.b_valid && $stable(
      axi_rsp_o.b
  ))
  else $error("axi mem: own B answer dropped or changed");

endmodule
