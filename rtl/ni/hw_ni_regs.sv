// ============================================================================
// hw_ni_regs.sv  Cluster register access and NI registers
// ============================================================================

module hw_ni_regs (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                 [  hw_pkg::CoordWidth-1:0] x_i,
    input  logic                 [  hw_pkg::CoordWidth-1:0] y_i,
    input  logic                 [hw_pkg::ClusterWidth-1:0] cluster_i,
    input  logic                                            pwr_ok_i,
    input  logic                                            fence_i,
    input  logic                                            abort_i,
    input  logic                                            unknown_i,
    // Commands from dispatch
    input  logic                                            cmd_valid_i,
    output logic                                            cmd_ready_o,
    input  hw_ni_pkg::regs_cmd_t                            cmd_i,
    // Cluster register bus
    output hw_pkg::reg_req_t                                reg_req_o,
    input  hw_pkg::reg_rsp_t     [    hw_pkg::NumUnits-1:0] reg_rsp_i,
    // Answers to the controller
    output logic                                            answer_valid_o,
    input  logic                                            answer_ready_i,
    output hw_ni_pkg::answer_t                              answer_o
);

  import hw_pkg::*;
  import hw_reg_pkg::*;
  import hw_ni_pkg::*;

  `include "hw_assert.svh"

  localparam int unsigned AnswerCountWidth = $clog2(AnswerDepth + 1);
  localparam int unsigned UnitAddrWidth = RegAddrWidth - UnitAddrLsb;
  localparam int unsigned UnitIndexWidth = $clog2(NumUnits);

  // ==========================================================================
  // Access stage
  // ==========================================================================

  logic                             access_valid_q;
  regs_cmd_t                        access_q;
  logic                             reply_valid_q;
  regs_cmd_t                        reply_q;
  logic      [AnswerCountWidth-1:0] answer_count;
  logic                             answer_push;
  logic                             answer_in_ready;
  logic      [AnswerCountWidth+1:0] in_flight;

  // Room is reserved for every access in the pipeline, so it never stalls.
  assign in_flight = (AnswerCountWidth + 2)'(answer_count) +
      (AnswerCountWidth + 2)'(access_valid_q) + (AnswerCountWidth + 2)'(reply_valid_q);
  assign cmd_ready_o = in_flight < (AnswerCountWidth + 2)'(AnswerDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_valid_q <= 1'b0;
      access_q       <= '0;
      reply_valid_q  <= 1'b0;
      reply_q        <= '0;
    end else begin
      access_valid_q <= cmd_valid_i && cmd_ready_o;
      if (cmd_valid_i && cmd_ready_o) begin
        access_q <= cmd_i;
      end
      reply_valid_q <= access_valid_q;
      if (access_valid_q) begin
        reply_q <= access_q;
      end
    end
  end

  always_comb begin
    reg_req_o.valid = access_valid_q && (access_q.op != REGS_OP_REJECT);
    reg_req_o.write = (access_q.op == REGS_OP_WRITE);
    reg_req_o.host  = HOST_NONE;
    reg_req_o.addr  = access_q.addr;
    reg_req_o.wdata = access_q.wdata;
  end

  // ==========================================================================
  // NI registers
  // ==========================================================================

  logic     [            31:0] scratch_q;
  logic     [UnknownWidth-1:0] unknown_q;
  logic                        unknown_seen_q;
  logic                        own_access;
  reg_rsp_t                    own_rsp_d;
  reg_rsp_t                    own_rsp_q;

  assign own_access = reg_req_o.valid &&
      (access_q.addr[RegAddrWidth-1:UnitAddrLsb] == UnitAddrWidth'(UNIT_REGS));

  always_comb begin
    own_rsp_d = '0;
    unique case (access_q.addr[UnitAddrLsb-1:0])
      CREG_NI_ID: begin
        own_rsp_d.rdata[3:0]  = cluster_i;
        own_rsp_d.rdata[7:4]  = 4'(x_i);
        own_rsp_d.rdata[11:8] = 4'(y_i);
        own_rsp_d.error       = reg_req_o.write;
      end
      CREG_NI_STATUS: begin
        own_rsp_d.rdata[0] = pwr_ok_i;
        own_rsp_d.rdata[1] = fence_i;
        own_rsp_d.rdata[2] = abort_i;
        own_rsp_d.error    = reg_req_o.write;
      end
      CREG_NI_UNKNOWN: begin
        own_rsp_d.rdata = 32'(unknown_q);
        own_rsp_d.error = reg_req_o.write;
      end
      CREG_NI_SCRATCH: own_rsp_d.rdata = scratch_q;
      default: own_rsp_d.error = 1'b1;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scratch_q <= '0;
      unknown_q <= '0;
      unknown_seen_q <= 1'b0;
      own_rsp_q <= '0;
    end else begin
      if (own_access) begin
        own_rsp_q <= own_rsp_d;
      end
      if (own_access && reg_req_o.write &&
          (access_q.addr[UnitAddrLsb-1:0] == CREG_NI_SCRATCH)) begin
        scratch_q <= access_q.wdata;
      end
      // The count is taken one cycle late to keep it off the dispatch path.
      unknown_seen_q <= unknown_i;
      if (unknown_seen_q && (unknown_q != '1)) begin
        unknown_q <= unknown_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Reply stage
  // ==========================================================================

  logic          [UnitAddrWidth-1:0] reply_unit;
  reg_rsp_t                          reply_rsp;
  compl_fields_t                     compl;
  answer_t                           answer_d;

  logic                              unused_reply;

  assign reply_unit   = reply_q.addr[RegAddrWidth-1:UnitAddrLsb];
  assign unused_reply = ^{reply_q.wdata, reply_q.addr[UnitAddrLsb-1:0]};

  // Other units answer here
  always_comb begin
    reply_rsp = '{error: 1'b1, rdata: '0};
    if (reply_unit == UnitAddrWidth'(UNIT_REGS)) begin
      reply_rsp = own_rsp_q;
    end else if (reply_unit < UnitAddrWidth'(NumUnits)) begin
      reply_rsp = reg_rsp_i[reply_unit[UnitIndexWidth-1:0]];
    end
  end

  always_comb begin
    compl          = '0;
    compl.unit     = UNIT_REGS;
    compl.status   = reply_rsp.error ? STATUS_ERROR : STATUS_OK;
    answer_d.tag   = reply_q.tag;
    answer_d.mtype = MSG_COMPL;
    unique case (reply_q.op)
      REGS_OP_READ: begin
        if (!reply_rsp.error) begin
          answer_d.mtype = MSG_RD_DATA;
        end
      end
      REGS_OP_REJECT: begin
        compl.unit   = reply_q.unit;
        compl.status = reply_q.status;
      end
      default: ;
    endcase
    answer_d.fields = (answer_d.mtype == MSG_RD_DATA) ? reply_rsp.rdata : FieldsWidth'(compl);
  end

  assign answer_push = reply_valid_q;

  hw_fifo #(
      .Width($bits(answer_t)),
      .Depth(AnswerDepth)
  ) u_answer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (answer_push),
      .in_ready_o (answer_in_ready),
      .in_data_i  (answer_d),
      .out_valid_o(answer_valid_o),
      .out_ready_i(answer_ready_i),
      .out_data_o (answer_o),
      .count_o    (answer_count)
  );

  `HW_ASSERT(RegsAnswerRoom_A, answer_push |-> answer_in_ready)
  `HW_ASSERT(RegsReqKnown_A, !$isunknown(reg_req_o.valid))
  `HW_ASSERT_HANDSHAKE(RegsAnswerHandshake_A, answer_valid_o, answer_ready_i, answer_o)

endmodule
