// ============================================================================
// hw_rtr_single.sv  One router between abstract neighbours
// ============================================================================

module hw_rtr_single #(
    parameter  int unsigned Vnets   = 1,
    parameter  int unsigned Depth   = hw_pkg::VcDepth,
    localparam int unsigned Vcs     = Vnets * hw_pkg::VcsPerVnet,
    localparam int unsigned VcWidth = $clog2(Vcs)
) (
    input logic                                                                clk_i,
    input logic                                                                rst_ni,
    // Raw stimulus, made legal in the neighbours
    input logic               [                 1:0]                           src_want_i,
    input logic               [                 1:0][             VcWidth-1:0] src_vc_i,
    input hw_pkg::flit_type_e [                 1:0]                           src_type_i,
    input logic               [                 1:0][hw_pkg::PayloadWidth-1:0] src_payload_i,
    input hw_pkg::port_e      [                 1:0]                           src_port_i,
    input logic               [hw_pkg::NumPorts-1:0]                           sink_want_i,
    input logic               [hw_pkg::NumPorts-1:0][             VcWidth-1:0] sink_vc_i
);

  `include "hw_assert.svh"

  import hw_pkg::*;

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  // Control field of an unused flight stage
  localparam flit_ctrl_t Idle = '0;
  localparam link_la_t IdleLa = '0;
  localparam int unsigned NumSources = 2;
  localparam port_e SourcePort[NumSources] = '{PORT_LOCAL, PORT_NORTH};

  link_la_t [NumPorts-1:0] in_la, out_la;
  link_flit_t [NumPorts-1:0] in_flit, out_flit;
  link_credit_t [NumPorts-1:0] in_credit, out_credit;

  // ==========================================================================
  // Upstream neighbours on two inputs
  // ==========================================================================

  logic [NumSources-1:0][Vcs-1:0][CountWidth-1:0] src_credit;
  logic [NumSources-1:0][Vcs-1:0] src_open;
  port_e [NumSources-1:0][Vcs-1:0] src_port;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_idle
    if (p != PORT_LOCAL && p != PORT_NORTH) begin : gen_tie
      assign in_la[p]   = '0;
      assign in_flit[p] = '0;
    end
  end

  for (genvar s = 0; s < NumSources; s++) begin : gen_source
    hw_rtr_fv_source #(
        .Vcs  (Vcs),
        .Depth(Depth)
    ) u_source (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .want_i        (src_want_i[s]),
        .vc_i          (src_vc_i[s]),
        .type_i        (src_type_i[s]),
        .payload_i     (src_payload_i[s]),
        .port_i        (src_port_i[s]),
        .la_o          (in_la[SourcePort[s]]),
        .flit_o        (in_flit[SourcePort[s]]),
        .credit_i      (in_credit[SourcePort[s]]),
        .credit_count_o(src_credit[s]),
        .open_o        (src_open[s]),
        .port_o        (src_port[s])
    );

    hw_rtr_link_check #(
        .Vcs  (Vcs),
        .Depth(Depth)
    ) u_in_check (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .credit_count_i(src_credit[s]),
        .sent_open_i(src_open[s]),
        .stage_valid_i({
          1'b0, in_flit[SourcePort[s]].valid, u_rtr.u_lemmas.register_valid_o[SourcePort[s]]
        }),
        .stage_ctrl_i({
          Idle, in_flit[SourcePort[s]].flit.ctrl, u_rtr.u_lemmas.register_ctrl_o[SourcePort[s]]
        }),
        .stage_hold_i({2'b11, u_rtr.u_lemmas.register_hold_o[SourcePort[s]]}),
        .stage_la_known_i(3'b010),
        .stage_la_i({IdleLa, u_rtr.u_lemmas.register_la_o[SourcePort[s]], IdleLa}),
        .port_known_i(1'b1),
        .sent_port_i(src_port[s]),
        .route_i(u_rtr.u_lemmas.route_o[SourcePort[s]]),
        .buffer_count_i(u_rtr.u_lemmas.buffer_count_o[SourcePort[s]]),
        .buffer_open_i(u_rtr.u_lemmas.buffer_open_o[SourcePort[s]]),
        .credit_i(in_credit[SourcePort[s]])
    );
  end

  // ==========================================================================
  // Router
  // ==========================================================================

  hw_rtr #(
      .Vnets(Vnets),
      .Depth(Depth)
  ) u_rtr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .x_i         (2'd1),
      .y_i         (2'd1),
      .in_la_i     (in_la),
      .in_flit_i   (in_flit),
      .in_credit_o (in_credit),
      .out_la_o    (out_la),
      .out_flit_o  (out_flit),
      .out_credit_i(out_credit)
  );

  // ==========================================================================
  // Downstream neighbours on every output
  // ==========================================================================

  logic [NumPorts-1:0][Vcs-1:0][CountWidth-1:0] sink_held;
  logic [NumPorts-1:0][Vcs-1:0] sink_open;

  for (genvar o = 0; o < NumPorts; o++) begin : gen_sink
    hw_rtr_fv_sink #(
        .Vcs  (Vcs),
        .Depth(Depth)
    ) u_sink (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .want_i  (sink_want_i[o]),
        .vc_i    (sink_vc_i[o]),
        .flit_i  (out_flit[o]),
        .credit_o(out_credit[o]),
        .held_o  (sink_held[o]),
        .open_o  (sink_open[o])
    );

    hw_rtr_link_check #(
        .Vcs  (Vcs),
        .Depth(Depth)
    ) u_out_check (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .credit_count_i  (u_rtr.credit_count[o]),
        .sent_open_i     (u_rtr.u_lemmas.sent_open_o[o]),
        .stage_valid_i   ({1'b0, u_rtr.u_lemmas.switch_valid_o[o], out_flit[o].valid}),
        .stage_ctrl_i    ({Idle, u_rtr.u_lemmas.switch_ctrl_o[o], out_flit[o].flit.ctrl}),
        .stage_hold_i    (3'b111),
        .stage_la_known_i(3'b010),
        .stage_la_i      ({IdleLa, u_rtr.u_lemmas.switch_la_o[o], IdleLa}),
        .port_known_i    (1'b0),
        .sent_port_i     ('0),
        .route_i         ('0),
        .buffer_count_i  (sink_held[o]),
        .buffer_open_i   (sink_open[o]),
        .credit_i        (out_credit[o])
    );
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

`ifdef FORMAL
  `include "hw_fv_reset.svh"

  // Heads delivered on VC 0 of the east output, against vacuous proofs
  logic [1:0] f_heads_q = '0;

  always_ff @(posedge clk_i) begin
    if (!f_first && out_flit[PORT_EAST].valid && out_flit[PORT_EAST].flit.ctrl.ftype[0]
        && {out_flit[PORT_EAST].flit.ctrl.vnet, out_flit[PORT_EAST].flit.ctrl.vc} == '0
        && f_heads_q != 2'd3) begin
      f_heads_q <= f_heads_q + 2'd1;
    end
  end

  VcReused_C :
  cover property (@(posedge clk_i) !f_first && f_heads_q == 2'd2);
  BothVcsOpen_C :
  cover property (@(posedge clk_i) !f_first && sink_open[PORT_EAST][1:0] == 2'b11
                  && sink_held[PORT_EAST][0] == CountWidth'(Depth));

  // A head bypassed while a flit of the other input is buffered
  BypassBesideBuffer_C :
  cover property (@(posedge clk_i) !f_first && u_rtr.u_lemmas.register_valid_o[PORT_LOCAL]
                  && !u_rtr.u_lemmas.register_hold_o[PORT_LOCAL]
                  && u_rtr.u_lemmas.register_ctrl_o[PORT_LOCAL].ftype == FLIT_HEAD
                  && u_rtr.u_lemmas.buffer_count_o[PORT_NORTH] != '0);
`endif

endmodule
