// ============================================================================
// hw_rtr_cover.sv  Router cover points on the link ports
// ============================================================================

module hw_rtr_cover
  import hw_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic         [CoordWidth-1:0] x_i,
    input logic         [CoordWidth-1:0] y_i,
    input link_flit_t   [  NumPorts-1:0] in_flit_i,
    input link_flit_t   [  NumPorts-1:0] out_flit_o,
    input link_credit_t [  NumPorts-1:0] out_credit_i
);

  // A head leaves on its VC at most this many cycles after the credit that
  // freed the VC, which is the earliest that the pipeline can reselect it
  localparam int unsigned ReselectWindow = 3;
  localparam int unsigned CountWidth = 4;

  // XY route of a head, from its destination alone
  function automatic port_e xy_route(endpoint_t dst, logic [CoordWidth-1:0] x,
                                     logic [CoordWidth-1:0] y);
    if (dst.x > x) return PORT_EAST;
    if (dst.x < x) return PORT_WEST;
    if (dst.y > y) return PORT_NORTH;
    if (dst.y < y) return PORT_SOUTH;
    if (dst.port == EP_CTRL) return PORT_WEST;
    if (dst.port == EP_ALLOC) return PORT_SOUTH;
    return PORT_LOCAL;
  endfunction

  function automatic logic is_head(link_flit_t link);
    return link.valid && link.flit.ctrl.ftype[0];
  endfunction

  // ==========================================================================
  // Heads meeting at one output
  // ==========================================================================

  logic [NumPorts-1:0][NumPorts-1:0] wants;
  head_t head;

  always_comb begin
    wants = '0;
    head  = '0;
    for (int p = 0; p < NumPorts; p++) begin
      head = head_t'(in_flit_i[p].flit.payload);
      if (is_head(in_flit_i[p])) begin
        wants[xy_route(head.dst, x_i, y_i)][p] = 1'b1;
      end
    end
  end

  for (genvar o = 0; o < NumPorts; o++) begin : gen_output
    RtrTwoHeadsOneOutput_C :
    cover property (@(posedge clk_i) disable iff (!rst_ni) $countones(wants[o]) >= 2);
  end

  // ==========================================================================
  // VC reselected as its last credit returns
  // ==========================================================================

  logic [NumPorts-1:0][NumVcs-1:0] released;

  for (genvar o = 0; o < NumPorts; o++) begin : gen_port
    for (genvar v = 0; v < NumVcs; v++) begin : gen_vc
      logic sent;
      logic credited;
      logic [CountWidth-1:0] owed_q;
      logic open_q;
      logic [ReselectWindow-1:0] freed_q;

      assign sent = out_flit_o[o].valid &&
          ({out_flit_o[o].flit.ctrl.vnet, out_flit_o[o].flit.ctrl.vc} == VcIndexWidth'(v));
      assign credited = out_credit_i[o].valid && (out_credit_i[o].vc == VcIndexWidth'(v));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          owed_q  <= '0;
          open_q  <= 1'b0;
          freed_q <= '0;
        end else begin
          owed_q <= owed_q + CountWidth'(sent) - CountWidth'(credited);
          if (sent) begin
            open_q <= !out_flit_o[o].flit.ctrl.ftype[1];
          end
          freed_q <= {freed_q[ReselectWindow-2:0], credited && (owed_q == 1) && !sent && !open_q};
        end
      end

      assign released[o][v] = sent && out_flit_o[o].flit.ctrl.ftype[0] && (freed_q != '0);
    end

    RtrVcReselectedAtCredit_C :
    cover property (@(posedge clk_i) disable iff (!rst_ni) released[o] != '0);
  end

endmodule

bind hw_rtr hw_rtr_cover u_rtr_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .x_i         (x_i),
    .y_i         (y_i),
    .in_flit_i   (in_flit_i),
    .out_flit_o  (out_flit_o),
    .out_credit_i(out_credit_i)
);
