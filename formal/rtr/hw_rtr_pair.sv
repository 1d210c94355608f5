// ============================================================================
// hw_rtr_pair.sv  Two routers joined by one link
// ============================================================================

module hw_rtr_pair #(
    parameter  int unsigned Vnets    = 1,
    parameter  int unsigned Depth    = hw_pkg::VcDepth,
    localparam int unsigned Vcs      = Vnets * hw_pkg::VcsPerVnet,
    localparam int unsigned VcWidth  = $clog2(Vcs),
    // Sinks on every output but the link, A's first
    localparam int unsigned NumSinks = 2 * hw_pkg::NumPorts - 1
) (
    input logic                                                        clk_i,
    input logic                                                        rst_ni,
    // Raw stimulus, made legal in the neighbours
    input logic               [         1:0]                           src_want_i,
    input logic               [         1:0][             VcWidth-1:0] src_vc_i,
    input hw_pkg::flit_type_e [         1:0]                           src_type_i,
    input logic               [         1:0][hw_pkg::PayloadWidth-1:0] src_payload_i,
    input hw_pkg::port_e      [         1:0]                           src_port_i,
    input logic               [NumSinks-1:0]                           sink_want_i,
    input logic               [NumSinks-1:0][             VcWidth-1:0] sink_vc_i
);

  `include "hw_assert.svh"

  import hw_pkg::*;

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  // Control field of an unused flight stage
  localparam flit_ctrl_t Idle = '0;
  localparam link_la_t IdleLa = '0;
  localparam int unsigned NumSources = 2;
  localparam port_e SourcePort[NumSources] = '{PORT_LOCAL, PORT_NORTH};

  // Router A at (1,1) feeds router B at (2,1) from its east output
  link_la_t [NumPorts-1:0] a_in_la, a_out_la, b_in_la, b_out_la;
  link_flit_t [NumPorts-1:0] a_in_flit, a_out_flit, b_in_flit, b_out_flit;
  link_credit_t [NumPorts-1:0] a_in_credit, a_out_credit, b_in_credit, b_out_credit;

  // ==========================================================================
  // Upstream neighbours on two inputs of router A
  // ==========================================================================

  logic [NumSources-1:0][Vcs-1:0][CountWidth-1:0] src_credit;
  logic [NumSources-1:0][Vcs-1:0] src_open;
  port_e [NumSources-1:0][Vcs-1:0] src_port;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_idle_a
    if (p != PORT_LOCAL && p != PORT_NORTH) begin : gen_tie
      assign a_in_la[p]   = '0;
      assign a_in_flit[p] = '0;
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
        .la_o          (a_in_la[SourcePort[s]]),
        .flit_o        (a_in_flit[SourcePort[s]]),
        .credit_i      (a_in_credit[SourcePort[s]]),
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
          1'b0, a_in_flit[SourcePort[s]].valid, u_a.u_lemmas.register_valid_o[SourcePort[s]]
        }),
        .stage_ctrl_i({
          Idle, a_in_flit[SourcePort[s]].flit.ctrl, u_a.u_lemmas.register_ctrl_o[SourcePort[s]]
        }),
        .stage_hold_i({2'b11, u_a.u_lemmas.register_hold_o[SourcePort[s]]}),
        .stage_la_known_i(3'b010),
        .stage_la_i({IdleLa, u_a.u_lemmas.register_la_o[SourcePort[s]], IdleLa}),
        .port_known_i(1'b1),
        .sent_port_i(src_port[s]),
        .route_i(u_a.u_lemmas.route_o[SourcePort[s]]),
        .buffer_count_i(u_a.u_lemmas.buffer_count_o[SourcePort[s]]),
        .buffer_open_i(u_a.u_lemmas.buffer_open_o[SourcePort[s]]),
        .credit_i(a_in_credit[SourcePort[s]])
    );
  end

  // ==========================================================================
  // Routers and the link between them
  // ==========================================================================

  hw_rtr #(
      .Vnets(Vnets),
      .Depth(Depth)
  ) u_a (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .x_i         (2'd1),
      .y_i         (2'd1),
      .in_la_i     (a_in_la),
      .in_flit_i   (a_in_flit),
      .in_credit_o (a_in_credit),
      .out_la_o    (a_out_la),
      .out_flit_o  (a_out_flit),
      .out_credit_i(a_out_credit)
  );

  always_comb begin
    b_in_la = '0;
    b_in_la[PORT_WEST] = a_out_la[PORT_EAST];
    b_in_flit = '0;
    b_in_flit[PORT_WEST] = a_out_flit[PORT_EAST];
  end

  assign a_out_credit[PORT_EAST] = b_in_credit[PORT_WEST];

  hw_rtr #(
      .Vnets(Vnets),
      .Depth(Depth)
  ) u_b (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .x_i         (2'd2),
      .y_i         (2'd1),
      .in_la_i     (b_in_la),
      .in_flit_i   (b_in_flit),
      .in_credit_o (b_in_credit),
      .out_la_o    (b_out_la),
      .out_flit_o  (b_out_flit),
      .out_credit_i(b_out_credit)
  );

  hw_rtr_link_check #(
      .Vcs  (Vcs),
      .Depth(Depth)
  ) u_link_check (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .credit_count_i(u_a.credit_count[PORT_EAST]),
      .sent_open_i(u_a.u_lemmas.sent_open_o[PORT_EAST]),
      .stage_valid_i({
        u_a.u_lemmas.switch_valid_o[PORT_EAST],
        a_out_flit[PORT_EAST].valid,
        u_b.u_lemmas.register_valid_o[PORT_WEST]
      }),
      .stage_ctrl_i({
        u_a.u_lemmas.switch_ctrl_o[PORT_EAST],
        a_out_flit[PORT_EAST].flit.ctrl,
        u_b.u_lemmas.register_ctrl_o[PORT_WEST]
      }),
      .stage_hold_i({2'b11, u_b.u_lemmas.register_hold_o[PORT_WEST]}),
      .stage_la_known_i(3'b110),
      .stage_la_i({
        u_a.u_lemmas.switch_la_o[PORT_EAST], u_b.u_lemmas.register_la_o[PORT_WEST], IdleLa
      }),
      .port_known_i(1'b1),
      .sent_port_i(u_a.u_lemmas.sent_port_o[PORT_EAST]),
      .route_i(u_b.u_lemmas.route_o[PORT_WEST]),
      .buffer_count_i(u_b.u_lemmas.buffer_count_o[PORT_WEST]),
      .buffer_open_i(u_b.u_lemmas.buffer_open_o[PORT_WEST]),
      .credit_i(b_in_credit[PORT_WEST])
  );

  // ==========================================================================
  // Downstream neighbours on every other output
  // ==========================================================================

  link_flit_t [NumSinks-1:0] sink_flit;
  link_credit_t [NumSinks-1:0] sink_credit;
  logic [NumSinks-1:0][Vcs-1:0][CountWidth-1:0] sink_held;
  logic [NumSinks-1:0][Vcs-1:0] sink_open;
  logic [NumSinks-1:0][Vcs-1:0][CountWidth-1:0] sink_source_count;
  logic [NumSinks-1:0][Vcs-1:0] sink_source_sent;
  logic [NumSinks-1:0] sink_switch_valid;
  flit_ctrl_t [NumSinks-1:0] sink_switch_ctrl;
  link_la_t [NumSinks-1:0] sink_switch_la;

  // Sinks 0 to 3 take A's outputs other than east, sinks 4 to 8 take B's
  for (genvar k = 0; k < NumSinks; k++) begin : gen_sink
    localparam bit OnA = k < NumPorts - 1;
    localparam int unsigned Port = OnA ? ((k < PORT_EAST) ? k : k + 1) : k - (NumPorts - 1);

    if (OnA) begin : gen_a
      assign sink_flit[k] = a_out_flit[Port];
      assign a_out_credit[Port] = sink_credit[k];
      assign sink_source_count[k] = u_a.credit_count[Port];
      assign sink_source_sent[k] = u_a.u_lemmas.sent_open_o[Port];
      assign sink_switch_valid[k] = u_a.u_lemmas.switch_valid_o[Port];
      assign sink_switch_ctrl[k] = u_a.u_lemmas.switch_ctrl_o[Port];
      assign sink_switch_la[k] = u_a.u_lemmas.switch_la_o[Port];
    end else begin : gen_b
      assign sink_flit[k] = b_out_flit[Port];
      assign b_out_credit[Port] = sink_credit[k];
      assign sink_source_count[k] = u_b.credit_count[Port];
      assign sink_source_sent[k] = u_b.u_lemmas.sent_open_o[Port];
      assign sink_switch_valid[k] = u_b.u_lemmas.switch_valid_o[Port];
      assign sink_switch_ctrl[k] = u_b.u_lemmas.switch_ctrl_o[Port];
      assign sink_switch_la[k] = u_b.u_lemmas.switch_la_o[Port];
    end

    hw_rtr_fv_sink #(
        .Vcs  (Vcs),
        .Depth(Depth)
    ) u_sink (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .want_i  (sink_want_i[k]),
        .vc_i    (sink_vc_i[k]),
        .flit_i  (sink_flit[k]),
        .credit_o(sink_credit[k]),
        .held_o  (sink_held[k]),
        .open_o  (sink_open[k])
    );

    hw_rtr_link_check #(
        .Vcs  (Vcs),
        .Depth(Depth)
    ) u_out_check (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .credit_count_i  (sink_source_count[k]),
        .sent_open_i     (sink_source_sent[k]),
        .stage_valid_i   ({1'b0, sink_switch_valid[k], sink_flit[k].valid}),
        .stage_ctrl_i    ({Idle, sink_switch_ctrl[k], sink_flit[k].flit.ctrl}),
        .stage_hold_i    (3'b111),
        .stage_la_known_i(3'b010),
        .stage_la_i      ({IdleLa, sink_switch_la[k], IdleLa}),
        .port_known_i    (1'b0),
        .sent_port_i     ('0),
        .route_i         ('0),
        .buffer_count_i  (sink_held[k]),
        .buffer_open_i   (sink_open[k]),
        .credit_i        (sink_credit[k])
    );
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

`ifdef FORMAL
  `include "hw_fv_reset.svh"

  // Heads written into VC 0 of B's west input, against vacuous proofs
  logic [1:0] f_heads_q = '0;

  always_ff @(posedge clk_i) begin
    if (!f_first && u_link_check.head_write[0] && f_heads_q != 2'd3) begin
      f_heads_q <= f_heads_q + 2'd1;
    end
  end

  LinkVcReused_C :
  cover property (@(posedge clk_i) !f_first && f_heads_q == 2'd2);

  // A tail bypassed at router B, behind its head on the link
  LinkTailBypassed_C :
  cover property (@(posedge clk_i) !f_first && u_b.u_lemmas.register_valid_o[PORT_WEST]
                  && !u_b.u_lemmas.register_hold_o[PORT_WEST]
                  && u_b.u_lemmas.register_ctrl_o[PORT_WEST].ftype == FLIT_TAIL);
`endif

endmodule
