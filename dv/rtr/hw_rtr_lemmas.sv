// ============================================================================
// hw_rtr_lemmas.sv  Router VC ownership invariants, bound into hw_rtr
// ============================================================================

module hw_rtr_lemmas #(
    parameter  int unsigned Vnets      = hw_pkg::NumVnets,
    parameter  int unsigned Depth      = hw_pkg::VcDepth,
    localparam int unsigned Vcs        = Vnets * hw_pkg::VcsPerVnet,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                                                               clk_i,
    input  logic                                                               rst_ni,
    input  logic               [hw_pkg::NumPorts-1:0][Vcs-1:0]                 owner_active_i,
    input  hw_pkg::port_e      [hw_pkg::NumPorts-1:0][Vcs-1:0]                 owner_port_i,
    input  logic               [hw_pkg::NumPorts-1:0][Vcs-1:0]                 owner_vc_i,
    input  logic               [hw_pkg::NumPorts-1:0][Vcs-1:0]                 out_busy_i,
    input  logic               [hw_pkg::NumPorts-1:0][Vcs-1:0][CountWidth-1:0] credit_count_i,
    input  hw_pkg::flit_t      [hw_pkg::NumPorts-1:0]                          switch_flit_i,
    // Taps for the link checkers, by output
    output logic               [hw_pkg::NumPorts-1:0][Vcs-1:0]                 sent_open_o,
    output logic               [hw_pkg::NumPorts-1:0]                          switch_valid_o,
    output hw_pkg::flit_ctrl_t [hw_pkg::NumPorts-1:0]                          switch_ctrl_o,
    output hw_pkg::link_la_t   [hw_pkg::NumPorts-1:0]                          switch_la_o,
    output hw_pkg::port_e      [hw_pkg::NumPorts-1:0][Vcs-1:0]                 sent_port_o,
    // Taps for the link checkers, by input
    output hw_pkg::link_la_t   [hw_pkg::NumPorts-1:0]                          register_la_o,
    output logic               [hw_pkg::NumPorts-1:0]                          register_valid_o,
    output logic               [hw_pkg::NumPorts-1:0]                          register_hold_o,
    output hw_pkg::flit_ctrl_t [hw_pkg::NumPorts-1:0]                          register_ctrl_o,
    output logic               [hw_pkg::NumPorts-1:0][Vcs-1:0][CountWidth-1:0] buffer_count_o,
    output logic               [hw_pkg::NumPorts-1:0][Vcs-1:0]                 buffer_open_o,
    output hw_pkg::port_e      [hw_pkg::NumPorts-1:0][Vcs-1:0]                 route_o
);

  `include "hw_assert.svh"

  import hw_pkg::*;

  localparam int unsigned PortWidth = $clog2(NumPorts);
  localparam int unsigned PortSlots = 2 ** PortWidth;
  localparam logic [1:0] OutFree = 2'd0;
  localparam logic [1:0] OutHeld = 2'd1;

  for (genvar i = 0; i < NumPorts; i++) begin : gen_tap_input
    assign register_la_o[i]    = gen_input[i].u_input.la_q;
    assign register_valid_o[i] = gen_input[i].u_input.in_valid_q;
    assign register_hold_o[i]  = !gen_input[i].u_input.bypass_q;
    assign register_ctrl_o[i]  = gen_input[i].u_input.in_flit_q.ctrl;
    assign buffer_count_o[i]   = gen_input[i].u_input.count;
    assign buffer_open_o[i]    = gen_input[i].u_input.open_q;
    assign route_o[i]          = gen_input[i].u_input.route_q;
  end

  flit_t [PortSlots-1:0] switch_slots;

  assign switch_slots = (PortSlots * FlitWidth)'(switch_flit_i);

  logic [NumPorts-1:0] port_ok;

  for (genvar o = 0; o < NumPorts; o++) begin : gen_lemma_output
    logic [PortWidth-1:0] select;
    link_la_t la;
    flit_ctrl_t ctrl;
    logic [Vcs-1:0] vc_ok;
    logic la_ok;

    assign select = gen_output[o].u_output.xbar_sel_q;
    assign la = gen_output[o].u_output.out_la_q;
    assign switch_valid_o[o] = gen_output[o].u_output.xbar_valid_q;
    assign switch_la_o[o] = la;
    assign sent_port_o[o] = gen_output[o].u_output.packet_port_q;

    // The crossbar flit carries the VC of its lookahead
    always_comb begin
      ctrl    = switch_slots[select].ctrl;
      ctrl.vc = la.vc;
    end

    assign switch_ctrl_o[o] = ctrl;

    assign la_ok = (la.valid == switch_valid_o[o])
        && (!la.valid || (la.ftype == ctrl.ftype && la.vnet == ctrl.vnet));

    for (genvar w = 0; w < Vcs; w++) begin : gen_vc
      logic [NumPorts*Vcs-1:0] holders;
      logic [1:0] state;

      for (genvar i = 0; i < NumPorts; i++) begin : gen_holder_port
        for (genvar v = 0; v < Vcs; v++) begin : gen_holder_vc
          assign holders[i*Vcs+v] = owner_active_i[i][v] && owner_port_i[i][v] == port_e'(o)
              && (v / VcsPerVnet == w / VcsPerVnet) && owner_vc_i[i][v] == 1'(w % VcsPerVnet);
        end
      end

      assign state = gen_output[o].u_output.vc_state_q[w];
      assign sent_open_o[o][w] = state == OutHeld;

      // One holder, held exactly while owned, and every credit back while free
      assign vc_ok[w] = ((holders & (holders - 1'b1)) == '0)
          && (out_busy_i[o][w] == (holders != '0))
          && (state != 2'd3)
          && (state != OutFree || credit_count_i[o][w] == CountWidth'(Depth))
          && (gen_output[o].u_output.credit_some_q[w] == (credit_count_i[o][w] != '0));
    end

    assign port_ok[o] = (&vc_ok) && la_ok && gen_output[o].u_output.queue_ok == '1
        && (!switch_valid_o[o] || select < PortWidth'(NumPorts));
  end

`ifdef FORMAL
  RouterLemmas_P :
  assert property (@(posedge clk_i) !rst_ni || (&port_ok));
`else
  `HW_ASSERT(RouterLemmas_A, &port_ok)
`endif

endmodule

bind hw_rtr hw_rtr_lemmas #(
    .Vnets(Vnets),
    .Depth(Depth)
) u_lemmas (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .owner_active_i  (owner_active),
    .owner_port_i    (owner_port),
    .owner_vc_i      (owner_vc),
    .out_busy_i      (out_busy),
    .credit_count_i  (credit_count),
    .switch_flit_i   (switch_flit),
    .sent_open_o     (),
    .switch_valid_o  (),
    .switch_ctrl_o   (),
    .switch_la_o     (),
    .sent_port_o     (),
    .register_la_o   (),
    .register_valid_o(),
    .register_hold_o (),
    .register_ctrl_o (),
    .buffer_count_o  (),
    .buffer_open_o   (),
    .route_o         ()
);
