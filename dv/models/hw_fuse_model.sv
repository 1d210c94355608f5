// ============================================================================
// hw_fuse_model.sv  Fuse macro digital interface with faults
// ============================================================================

module hw_fuse_model
  import hw_pkg::*;
#(
    parameter int unsigned Records       = SmallRecords,
    // Minimum times kept for the testbench; the block times every access
    parameter int unsigned ReadLatency   = FuseReadStrobeMin,
    parameter int unsigned PulseLatency  = FusePulseMin,
    // Whether a pulse cut short by a host reset blows its bit; set_cut_blows overrides
    parameter bit          CutPulseBlows = 1'b0
) (
    input  logic      clk_i,
    // Host reset, used only to excuse a withdrawn request; the macro itself has no reset
    input  logic      host_rst_ni,
    input  fuse_req_t fuse_req_i,
    output fuse_rsp_t fuse_rsp_o
);

  localparam int unsigned MaxLog = 65536;

  typedef struct packed {
    logic                   write;
    logic [RecordWidth-1:0] record;
    logic [4:0]             bit_index;
    logic [31:0]            rdata;
  } fuse_op_t;

  // ==========================================================================
  // Array and faults
  // ==========================================================================

  logic        [31:0] blown           [Records];
  logic        [31:0] stuck0          [Records];
  logic        [31:0] stuck1          [Records];
  logic        [31:0] weak_mask       [Records];
  logic        [31:0] weak_hit        [Records];

  int unsigned        read_latency;
  int unsigned        pulse_latency;
  int unsigned        pulses;
  int unsigned        reads;
  int unsigned        loss_pulse;
  bit                 loss_armed;
  int unsigned        protocol_errors;
  bit                 cut_blows;

  // Completed operations, oldest first, for the testbench
  fuse_op_t           ops             [      $];

  initial begin
    read_latency    = ReadLatency;
    pulse_latency   = PulseLatency;
    pulses          = 0;
    reads           = 0;
    loss_armed      = 1'b0;
    loss_pulse      = 0;
    protocol_errors = 0;
    cut_blows       = CutPulseBlows;
    foreach (blown[r]) begin
      blown[r]     = '0;
      stuck0[r]    = '0;
      stuck1[r]    = '0;
      weak_mask[r] = '0;
      weak_hit[r]  = '0;
    end
  end

  // ==========================================================================
  // Testbench controls
  // ==========================================================================

  task automatic set_latency(int unsigned read_cycles, int unsigned pulse_cycles);
    read_latency  = (read_cycles == 0) ? 1 : read_cycles;
    pulse_latency = (pulse_cycles == 0) ? 1 : pulse_cycles;
  endtask

  // A new die: nothing blown and no faults
  task automatic blank();
    foreach (blown[r]) begin
      blown[r]    = '0;
      weak_hit[r] = '0;
    end
    clear_faults();
  endtask

  task automatic clear_faults();
    foreach (stuck0[r]) begin
      stuck0[r] = '0;
      stuck1[r] = '0;
      weak_mask[r] = '0;
    end
    loss_armed = 1'b0;
  endtask

  task automatic set_cut_blows(bit blows);
    cut_blows = blows;
  endtask

  task automatic preload(int unsigned record, logic [31:0] value);
    blown[record] = value;
  endtask

  task automatic add_stuck0(int unsigned record, int unsigned index);
    stuck0[record][index] = 1'b1;
  endtask

  task automatic add_stuck1(int unsigned record, int unsigned index);
    stuck1[record][index] = 1'b1;
  endtask

  task automatic add_weak(int unsigned record, int unsigned index);
    weak_mask[record][index] = 1'b1;
    weak_hit[record][index]  = 1'b0;
  endtask

  // Pulse number n (counted from the first pulse of the simulation, from 1) and
  // every later pulse blow nothing until the supply is released
  task automatic supply_loss(int unsigned pulse_number);
    loss_armed = 1'b1;
    loss_pulse = pulse_number;
  endtask

  task automatic supply_release();
    loss_armed = 1'b0;
  endtask

  // Value a read of the record returns
  function automatic logic [31:0] contents(int unsigned record);
    return blown[record] | stuck1[record];
  endfunction

  function automatic int unsigned pulse_count();
    return pulses;
  endfunction

  task automatic clear_log();
    ops.delete();
  endtask

  // ==========================================================================
  // Interface
  // ==========================================================================

  logic               busy_q;
  fuse_req_t          held_q;
  int unsigned        count_q;
  logic        [31:0] rdata_q;

  assign fuse_rsp_o.rdata = rdata_q;

  function automatic void blow(int unsigned record, int unsigned index);
    pulses++;
    if (loss_armed && pulses >= loss_pulse) return;
    if (stuck0[record][index]) return;
    if (weak_mask[record][index] && !weak_hit[record][index]) begin
      weak_hit[record][index] = 1'b1;
      return;
    end
    blown[record][index] = 1'b1;
  endfunction

  function automatic void log_op(fuse_req_t request, logic [31:0] data);
    fuse_op_t op;
    op.write     = request.write;
    op.record    = request.record;
    op.bit_index = request.bit_index;
    op.rdata     = data;
    if (ops.size() < MaxLog) ops.push_back(op);
  endfunction

  initial begin
    busy_q  = 1'b0;
    held_q  = '0;
    count_q = 0;
    rdata_q = '0;
  end

  // An access ends at the first edge that samples the strobe low. A read
  // drives the record from the edges that sample its strobe high.
  always @(posedge clk_i) begin
    if (busy_q && fuse_req_i.strobe) begin
      count_q <= count_q + 1;
      if (!held_q.write) rdata_q <= contents(held_q.record);
    end else if (busy_q) begin
      if (!host_rst_ni) begin
        // Strobe taken away by the host reset
        if (held_q.write && cut_blows) blow(held_q.record, held_q.bit_index);
      end else if (held_q.write) begin
        blow(held_q.record, held_q.bit_index);
        log_op(held_q, '0);
      end else begin
        reads++;
        log_op(held_q, contents(held_q.record));
      end
      busy_q <= 1'b0;
    end else if (host_rst_ni && fuse_req_i.strobe) begin
      busy_q  <= 1'b1;
      held_q  <= fuse_req_i;
      count_q <= 1;
      if (!fuse_req_i.write) rdata_q <= contents(fuse_req_i.record);
    end
  end

  // ==========================================================================
  // Protocol checks
  // ==========================================================================

  // The fields stay stable while the strobe is high and in the cycle after
  a_held :
  assert property (@(posedge clk_i) disable iff (!host_rst_ni)
      busy_q |-> fuse_req_i.write == held_q.write && fuse_req_i.record == held_q.record &&
                 (!held_q.write || fuse_req_i.bit_index == held_q.bit_index))
  else begin
    protocol_errors++;
    $error("fuse model: access %p changed during its strobe or hold, held %p", fuse_req_i, held_q);
  end

  a_record :
  assert property (@(posedge clk_i) disable iff (!host_rst_ni)
      fuse_req_i.strobe |-> 32'(fuse_req_i.record) < Records)
  else begin
    protocol_errors++;
    $error("fuse model: record %0d does not exist", fuse_req_i.record);
  end

  a_known :
  assert property (@(posedge clk_i) disable iff (!host_rst_ni) !$isunknown(
      fuse_req_i.strobe
  ) && (!fuse_req_i.strobe || !$isunknown(
      fuse_req_i
  )))
  else begin
    protocol_errors++;
    $error("fuse model: request unknown");
  end

endmodule
