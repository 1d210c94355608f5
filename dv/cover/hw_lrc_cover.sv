// ============================================================================
// hw_lrc_cover.sv  Repair cache cover points on the mailbox and chain
// ============================================================================

module hw_lrc_cover
  import hw_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        req_valid_o,
    input logic        req_ready_i,
    input pkt_flit_t   req_flit_o,
    input logic        rsp_valid_i,
    input logic        rsp_ready_o,
    input pkt_flit_t   rsp_flit_i,
    input logic        pwr_ok_i,
    input repair_req_t repair_req_o
);

  localparam int unsigned CountWidth = 4;

  // ==========================================================================
  // Retry crossing its own late grant
  // ==========================================================================

  head_t req_head;
  head_t rsp_head;
  logic sent;
  logic answered;
  logic [TagWidth-1:0] tag_q;
  logic [CountWidth-1:0] sends_q;
  logic [CountWidth-1:0] answers_q;
  logic late_grant_q;

  assign req_head = head_t'(req_flit_o.payload);
  assign rsp_head = head_t'(rsp_flit_i.payload);
  assign sent = req_valid_o && req_ready_i && req_flit_o.head && (req_head.mtype == MSG_SPARE_REQ);
  assign answered = rsp_valid_i && rsp_ready_o && rsp_flit_i.head && (rsp_head.tag == tag_q) &&
      (rsp_head.mtype inside {MSG_SPARE_GRANT, MSG_SPARE_REFUSE});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q        <= '0;
      sends_q      <= '0;
      answers_q    <= '0;
      late_grant_q <= 1'b0;
    end else if (sent && ((req_head.tag != tag_q) || (sends_q == '0))) begin
      tag_q        <= req_head.tag;
      sends_q      <= CountWidth'(1);
      answers_q    <= '0;
      late_grant_q <= 1'b0;
    end else begin
      if (sent && (sends_q != '1)) begin
        sends_q <= sends_q + 1'b1;
      end
      if (answered && (answers_q != '1)) begin
        answers_q <= answers_q + 1'b1;
        if ((answers_q == '0) && (sends_q >= 2) && (rsp_head.mtype == MSG_SPARE_GRANT)) begin
          late_grant_q <= 1'b1;
        end
      end
    end
  end

  // The grant of the original arrived after its retry left, and the
  // retry's answer follows it
  LrcRetryCrossesGrant_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      answered && late_grant_q && (answers_q == CountWidth'(1)));

  // ==========================================================================
  // Power fall in mid-shift
  // ==========================================================================

  logic shifting_q;
  logic pwr_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shifting_q <= 1'b0;
      pwr_ok_q   <= 1'b0;
    end else begin
      pwr_ok_q <= pwr_ok_i;
      if (repair_req_o.update || !pwr_ok_i) begin
        shifting_q <= 1'b0;
      end else if (repair_req_o.shift) begin
        shifting_q <= 1'b1;
      end
    end
  end

  LrcPowerFallMidShift_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pwr_ok_q && !pwr_ok_i && shifting_q);

  // Power returns to the cluster
  LrcPowerUp_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !pwr_ok_q && pwr_ok_i);

endmodule

bind hw_lrc hw_lrc_cover u_lrc_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_valid_o (req_valid_o),
    .req_ready_i (req_ready_i),
    .req_flit_o  (req_flit_o),
    .rsp_valid_i (rsp_valid_i),
    .rsp_ready_o (rsp_ready_o),
    .rsp_flit_i  (rsp_flit_i),
    .pwr_ok_i    (pwr_ok_i),
    .repair_req_o(repair_req_o)
);
