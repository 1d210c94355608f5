// ============================================================================
// hw_rtr_fv_source.sv  Abstract upstream neighbour for the router proofs
// ============================================================================

module hw_rtr_fv_source #(
    parameter  int unsigned Vcs        = hw_pkg::VcsPerVnet,
    parameter  int unsigned Depth      = hw_pkg::VcDepth,
    localparam int unsigned VcWidth    = $clog2(Vcs),
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    // Raw stimulus, made legal below
    input  logic                                                            want_i,
    input  logic                 [             VcWidth-1:0]                 vc_i,
    input  hw_pkg::flit_type_e                                              type_i,
    input  logic                 [hw_pkg::PayloadWidth-1:0]                 payload_i,
    input  hw_pkg::port_e                                                   port_i,
    // Link, the lookahead one cycle ahead of its flit
    output hw_pkg::link_la_t                                                la_o,
    output hw_pkg::link_flit_t                                              flit_o,
    input  hw_pkg::link_credit_t                                            credit_i,
    // State seen by the link checker
    output logic                 [                 Vcs-1:0][CountWidth-1:0] credit_count_o,
    output logic                 [                 Vcs-1:0]                 open_o,
    output hw_pkg::port_e        [                 Vcs-1:0]                 port_o
);

  import hw_pkg::*;

  logic [Vcs-1:0][CountWidth-1:0] credit_q;
  logic [Vcs-1:0] open_q;
  hw_pkg::port_e [Vcs-1:0] port_q;
  hw_pkg::port_e port;
  hw_pkg::link_flit_t flit_q;
  logic [Vcs-1:0] give;
  logic [CountWidth:0] credits;
  logic head;
  logic tail;
  logic legal;
  logic valid;

  for (genvar v = 0; v < Vcs; v++) begin : gen_give
    assign give[v] = credit_i.valid && credit_i.vc == VcIndexWidth'(v);
  end

  // Credits held, counting one that arrives in this cycle
  assign credits = (CountWidth + 1)'(credit_q[vc_i]) + (CountWidth + 1)'(give[vc_i]);
  assign head = type_i[0];
  assign tail = type_i[1];

  // Send only with a credit, and start a packet only on a VC whose previous
  // tail has been sent and whose credits are all back
  assign legal = (credits != '0)
      && (head ? (!open_q[vc_i] && credits == (CountWidth + 1)'(Depth) && port_i < NumPorts)
               : open_q[vc_i]);
  assign valid = rst_ni && want_i && legal;

  // A head's port is free, and the rest of its packet keeps it
  assign port = head ? port_i : port_q[vc_i];

  always_comb begin
    la_o = '0;
    la_o.valid = valid;
    la_o.ftype = type_i;
    la_o.vnet = vnet_e'(VcIndexWidth'(vc_i) >> 1);
    la_o.vc = vc_i[0];
    la_o.port = port;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_q <= '0;
    end else begin
      flit_q.valid <= valid;
      flit_q.flit.ctrl.ftype <= type_i;
      flit_q.flit.ctrl.vnet <= vnet_e'(VcIndexWidth'(vc_i) >> 1);
      flit_q.flit.ctrl.vc <= vc_i[0];
      flit_q.flit.ctrl.err <= 1'b0;
      flit_q.flit.ctrl.spare <= '0;
      flit_q.flit.payload <= payload_i;
    end
  end

  assign flit_o = flit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= {Vcs{CountWidth'(Depth)}};
      open_q   <= '0;
      port_q   <= {Vcs{PORT_LOCAL}};
    end else begin
      for (int unsigned v = 0; v < Vcs; v++) begin
        credit_q[v] <= credit_q[v] - CountWidth'(valid && vc_i == VcWidth'(v))
            + CountWidth'(give[v]);
      end
      if (valid) begin
        open_q[vc_i] <= !tail;
        port_q[vc_i] <= port;
      end
    end
  end

  assign credit_count_o = credit_q;
  assign open_o = open_q;
  assign port_o = port_q;

endmodule
