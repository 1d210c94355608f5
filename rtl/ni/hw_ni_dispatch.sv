// ============================================================================
// hw_ni_dispatch.sv  Cluster command decode and dispatch
// ============================================================================

module hw_ni_dispatch (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        fenced_i,
    input  hw_pkg::status_e                             fence_status_i,
    // Inbound CTRL queue
    input  logic                                        in_valid_i,
    output logic                                        in_ready_o,
    input  hw_pkg::pkt_flit_t                           in_flit_i,
    // Unit command buffers
    output logic                 [hw_pkg::NumUnits-1:0] cmd_valid_o,
    input  logic                 [hw_pkg::NumUnits-1:0] cmd_ready_i,
    output hw_pkg::cmd_t                                cmd_o,
    // Register unit
    output logic                                        regs_valid_o,
    input  logic                                        regs_ready_i,
    output hw_ni_pkg::regs_cmd_t                        regs_cmd_o,
    // Malformed command taken
    output logic                                        unknown_o,
    // CTRL credits due
    output logic                 [                 1:0] credits_o
);

  import hw_pkg::*;
  import hw_ni_pkg::*;

  `include "hw_assert.svh"

  // ==========================================================================
  // Reassembly
  // ==========================================================================

  logic                     have_head_q;
  logic                     long_q;
  logic  [PayloadWidth-1:0] head_q;
  head_t                    head;
  logic                     stray;
  logic                     absorb;
  logic                     complete;
  logic                     take;

  assign head     = head_t'(have_head_q ? head_q : in_flit_i.payload);

  // A body or tail without a head can only follow a framing fault upstream.
  assign stray    = in_valid_i && !have_head_q && !in_flit_i.head;
  assign complete = in_valid_i && in_flit_i.tail && (have_head_q || in_flit_i.head);
  assign absorb   = in_valid_i && !in_flit_i.tail && (have_head_q || in_flit_i.head);
  assign take     = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_head_q <= 1'b0;
      long_q      <= 1'b0;
    end else if (take) begin
      if (in_flit_i.tail) begin
        have_head_q <= 1'b0;
        long_q      <= 1'b0;
      end else if (have_head_q) begin
        long_q <= 1'b1;
      end else if (in_flit_i.head) begin
        have_head_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && in_flit_i.head && !in_flit_i.tail) begin
      head_q <= in_flit_i.payload;
    end
  end

  // ==========================================================================
  // Fence
  // ==========================================================================

  // A packet that sees the fence between head and tail is sunk, even when the
  // fence ends before its tail arrives.
  logic    fence_seen_q;
  status_e fence_seen_status_q;
  logic    fenced;
  status_e fence_status;

  assign fenced       = fenced_i || fence_seen_q;
  assign fence_status = fenced_i ? fence_status_i : fence_seen_status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_seen_q        <= 1'b0;
      fence_seen_status_q <= STATUS_FENCED;
    end else if (take && in_flit_i.tail) begin
      fence_seen_q <= 1'b0;
    end else if (fenced_i && (absorb || have_head_q)) begin
      fence_seen_q        <= 1'b1;
      fence_seen_status_q <= fence_status_i;
    end
  end

  // ==========================================================================
  // Decode
  // ==========================================================================

  logic  known;
  logic  two_flits;
  logic  malformed;
  logic  to_regs;
  unit_e unit;
  logic  unused_head;

  always_comb begin
    known     = 1'b1;
    two_flits = 1'b0;
    unit      = UNIT_REGS;
    unique case (head.mtype)
      MSG_REG_WR: two_flits = 1'b1;
      MSG_REG_RD: ;
      MSG_MBIST_RUN: unit = UNIT_MBIST;
      MSG_LRC_CMD: unit = UNIT_LRC;
      default: known = 1'b0;
    endcase
  end

  // Flit count per type
  assign malformed  = !known || (two_flits ? (!have_head_q || long_q) : have_head_q);
  assign to_regs    = fenced || malformed || (unit == UNIT_REGS);
  assign unused_head = ^{head.dst, head.src, head.len, head.la_port};

  always_comb begin
    regs_cmd_o.tag    = head.tag;
    regs_cmd_o.addr   = head.fields[RegAddrWidth-1:0];
    regs_cmd_o.wdata  = in_flit_i.payload[31:0];
    regs_cmd_o.unit   = malformed ? UNIT_REGS : unit;
    regs_cmd_o.status = fenced ? fence_status : STATUS_ERROR;
    if (fenced || malformed) begin
      regs_cmd_o.op = REGS_OP_REJECT;
    end else if (head.mtype == MSG_REG_WR) begin
      regs_cmd_o.op = REGS_OP_WRITE;
    end else begin
      regs_cmd_o.op = REGS_OP_READ;
    end
  end

  // ==========================================================================
  // Unit command slot
  // ==========================================================================

  logic [NumUnits-1:0] cmd_valid_q;
  logic [NumUnits-1:0] cmd_valid_d;
  cmd_t                cmd_q;
  logic                cmd_done;
  logic                slot_free;
  logic                load_cmd;

  assign cmd_done  = (cmd_valid_q & cmd_ready_i) != '0;
  assign slot_free = (cmd_valid_q == '0) || cmd_done;
  assign load_cmd  = complete && !to_regs && slot_free;

  always_comb begin
    cmd_valid_d = cmd_done ? '0 : cmd_valid_q;
    if (load_cmd) begin
      cmd_valid_d       = '0;
      cmd_valid_d[unit] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= '0;
      cmd_q       <= '0;
    end else begin
      cmd_valid_q <= cmd_valid_d;
      if (load_cmd) begin
        cmd_q.mtype  <= head.mtype;
        cmd_q.tag    <= head.tag;
        cmd_q.fields <= head.fields;
      end
    end
  end

  assign cmd_valid_o  = cmd_valid_q;
  assign cmd_o        = cmd_q;

  // ==========================================================================
  // Handshakes and credits
  // ==========================================================================

  assign regs_valid_o = complete && to_regs;
  assign in_ready_o   = stray || absorb || (complete && (to_regs ? regs_ready_i : slot_free));
  assign unknown_o    = take && complete && malformed;
  assign credits_o    = 2'(regs_valid_o && regs_ready_i) + 2'(cmd_done);

  `HW_ASSERT(DispatchNoStray_A, !stray)
  `HW_ASSERT(DispatchFencedNoCmd_A, fenced |-> !load_cmd)
  `HW_ASSERT(DispatchFencedReject_A, fenced_i && regs_valid_o |-> regs_cmd_o.op == REGS_OP_REJECT)
  `HW_ASSERT(DispatchFencedStatus_A,
             fenced_i && regs_valid_o |-> regs_cmd_o.status == fence_status_i)
  `HW_ASSERT(DispatchFenceHeld_A, fence_seen_q |-> have_head_q)
  `HW_ASSERT(DispatchCmdOneHot_A, $onehot0(cmd_valid_q))
  `HW_ASSERT(DispatchCmdUnit_A, !cmd_valid_q[UNIT_REGS] && !cmd_valid_q[UNIT_SCAN])
  `HW_ASSERT_HANDSHAKE(DispatchCmdHandshake_A, cmd_valid_o != '0, cmd_done, {cmd_valid_o, cmd_o})

endmodule
