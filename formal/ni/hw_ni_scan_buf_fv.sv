// ============================================================================
// hw_ni_scan_buf_fv.sv  SCAN packet buffers between free client and link
// ============================================================================

module hw_ni_scan_buf_fv
  import hw_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       in_valid_i,
    input pkt_flit_t                  in_flit_i,
    input logic      [VcsPerVnet-1:0] vc_free_i,
    input logic      [VcsPerVnet-1:0] credit_available_i,
    input logic                       grant_i
);

  `include "hw_assert.svh"

  localparam int unsigned Buffers = 2;
  localparam int unsigned IndexWidth = $clog2(MaxPacketFlits);
  localparam int unsigned FillWidth = $clog2(MaxPacketFlits + 1);

  // Buffer states, encoded as in hw_ni_scan_buf
  localparam logic [1:0] Empty = 2'd0;
  localparam logic [1:0] Fill = 2'd1;
  localparam logic [1:0] Ready = 2'd2;
  localparam logic [1:0] Open = 2'd3;

  logic in_ready;
  logic req;
  pkt_flit_t flit;
  logic vc;
  logic [1:0] open_count;

  hw_ni_scan_buf u_buf (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .in_valid_i        (in_valid_i),
      .in_ready_o        (in_ready),
      .in_flit_i         (in_flit_i),
      .vc_free_i         (vc_free_i),
      .credit_available_i(credit_available_i),
      .req_o             (req),
      .grant_i           (grant_i),
      .flit_o            (flit),
      .vc_o              (vc),
      .open_count_o      (open_count)
  );

  logic unused_outputs;
  assign unused_outputs = ^{flit, vc, open_count};

`ifdef FORMAL
  `include "hw_fv_reset.svh"

  // ==========================================================================
  // Client and link
  // ==========================================================================

  // A packet is at most MaxPacketFlits flits long, and the link grants only
  // a request. The flits of the packet being handed over are counted here,
  // and each buffer keeps the length of the packet last written into it.
  logic f_push;
  logic [FillWidth-1:0] f_count_q;
  logic f_write_q;
  logic [Buffers-1:0][FillWidth-1:0] f_length_q;

  assign f_push = in_valid_i && in_ready;

  always_comb begin
    if (f_push && (f_count_q == FillWidth'(MaxPacketFlits - 1))) begin
      assume (in_flit_i.tail);
    end
    if (grant_i) begin
      assume (req);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      f_count_q  <= '0;
      f_write_q  <= 1'b0;
      f_length_q <= '0;
    end else if (f_push) begin
      f_count_q <= in_flit_i.tail ? '0 : f_count_q + 1'b1;
      if (in_flit_i.tail) begin
        f_write_q <= !f_write_q;
        f_length_q[f_write_q] <= f_count_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  for (genvar b = 0; b < Buffers; b++) begin : gen_buffer
    logic [1:0] state;
    logic [IndexWidth-1:0] read;
    logic [FillWidth-1:0] length;
    logic writing;
    logic [MaxPacketFlits-1:0] filled_ok;
    logic [MaxPacketFlits-1:0] framed_ok;

    assign state   = u_buf.state_q[b];
    assign read    = u_buf.read_q[b];
    assign length  = f_length_q[b];
    assign writing = (f_write_q == 1'(b)) && (f_count_q != '0);

    // Entries below the fill hold no tail, and a whole packet has its tail
    // in its last entry only
    for (genvar i = 0; i < MaxPacketFlits; i++) begin : gen_entry
      assign filled_ok[i] = (FillWidth'(i) >= f_count_q) || !u_buf.mem_q[b][i].tail;
      assign framed_ok[i] = (FillWidth'(i) >= length)
          || (u_buf.mem_q[b][i].tail == (FillWidth'(i) == length - 1'b1));
    end

    // The read index stays inside the buffer and inside the packet written
    ScanBufReadInside_P :
    assert property (@(posedge clk_i) f_first || read < IndexWidth'(MaxPacketFlits));
    ScanBufReadIdle_P :
    assert property (@(posedge clk_i) f_first || state == Open || read == '0);
    ScanBufReadInPacket_P :
    assert property (@(posedge clk_i) f_first || state != Open || FillWidth'(read) < length);

    // Each state against the counts kept here
    ScanBufEmpty_L :
    assert property (@(posedge clk_i) f_first || state != Empty || !writing);
    ScanBufFill_L :
    assert property (@(posedge clk_i) f_first || state != Fill || (writing && filled_ok == '1));
    ScanBufWhole_L :
    assert property (@(posedge clk_i) f_first || !(state == Ready || state == Open)
        || (!writing && length != '0 && length <= FillWidth'(MaxPacketFlits)
            && framed_ok == '1));
    ScanBufOpened_L :
    assert property (@(posedge clk_i) f_first || state != Open || read != '0);
  end

  ScanBufWriteTurn_L :
  assert property (@(posedge clk_i) f_first || (u_buf.write_sel_q == f_write_q
      && u_buf.fill_q[f_write_q] == f_count_q && u_buf.fill_q[!f_write_q] == '0
      && f_count_q < FillWidth'(MaxPacketFlits)));

  // A packet of the longest length sent from the last entry, and two open
  // packets, against vacuous proofs
  ScanBufReadLast_C :
  cover property (@(posedge clk_i) !f_first && grant_i
                  && u_buf.read_q[u_buf.pick] == IndexWidth'(MaxPacketFlits - 1));
  ScanBufTwoOpen_C :
  cover property (@(posedge clk_i) !f_first && (u_buf.open == 2'b11));
`endif

endmodule
