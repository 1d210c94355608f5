// ============================================================================
// hw_rtr_fv_sink.sv  Abstract downstream neighbour for the router proofs
// ============================================================================

module hw_rtr_fv_sink #(
    parameter  int unsigned Vcs        = hw_pkg::VcsPerVnet,
    parameter  int unsigned Depth      = hw_pkg::VcDepth,
    localparam int unsigned VcWidth    = $clog2(Vcs),
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // Raw stimulus, made legal below
    input  logic                                               want_i,
    input  logic                 [VcWidth-1:0]                 vc_i,
    // Link
    input  hw_pkg::link_flit_t                                 flit_i,
    output hw_pkg::link_credit_t                               credit_o,
    // State seen by the link checker
    output logic                 [    Vcs-1:0][CountWidth-1:0] held_o,
    output logic                 [    Vcs-1:0]                 open_o
);

  import hw_pkg::*;

  logic [Vcs-1:0][CountWidth-1:0] held_q;
  logic [Vcs-1:0] open_q;
  logic [VcIndexWidth-1:0] index;
  logic valid;
  link_credit_t credit_q;

  // Free an entry, at any time, only for a flit that was received. Its
  // credit leaves from a flop in the next cycle, as a router's does.
  assign valid = rst_ni && want_i && (held_q[vc_i] != '0);
  assign index = {flit_i.flit.ctrl.vnet, flit_i.flit.ctrl.vc};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q   <= '0;
      open_q   <= '0;
      credit_q <= '0;
    end else begin
      credit_q.valid <= valid;
      credit_q.vc    <= VcIndexWidth'(vc_i);
      for (int unsigned v = 0; v < Vcs; v++) begin
        held_q[v] <= held_q[v] + CountWidth'(flit_i.valid && index == VcIndexWidth'(v))
            - CountWidth'(valid && vc_i == VcWidth'(v));
        if (flit_i.valid && index == VcIndexWidth'(v)) begin
          open_q[v] <= !flit_i.flit.ctrl.ftype[1];
        end
      end
    end
  end

  assign credit_o = credit_q;
  assign held_o   = held_q;
  assign open_o   = open_q;

endmodule
