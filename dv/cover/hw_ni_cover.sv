// ============================================================================
// hw_ni_cover.sv  Network interface cover points on the link ports
// ============================================================================

module hw_ni_cover
  import hw_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input link_flit_t link_in_i,
    input logic       fence_i,
    input logic       pwr_ok_i
);

  // Inbound packets open on each VC of CTRL and SCAN
  logic [NumVcs-1:0] open_q;
  logic [VcIndexWidth-1:0] index;
  logic fence_q;
  logic pwr_ok_q;
  logic mid_packet;

  assign index = {link_in_i.flit.ctrl.vnet, link_in_i.flit.ctrl.vc};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q   <= '0;
      fence_q  <= 1'b0;
      pwr_ok_q <= 1'b0;
    end else begin
      fence_q  <= fence_i;
      pwr_ok_q <= pwr_ok_i;
      if (link_in_i.valid) begin
        open_q[index] <= !link_in_i.flit.ctrl.ftype[1];
      end
    end
  end

  assign mid_packet = (open_q[{VNET_CTRL, 1'b0}] || open_q[{VNET_CTRL, 1'b1}] ||
                       open_q[{VNET_SCAN, 1'b0}] || open_q[{VNET_SCAN, 1'b1}]);

  // Fence starts while body flits of an inbound packet are still to come
  NiFenceMidPacket_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fence_i && !fence_q && mid_packet);

  // Power falls while an inbound packet holds a VC
  NiPowerOffMidPacket_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pwr_ok_q && !pwr_ok_i && mid_packet);

endmodule

bind hw_ni hw_ni_cover u_ni_cover (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .link_in_i(link_in_i),
    .fence_i  (fence_i),
    .pwr_ok_i (pwr_ok_i)
);
