// ============================================================================
// hw_sched_sink.sv  Inbound CTRL reassembly and message decode
// ============================================================================

module hw_sched_sink
  import hw_pkg::*;
  import hw_sched_pkg::*;
#(
    parameter int unsigned MeshX = 2,
    parameter int unsigned MeshY = 2
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic      [NumVnets-1:0] rx_valid_i,
    output logic      [NumVnets-1:0] rx_ready_o,
    input  pkt_flit_t [NumVnets-1:0] rx_flit_i,
    output rx_msg_t                  msg_o
);

  `include "hw_assert.svh"

  localparam int unsigned ExtCoordWidth = CoordWidth + 1;

  logic ready_q;
  logic accept;
  logic split;
  logic split_q;
  scan_result_fields_t result_fields;
  scan_result_fields_t result_entry;
  pkt_flit_t flit;
  logic in_message_q;
  head_t head_q;
  head_t head;
  logic [RegDataWidth-1:0] data;
  compl_fields_t compl_fields;
  logic from_cluster;
  rx_msg_t msg_d, msg_q;

  // ==========================================================================
  // Link-rate acceptance
  // ==========================================================================

  // Ready rises in the first cycle after reset, because every answer has room
  // reserved in the completion queue. It falls only for the cycle in which a
  // result's credit is passed on, and the NI's inbound queue holds the next flit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= !split;
    end
  end

  always_comb begin
    rx_ready_o            = '0;
    rx_ready_o[VNET_CTRL] = ready_q;
  end

  assign flit   = rx_flit_i[VNET_CTRL];
  assign accept = rx_valid_i[VNET_CTRL] && ready_q;

  // ==========================================================================
  // Reassembly
  // ==========================================================================

  // Long message bodies dropped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_message_q <= 1'b0;
      head_q       <= '0;
    end else if (accept) begin
      in_message_q <= !flit.tail;
      if (flit.head) begin
        head_q <= head_t'(flit.payload);
      end
    end
  end

  assign head = flit.head ? head_t'(flit.payload) : head_q;
  assign data = flit.head ? '0 : flit.payload[RegDataWidth-1:0];

  // No traffic on other networks
  logic unused_fields;
  assign unused_fields = ^{rx_flit_i[NumVnets-1:1], head.dst, head.len, head.la_port,
                           result_fields.zero, compl_fields.zero, compl_fields.status,
                           compl_fields.info};

  // ==========================================================================
  // Decode
  // ==========================================================================

  assign compl_fields = compl_fields_t'(head.fields);
  assign result_fields = scan_result_fields_t'(head.fields);

  // Result credit kept off the queues
  always_comb begin
    result_entry        = result_fields;
    result_entry.credit = 1'b0;
  end
  assign from_cluster = (ExtCoordWidth'(head.src.x) < ExtCoordWidth'(MeshX)) &&
                        (ExtCoordWidth'(head.src.y) < ExtCoordWidth'(MeshY)) &&
                        (head.src.port == EP_CLUSTER);

  always_comb begin
    msg_d               = '0;
    msg_d.valid         = accept && flit.tail;
    msg_d.from_cluster  = from_cluster;
    msg_d.kind          = KIND_OTHER;
    msg_d.unit          = UNIT_REGS;
    msg_d.final_answer  = 1'b0;
    msg_d.entry.fields  = head.fields;
    msg_d.entry.mtype   = head.mtype;
    msg_d.entry.tag     = head.tag;
    msg_d.entry.cluster = from_cluster ? cluster_of(head.src.x, head.src.y, MeshX) : '0;
    msg_d.entry.data    = data;

    unique case (head.mtype)
      MSG_CREDIT: msg_d.kind = KIND_CREDIT;
      MSG_HEARTBEAT: begin
        msg_d.kind = KIND_HEARTBEAT;
        msg_d.unit = unit_e'(head.fields[1:0]);
      end
      MSG_SCAN_RESULT: begin
        msg_d.kind         = KIND_SCAN;
        msg_d.entry.fields = FieldsWidth'(result_entry);
      end
      MSG_COMPL: begin
        if (compl_fields.unit == UNIT_SCAN) begin
          msg_d.kind = KIND_SCAN;
        end else begin
          msg_d.kind         = KIND_UNIT;
          msg_d.unit         = compl_fields.unit;
          msg_d.final_answer = 1'b1;
        end
      end
      MSG_RD_DATA: begin
        msg_d.kind         = KIND_UNIT;
        msg_d.unit         = UNIT_REGS;
        msg_d.final_answer = 1'b1;
      end
      MSG_MBIST_FAIL: begin
        msg_d.kind = KIND_UNIT;
        msg_d.unit = UNIT_MBIST;
      end
      MSG_LRC_REPORT: begin
        if (from_cluster) begin
          msg_d.kind = KIND_REPORT;
        end
      end
      default:    ;
    endcase
  end

  // ==========================================================================
  // Credit carried by a result
  // ==========================================================================

  rx_msg_t        credit_msg;
  credit_fields_t credit_fields;

  assign split = msg_d.valid && (head.mtype == MSG_SCAN_RESULT) && result_fields.credit;

  always_comb begin
    credit_fields           = '0;
    credit_fields.scan      = 1;
    credit_msg              = msg_q;
    credit_msg.kind         = KIND_CREDIT;
    credit_msg.unit         = UNIT_REGS;
    credit_msg.entry.mtype  = MSG_CREDIT;
    credit_msg.entry.tag    = '0;
    credit_msg.entry.fields = FieldsWidth'(credit_fields);
    credit_msg.entry.data   = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_q   <= '0;
      split_q <= 1'b0;
    end else begin
      msg_q   <= split_q ? credit_msg : msg_d;
      split_q <= split;
    end
  end

  assign msg_o = msg_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT_HANDSHAKE(SinkRxHandshake_A, rx_valid_i[VNET_CTRL], rx_ready_o[VNET_CTRL],
                       rx_flit_i[VNET_CTRL])
  `HW_ASSERT(SinkCtrlOnly_A, rx_valid_i[NumVnets-1:1] == '0)
  `HW_ASSERT(SinkHeadFirst_A, accept && !in_message_q |-> flit.head)
  `HW_ASSERT(SinkNoHeadInside_A, accept && in_message_q |-> !flit.head)
  `HW_ASSERT(SinkLinkRate_A, ready_q && !split |=> rx_ready_o[VNET_CTRL])
  `HW_ASSERT(SinkSplitResult_A, split_q |-> msg_o.valid && (msg_o.kind == KIND_SCAN))
  `HW_ASSERT(SinkSplitCredit_A, split_q |=> msg_o.valid && (msg_o.kind == KIND_CREDIT))
  `HW_ASSERT(SinkNoAcceptInSplit_A, split_q |-> !accept)

endmodule
