// ============================================================================
// hw_fuse_model.sv  Timed fuse macro with faults and timing checks
// ============================================================================

module hw_fuse_model
  import hw_pkg::*;
#(
    parameter int unsigned Records       = SmallRecords,
    // Whether a pulse cut short by a host reset blows its bit; set_cut_blows overrides
    parameter bit          CutPulseBlows = 1'b0
) (
    input  logic      clk_i,
    // Host reset, used only to excuse an access that it cuts. The macro has no reset.
    input  logic      host_rst_ni,
    input  fuse_req_t fuse_req_i,
    output fuse_rsp_t fuse_rsp_o
);

  localparam int unsigned MaxLog = 65536;

  // One completed access, with its strobe length and the low time before it
  typedef struct packed {
    logic                   write;
    logic [RecordWidth-1:0] record;
    logic [4:0]             bit_index;
    logic [31:0]            rdata;
    logic [15:0]            strobe_cycles;
    logic [15:0]            low_cycles;
  } fuse_op_t;

  // ==========================================================================
  // Array and faults
  // ==========================================================================

  logic        [31:0] blown             [Records];
  logic        [31:0] weakened          [Records];
  logic        [31:0] stuck0            [Records];
  logic        [31:0] stuck1            [Records];
  logic        [31:0] weak_mask         [Records];
  logic        [31:0] weak_hit          [Records];

  int unsigned        pulses;
  int unsigned        reads;
  int unsigned        loss_pulse;
  bit                 loss_armed;
  int unsigned        protocol_errors;
  int unsigned        timing_violations;
  int unsigned        timing_errors;
  int unsigned        short_pulses;
  bit                 allow_short;
  bit                 cut_blows;
  bit                 cut_valid;
  bit                 cut_blew;
  fuse_op_t           cut_op;

  // Completed accesses, oldest first, for the testbench
  fuse_op_t           ops               [      $];

  initial begin
    pulses            = 0;
    reads             = 0;
    loss_armed        = 1'b0;
    loss_pulse        = 0;
    protocol_errors   = 0;
    timing_violations = 0;
    timing_errors     = 0;
    short_pulses      = 0;
    allow_short       = 1'b0;
    cut_blows         = CutPulseBlows;
    cut_valid         = 1'b0;
    cut_blew          = 1'b0;
    cut_op            = '0;
    foreach (blown[r]) begin
      blown[r]     = '0;
      weakened[r]  = '0;
      stuck0[r]    = '0;
      stuck1[r]    = '0;
      weak_mask[r] = '0;
      weak_hit[r]  = '0;
    end
  end

  // ==========================================================================
  // Testbench controls
  // ==========================================================================

  // A new die: nothing blown and no faults
  task automatic blank();
    foreach (blown[r]) begin
      blown[r]    = '0;
      weakened[r] = '0;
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

  // Accesses below the minimum times are counted instead of failing the run
  task automatic set_allow_short(bit allow);
    allow_short = allow;
  endtask

  task automatic preload(int unsigned record, logic [31:0] value);
    blown[record] = value;
    weakened[record] = '0;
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

  // Value of a read with good timing. A weak bit reads unblown.
  function automatic logic [31:0] contents(int unsigned record);
    return blown[record] | stuck1[record];
  endfunction

  function automatic logic [31:0] weak_bits(int unsigned record);
    return weakened[record];
  endfunction

  function automatic int unsigned pulse_count();
    return pulses;
  endfunction

  task automatic clear_log();
    ops.delete();
  endtask

  task automatic clear_cut();
    cut_valid = 1'b0;
  endtask

  // ==========================================================================
  // Access tracking
  // ==========================================================================

  // Each edge samples the cycle before it. An access is a setup cycle, the
  // strobe cycles and a hold cycle, with the fields stable through all three.
  fuse_req_t          prev_q;
  logic               in_access_q;
  logic               hold_q;
  logic               last_write_q;
  logic               marred_q;
  int unsigned        strobe_count_q;
  int unsigned        low_count_q;
  int unsigned        low_before_q;
  logic        [31:0] read_q;
  logic        [31:0] garbage_q;
  logic               read_good_q;

  function automatic void violation(string what);
    timing_violations++;
    if (!allow_short) begin
      timing_errors++;
      $error("fuse model: %s", what);
    end
  endfunction

  function automatic void protocol(string what);
    protocol_errors++;
    $error("fuse model: %s", what);
  endfunction

  // A pulse of good timing blows its bit, and a short or marred one leaves it weak
  function automatic bit blow(int unsigned record, int unsigned index, bit good);
    pulses++;
    if (loss_armed && pulses >= loss_pulse) return 1'b0;
    if (stuck0[record][index]) return 1'b0;
    if (!good) begin
      if (!blown[record][index]) weakened[record][index] = 1'b1;
      return 1'b0;
    end
    if (weak_mask[record][index] && !weak_hit[record][index]) begin
      weak_hit[record][index] = 1'b1;
      return 1'b0;
    end
    blown[record][index] = 1'b1;
    weakened[record][index] = 1'b0;
    return 1'b1;
  endfunction

  function automatic void log_op(fuse_op_t op);
    if (ops.size() < MaxLog) ops.push_back(op);
  endfunction

  function automatic bit same_fields(fuse_req_t a, fuse_req_t b);
    return a.write == b.write && a.record == b.record && (!a.write || a.bit_index == b.bit_index);
  endfunction

  initial begin
    prev_q         = '0;
    in_access_q    = 1'b0;
    hold_q         = 1'b0;
    last_write_q   = 1'b0;
    marred_q       = 1'b0;
    strobe_count_q = 0;
    low_count_q    = 1000;
    low_before_q   = 0;
    read_q         = '0;
    garbage_q      = '0;
    read_good_q    = 1'b0;
  end

  // Read data is defined from the hold cycle of a good read until the next strobe
  assign fuse_rsp_o.rdata = (fuse_req_i.strobe || !read_good_q) ? garbage_q : read_q;

  always @(posedge clk_i) begin
    fuse_op_t    op;
    bit          rise;
    bit          marred;
    int unsigned count;
    garbage_q <= $urandom;

    if (!host_rst_ni) begin
      // A reset ends an access at once and may leave the bit of a cut pulse weak
      if (in_access_q && prev_q.strobe && prev_q.write) begin
        cut_op = '0;
        cut_op.write = 1'b1;
        cut_op.record = prev_q.record;
        cut_op.bit_index = prev_q.bit_index;
        cut_op.strobe_cycles = 16'(strobe_count_q);
        cut_op.low_cycles = 16'(low_before_q);
        cut_valid = 1'b1;
        cut_blew = blow(
          prev_q.record,
          prev_q.bit_index,
          cut_blows || (strobe_count_q >= FusePulseMin && !marred_q)
        );
        last_write_q <= 1'b1;
        low_count_q  <= 1;
      end else begin
        low_count_q <= low_count_q + 1;
      end
      if (fuse_req_i.strobe === 1'b1) protocol("strobe high in reset");
      in_access_q    <= 1'b0;
      hold_q         <= 1'b0;
      read_good_q    <= 1'b0;
      strobe_count_q <= 0;
    end else if (fuse_req_i.strobe) begin
      // Strobe cycle. A rise checks the setup cycle and the low time before it.
      rise   = !prev_q.strobe;
      marred = rise ? 1'b0 : marred_q;
      count  = rise ? 1 : strobe_count_q + 1;
      if (rise) begin
        if (!same_fields(prev_q, fuse_req_i) || hold_q) begin
          protocol($sformatf("strobe rose without a setup cycle (%p after %p)", fuse_req_i, prev_q
                   ));
        end
        if (last_write_q && low_count_q < FuseRecoveryMin) begin
          violation(
              $sformatf(
              "strobe low for %0d cycles after a pulse, minimum %0d", low_count_q, FuseRecoveryMin
              ));
          marred = 1'b1;
        end
        in_access_q  <= 1'b1;
        low_before_q <= low_count_q;
      end else if (!same_fields(prev_q, fuse_req_i)) begin
        protocol($sformatf("fields changed during the strobe (%p after %p)", fuse_req_i, prev_q));
      end
      marred_q       <= marred;
      strobe_count_q <= count;
      hold_q         <= 1'b0;
      if (!fuse_req_i.write && 32'(fuse_req_i.record) < Records) begin
        read_q      <= contents(fuse_req_i.record);
        read_good_q <= !marred && count >= FuseReadStrobeMin;
      end else begin
        read_good_q <= 1'b0;
      end
    end else if (prev_q.strobe && in_access_q) begin
      // Hold cycle: the access completes
      if (!same_fields(prev_q, fuse_req_i)) begin
        protocol($sformatf("fields changed in the hold cycle (%p after %p)", fuse_req_i, prev_q));
      end
      op               = '0;
      op.write         = prev_q.write;
      op.record        = prev_q.record;
      op.bit_index     = prev_q.write ? prev_q.bit_index : 5'd0;
      op.strobe_cycles = 16'(strobe_count_q);
      op.low_cycles    = 16'(low_before_q);
      if (prev_q.write) begin
        if (strobe_count_q < FusePulseMin) begin
          violation($sformatf(
                    "program pulse of %0d cycles, minimum %0d", strobe_count_q, FusePulseMin));
          short_pulses++;
        end else if (strobe_count_q > FusePulseMax) begin
          violation($sformatf(
                    "program pulse of %0d cycles, maximum %0d", strobe_count_q, FusePulseMax));
        end
        void'(blow(prev_q.record, prev_q.bit_index, !marred_q && strobe_count_q >= FusePulseMin));
      end else begin
        if (strobe_count_q < FuseReadStrobeMin) begin
          violation($sformatf(
                    "read strobe of %0d cycles, minimum %0d", strobe_count_q, FuseReadStrobeMin));
        end else if (strobe_count_q > FuseReadStrobeMax) begin
          violation($sformatf(
                    "read strobe of %0d cycles, maximum %0d", strobe_count_q, FuseReadStrobeMax));
        end
        reads++;
        op.rdata = fuse_rsp_o.rdata;
      end
      log_op(op);
      last_write_q <= prev_q.write;
      in_access_q  <= 1'b0;
      hold_q       <= 1'b1;
      low_count_q  <= 1;
    end else begin
      hold_q      <= 1'b0;
      low_count_q <= low_count_q + 1;
    end

    prev_q <= host_rst_ni ? fuse_req_i : '0;
  end

  // ==========================================================================
  // Protocol checks
  // ==========================================================================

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
    $error("fuse model: strobe or fields unknown");
  end

endmodule
