// ============================================================================
// hw_ni_msg.sv  Unit message arbiter, credit return and packetizer
// ============================================================================

module hw_ni_msg #(
    parameter hw_pkg::ep_port_e EpPort = hw_pkg::EP_CLUSTER
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic               [hw_pkg::CoordWidth-1:0] x_i,
    input  logic               [hw_pkg::CoordWidth-1:0] y_i,
    // Register unit answers
    input  logic                                        answer_valid_i,
    output logic                                        answer_ready_o,
    input  hw_ni_pkg::answer_t                          answer_i,
    // Unit messages
    input  logic               [  hw_pkg::NumUnits-1:0] msg_valid_i,
    output logic               [  hw_pkg::NumUnits-1:0] msg_ready_o,
    input  hw_pkg::msg_t       [  hw_pkg::NumUnits-1:0] msg_i,
    // CTRL credits due
    input  logic               [                   1:0] ctrl_credits_i,
    input  logic               [                   1:0] scan_credits_i,
    // Outbound CTRL queue
    output logic                                        out_valid_o,
    input  logic                                        out_ready_i,
    output hw_pkg::pkt_flit_t                           out_flit_o
);

  import hw_pkg::*;
  import hw_ni_pkg::*;

  `include "hw_assert.svh"

  // Source UNIT_REGS carries register answers, and the last source
  // carries credit messages.
  localparam int unsigned NumSources = NumUnits + 1;
  localparam int unsigned SourceRegs = int'(UNIT_REGS);
  localparam int unsigned SourceCredit = NumUnits;
  localparam int unsigned SourceWidth = $clog2(NumSources);

  // ==========================================================================
  // Credit counters
  // ==========================================================================

  logic [CreditCountWidth-1:0] ctrl_credits_q;
  logic [CreditCountWidth-1:0] scan_credits_q;
  logic [CreditCountWidth:0] ctrl_credits_sum;
  logic [CreditCountWidth:0] scan_credits_sum;
  logic credit_pending;
  logic credit_taken;
  credit_fields_t credit_fields;

  assign credit_pending = (ctrl_credits_q != '0) || (scan_credits_q != '0);

  // Late credits roll over
  assign ctrl_credits_sum = (CreditCountWidth + 1)'(credit_taken ? '0 : ctrl_credits_q) +
      (CreditCountWidth + 1)'(ctrl_credits_i);
  assign scan_credits_sum = (CreditCountWidth + 1)'(credit_taken ? '0 : scan_credits_q) +
      (CreditCountWidth + 1)'(scan_credits_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_credits_q <= '0;
      scan_credits_q <= '0;
    end else begin
      ctrl_credits_q <= ctrl_credits_sum[CreditCountWidth] ? '1 :
          ctrl_credits_sum[CreditCountWidth-1:0];
      scan_credits_q <= scan_credits_sum[CreditCountWidth] ? '1 :
          scan_credits_sum[CreditCountWidth-1:0];
    end
  end

  always_comb begin
    credit_fields      = '0;
    credit_fields.ctrl = ctrl_credits_q;
    credit_fields.scan = scan_credits_q;
  end

  // ==========================================================================
  // Source arbitration
  // ==========================================================================

  logic [ NumSources-1:0] source_req;
  logic [ NumSources-1:0] source_grant;
  logic [SourceWidth-1:0] unused_source_index;
  logic                   source_valid;
  msg_t [ NumSources-1:0] source_msg;
  msg_t                   source_pick;
  logic                   stage_free;
  logic                   load;

  always_comb begin
    source_req                      = {credit_pending, msg_valid_i};
    source_req[SourceRegs]          = answer_valid_i;

    source_msg                      = '0;
    source_msg[NumUnits-1:0]        = msg_i;
    source_msg[SourceRegs]          = '0;
    source_msg[SourceRegs].mtype    = answer_i.mtype;
    source_msg[SourceRegs].tag      = answer_i.tag;
    source_msg[SourceRegs].fields   = answer_i.fields;
    source_msg[SourceCredit].mtype  = MSG_CREDIT;
    source_msg[SourceCredit].fields = FieldsWidth'(credit_fields);
  end

  hw_rr_arb #(
      .Num(NumSources)
  ) u_source_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (source_req),
      .advance_i(load),
      .grant_o  (source_grant),
      .index_o  (unused_source_index),
      .valid_o  (source_valid)
  );

  // The select is one-hot because the five sources leave index codes unused.
  always_comb begin
    source_pick = '0;
    for (int unsigned i = 0; i < NumSources; i++) begin
      source_pick = source_pick | (source_msg[i] & {$bits(msg_t) {source_grant[i]}});
    end
  end

  assign load           = stage_free && source_valid;
  assign answer_ready_o = load && source_grant[SourceRegs];
  assign credit_taken   = load && source_grant[SourceCredit];

  always_comb begin
    msg_ready_o            = source_grant[NumUnits-1:0] & {NumUnits{load}};
    msg_ready_o[UNIT_REGS] = 1'b0;
  end

  // ==========================================================================
  // Packetizer
  // ==========================================================================

  logic  stage_valid_q;
  logic  stage_tail_q;
  msg_t  stage_q;
  head_t head;
  logic  flit_done;
  logic  last_flit;

  always_comb begin
    head          = '0;
    head.dst.port = EP_CTRL;
    head.src.x    = x_i;
    head.src.y    = y_i;
    head.src.port = EpPort;
    head.mtype    = stage_q.mtype;
    head.len      = stage_q.has_data ? LengthWidth'(2) : LengthWidth'(1);
    head.tag      = stage_q.tag;
    head.la_port  = PORT_LOCAL;
    head.fields   = stage_q.fields;
  end

  assign out_valid_o        = stage_valid_q;
  assign out_flit_o.head    = !stage_tail_q;
  assign out_flit_o.tail    = stage_tail_q || !stage_q.has_data;
  assign out_flit_o.payload = stage_tail_q ? stage_q.data : head;

  assign flit_done          = out_valid_o && out_ready_i;
  assign last_flit          = flit_done && out_flit_o.tail;
  assign stage_free         = !stage_valid_q || last_flit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_tail_q  <= 1'b0;
      stage_q       <= '0;
    end else begin
      if (load) begin
        stage_valid_q <= 1'b1;
        stage_tail_q  <= 1'b0;
        stage_q       <= source_pick;
      end else if (last_flit) begin
        stage_valid_q <= 1'b0;
        stage_tail_q  <= 1'b0;
      end else if (flit_done) begin
        stage_tail_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  for (genvar u = 0; u < NumUnits; u++) begin : gen_msg_assert
    if (u != UNIT_REGS) begin : gen_unit
      `HW_ASSERT_HANDSHAKE(MsgInHandshake_A, msg_valid_i[u], msg_ready_o[u], msg_i[u])
    end
  end

  `HW_ASSERT_HANDSHAKE(MsgOutHandshake_A, out_valid_o, out_ready_i, out_flit_o)
  `HW_ASSERT(MsgCreditNoSaturate_A,
             !ctrl_credits_sum[CreditCountWidth] && !scan_credits_sum[CreditCountWidth])
  `HW_ASSERT(MsgOneSource_A, $onehot0(source_grant & {NumSources{load}}))

endmodule
