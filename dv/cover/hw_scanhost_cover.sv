// ============================================================================
// hw_scanhost_cover.sv  Scan host cover points on its ports
// ============================================================================

module hw_scanhost_cover
  import hw_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      scan_valid_i,
    input logic      scan_ready_o,
    input pkt_flit_t scan_flit_i,
    input logic      abort_i,
    input scan_req_t scan_req_o
);

  logic open_q;
  logic shifted_q;
  logic paused_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q    <= 1'b0;
      shifted_q <= 1'b0;
      paused_q  <= 1'b0;
    end else begin
      if (scan_valid_i && scan_ready_o) begin
        open_q <= !scan_flit_i.tail;
      end
      shifted_q <= scan_req_o.shift;
      if (scan_req_o.capture || abort_i || scan_req_o.shift) begin
        paused_q <= 1'b0;
      end else if (shifted_q) begin
        paused_q <= 1'b1;
      end
    end
  end

  // Abort while a scan packet is half taken
  ScanAbortMidPacket_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_i && open_q);

  // Shifting stops for want of data and goes on before the capture
  ScanShiftStall_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) paused_q && scan_req_o.shift);

endmodule

bind hw_scanhost hw_scanhost_cover u_scanhost_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .scan_valid_i(scan_valid_i),
    .scan_ready_o(scan_ready_o),
    .scan_flit_i (scan_flit_i),
    .abort_i     (abort_i),
    .scan_req_o  (scan_req_o)
);
