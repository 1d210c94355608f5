// ============================================================================
// hw_ni_scan_buf.sv  Two SCAN packet buffers of the hub-mode NI
// ============================================================================

module hw_ni_scan_buf
  import hw_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Client side
    input  logic                         in_valid_i,
    output logic                         in_ready_o,
    input  pkt_flit_t                    in_flit_i,
    // Router SCAN VCs
    input  logic      [VcsPerVnet-1:0]   vc_free_i,
    input  logic      [VcsPerVnet-1:0]   credit_available_i,
    // Link request and grant
    output logic                         req_o,
    input  logic                         grant_i,
    output pkt_flit_t                    flit_o,
    output logic                         vc_o,
    output logic      [           1:0]   open_count_o
);

  `include "hw_assert.svh"

  localparam int unsigned Buffers = 2;
  localparam int unsigned IndexWidth = $clog2(MaxPacketFlits);
  localparam int unsigned FillWidth = $clog2(MaxPacketFlits + 1);

  typedef enum logic [1:0] {
    BUF_EMPTY = 2'd0,
    BUF_FILL  = 2'd1,
    BUF_READY = 2'd2,
    BUF_OPEN  = 2'd3
  } buf_state_e;

  buf_state_e [Buffers-1:0] state_q, state_d;
  pkt_flit_t mem_q[Buffers][MaxPacketFlits];
  logic [Buffers-1:0][FillWidth-1:0] fill_q;
  logic [Buffers-1:0][IndexWidth-1:0] read_q;
  logic [Buffers-1:0] vc_q;
  logic write_sel_q;
  logic open_sel_q;

  logic push;
  logic [Buffers-1:0] open;
  logic [Buffers-1:0] can_send;
  logic older;
  logic younger;
  logic can_open;
  logic open_vc;
  logic pick;
  logic opening;
  pkt_flit_t pick_flit;

  // ==========================================================================
  // Writes
  // ==========================================================================

  // Packets are written into the buffers in turn. A head waits until its buffer
  // is empty, and the rest of the packet is never stalled.
  assign in_ready_o = (state_q[write_sel_q] == BUF_EMPTY) || (state_q[write_sel_q] == BUF_FILL);
  assign push       = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[write_sel_q][fill_q[write_sel_q][IndexWidth-1:0]] <= in_flit_i;
    end
  end

  // ==========================================================================
  // Link side
  // ==========================================================================

  // Buffers open in the order written, so heads leave in hand-over order. The
  // older open packet has the first claim on a grant, then the younger one,
  // then the packet that opens.
  for (genvar b = 0; b < Buffers; b++) begin : gen_side
    assign open[b]     = (state_q[b] == BUF_OPEN);
    assign can_send[b] = open[b] && credit_available_i[vc_q[b]];
  end

  assign older    = (open == 2'b11) ? open_sel_q : !open[0];
  assign younger  = !older;
  assign open_vc  = !vc_free_i[0];
  assign can_open = (state_q[open_sel_q] == BUF_READY) && (vc_free_i != '0);

  always_comb begin
    pick    = open_sel_q;
    opening = 1'b0;
    if (can_send[older]) begin
      pick = older;
    end else if (can_send[younger]) begin
      pick = younger;
    end else begin
      opening = can_open;
    end
  end

  assign req_o = (can_send != '0) || can_open;
  assign flit_o = pick_flit;
  assign vc_o = opening ? open_vc : vc_q[pick];

  // The read index never passes the last entry (ScanBufReadInside_A), but its
  // bits can name 9 to 15. Those values read the last entry so that simulation
  // and every netlist give the same flit.
  assign pick_flit = (read_q[pick] < IndexWidth'(MaxPacketFlits)) ? mem_q[pick][read_q[pick]]
                                                                   : mem_q[pick][MaxPacketFlits-1];

  // ==========================================================================
  // Buffer state
  // ==========================================================================

  always_comb begin
    state_d = state_q;
    if (push) begin
      state_d[write_sel_q] = in_flit_i.tail ? BUF_READY : BUF_FILL;
    end
    if (grant_i) begin
      state_d[pick] = pick_flit.tail ? BUF_EMPTY : BUF_OPEN;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= {Buffers{BUF_EMPTY}};
      fill_q      <= '0;
      read_q      <= '0;
      vc_q        <= '0;
      write_sel_q <= 1'b0;
      open_sel_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      if (push) begin
        fill_q[write_sel_q] <= in_flit_i.tail ? '0 : fill_q[write_sel_q] + 1'b1;
        if (in_flit_i.tail) begin
          write_sel_q <= !write_sel_q;
        end
      end
      if (grant_i) begin
        read_q[pick] <= pick_flit.tail ? '0 : read_q[pick] + 1'b1;
        if (opening) begin
          vc_q[pick] <= open_vc;
          open_sel_q <= !open_sel_q;
        end
      end
    end
  end

  assign open_count_o = {1'b0, open[0]} + {1'b0, open[1]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Hand-over order numbering
  logic [Buffers-1:0] opened_q;
  logic [1:0] written_q;
  logic [1:0] granted_q;
  logic [Buffers-1:0][1:0] number_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opened_q  <= '0;
      written_q <= '0;
      granted_q <= '0;
      number_q  <= '0;
    end else begin
      opened_q <= open;
      if (push && in_flit_i.head) begin
        written_q <= written_q + 1'b1;
        number_q[write_sel_q] <= written_q;
      end
      if (grant_i && opening) begin
        granted_q <= granted_q + 1'b1;
      end
    end
  end

  `HW_ASSERT_HANDSHAKE(ScanBufInHandshake_A, in_valid_i, in_ready_o, in_flit_i)
  `HW_ASSERT(ScanBufHeadIntoEmpty_A, push && in_flit_i.head |-> state_q[write_sel_q] == BUF_EMPTY)
  `HW_ASSERT(ScanBufBodyIntoFill_A, push && !in_flit_i.head |-> state_q[write_sel_q] == BUF_FILL)
  `HW_ASSERT(ScanBufReadyToTail_A, state_q[write_sel_q] == BUF_FILL |-> in_ready_o)
  `HW_ASSERT(ScanBufFits_A, push |-> fill_q[write_sel_q] < FillWidth'(MaxPacketFlits))
  `HW_ASSERT(ScanBufTailLast_A,
             push && (fill_q[write_sel_q] == FillWidth'(MaxPacketFlits - 1)) |-> in_flit_i.tail)
  `HW_ASSERT(ScanBufGrantRequested_A, grant_i |-> req_o)
  `HW_ASSERT(ScanBufOpenOnVc_A, (open == 2'b11) |-> vc_q[0] != vc_q[1])
  `HW_ASSERT(ScanBufOpenFreeVc_A, grant_i && opening |-> vc_free_i[open_vc])
  `HW_ASSERT(ScanBufSendWithCredit_A, grant_i && !opening |-> credit_available_i[vc_q[pick]])
  `HW_ASSERT(ScanBufHeadOpens_A, grant_i |-> pick_flit.head == opening)
  `HW_ASSERT(ScanBufHeadsInOrder_A, grant_i && opening |-> number_q[pick] == granted_q)
  `HW_ASSERT(ScanBufAtMostTwo_A, written_q - granted_q <= 2'd2)
  `HW_ASSERT(ScanBufOlderFirst_A,
             grant_i && can_send[older] |-> pick == older)
  `HW_ASSERT(ScanBufOpenStays_A, (opened_q & ~open) != '0 |-> $past(grant_i && pick_flit.tail))

  // Read index bounds
  logic [Buffers-1:0][FillWidth-1:0] length_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      length_q <= '0;
    end else if (push && in_flit_i.tail) begin
      length_q[write_sel_q] <= fill_q[write_sel_q] + 1'b1;
    end
  end

  for (genvar b = 0; b < Buffers; b++) begin : gen_read_assert
    `HW_ASSERT(ScanBufReadInside_A, read_q[b] < IndexWidth'(MaxPacketFlits))
    `HW_ASSERT(ScanBufReadIdle_A, !open[b] |-> read_q[b] == '0)
    `HW_ASSERT(ScanBufReadInPacket_A, open[b] |-> FillWidth'(read_q[b]) < length_q[b])
  end

endmodule
