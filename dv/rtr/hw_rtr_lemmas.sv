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
    // Taps for the link checkers, by input
    output logic               [hw_pkg::NumPorts-1:0]                          register_valid_o,
    output hw_pkg::flit_ctrl_t [hw_pkg::NumPorts-1:0]                          register_ctrl_o,
    output logic               [hw_pkg::NumPorts-1:0][Vcs-1:0][CountWidth-1:0] buffer_count_o,
    output logic               [hw_pkg::NumPorts-1:0][Vcs-1:0]                 buffer_open_o
);

  `include "hw_assert.svh"

  import hw_pkg::*;

  localparam logic [1:0] StateActive = 2'd3;
  localparam int unsigned PortWidth = $clog2(NumPorts);
  localparam int unsigned PortSlots = 2 ** PortWidth;

  // Input VCs whose head has left, by input
  logic [NumPorts-1:0][Vcs-1:0] sent;

  for (genvar i = 0; i < NumPorts; i++) begin : gen_tap_input
    for (genvar v = 0; v < Vcs; v++) begin : gen_vc
      assign sent[i][v] = owner_active_i[i][v] && gen_input[i].u_input.state_q[v] == StateActive;
    end

    assign register_valid_o[i] = gen_input[i].u_input.in_valid_q;
    assign register_ctrl_o[i]  = gen_input[i].u_input.in_flit_q.ctrl;
    assign buffer_count_o[i]   = gen_input[i].u_input.count;
    assign buffer_open_o[i]    = gen_input[i].u_input.open_q;
  end

  flit_t [PortSlots-1:0] switch_slots;

  assign switch_slots = (PortSlots * FlitWidth)'(switch_flit_i);

  logic [NumPorts-1:0] port_ok;

  for (genvar o = 0; o < NumPorts; o++) begin : gen_lemma_output
    logic [PortWidth-1:0] select;
    logic [Vcs-1:0] vc_ok;

    assign select = gen_output[o].u_output.xbar_sel_q;
    assign switch_valid_o[o] = gen_output[o].u_output.xbar_valid_q;
    assign switch_ctrl_o[o] = switch_slots[select].ctrl;

    for (genvar w = 0; w < Vcs; w++) begin : gen_vc
      logic [NumPorts*Vcs-1:0] holders;
      logic [NumPorts*Vcs-1:0] senders;

      for (genvar i = 0; i < NumPorts; i++) begin : gen_holder_port
        for (genvar v = 0; v < Vcs; v++) begin : gen_holder_vc
          assign holders[i*Vcs+v] = owner_active_i[i][v] && owner_port_i[i][v] == port_e'(o)
              && (v / VcsPerVnet == w / VcsPerVnet) && owner_vc_i[i][v] == 1'(w % VcsPerVnet);
          assign senders[i*Vcs+v] = holders[i*Vcs+v] && sent[i][v];
        end
      end

      assign sent_open_o[o][w] = senders != '0;

      // One holder, busy exactly while held, and every credit back until the
      // holder's head leaves
      assign vc_ok[w] = ((holders & (holders - 1'b1)) == '0)
          && (out_busy_i[o][w] == (holders != '0))
          && (holders == '0 || senders != '0 || credit_count_i[o][w] == CountWidth'(Depth));
    end

    assign port_ok[o] = (&vc_ok) && (!switch_valid_o[o] || select < PortWidth'(NumPorts));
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
    .register_valid_o(),
    .register_ctrl_o (),
    .buffer_count_o  (),
    .buffer_open_o   ()
);
