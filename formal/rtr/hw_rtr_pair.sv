// ============================================================================
// hw_rtr_pair.sv  Two routers on one link, credit and VC checks
// ============================================================================

module hw_rtr_pair #(
    parameter  int unsigned Vnets = 1,
    parameter  int unsigned Depth = hw_pkg::VcDepth,
    localparam int unsigned Vcs   = Vnets * hw_pkg::VcsPerVnet
) (
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    // Raw stimulus, made legal below
    input logic               [            1:0]                  src_want_i,
    input logic               [            1:0][$clog2(Vcs)-1:0] src_vc_i,
    input hw_pkg::flit_type_e [            1:0]                  src_type_i,
    input logic                                                  sink_want_i,
    input logic               [$clog2(Vcs)-1:0]                  sink_vc_i
);

  `include "hw_assert.svh"

  import hw_pkg::*;

  localparam int unsigned VcWidth = $clog2(Vcs);
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned NumSources = 2;
  localparam port_e SourcePort[NumSources] = '{PORT_LOCAL, PORT_NORTH};

  // Router A at (0,0) sends every packet east to router B at (1,0), which
  // delivers it to its local port
  localparam head_t Head = '{
      dst: '{x: 2'd1, y: 2'd0, port: EP_CLUSTER},
      src: '{x: 2'd0, y: 2'd0, port: EP_CLUSTER},
      mtype: MSG_SCAN_DATA,
      len: 4'd2,
      tag: '0,
      la_port: PORT_LOCAL,
      fields: '0
  };

  link_flit_t [NumPorts-1:0] a_in_flit, a_out_flit, b_in_flit, b_out_flit;
  link_credit_t [NumPorts-1:0] a_in_credit, a_out_credit, b_in_credit, b_out_credit;

  // ==========================================================================
  // Sources on two inputs of router A
  // ==========================================================================

  logic [NumSources-1:0][Vcs-1:0][CountWidth-1:0] src_credit_q;
  logic [NumSources-1:0][Vcs-1:0] src_open_q;
  logic [NumSources-1:0] src_valid;

  for (genvar s = 0; s < NumSources; s++) begin : gen_source
    logic legal;
    logic head;
    logic tail;

    assign head = src_type_i[s][0];
    assign tail = src_type_i[s][1];

    // Send only with a credit, and start a packet only on a free VC
    assign legal = (src_credit_q[s][src_vc_i[s]] != '0)
        && (head ? (!src_open_q[s][src_vc_i[s]]
                    && src_credit_q[s][src_vc_i[s]] == CountWidth'(Depth))
                 : src_open_q[s][src_vc_i[s]]);
    assign src_valid[s] = rst_ni && src_want_i[s] && legal;

    always_comb begin
      a_in_flit[SourcePort[s]] = '0;
      a_in_flit[SourcePort[s]].valid = src_valid[s];
      a_in_flit[SourcePort[s]].flit.ctrl.ftype = src_type_i[s];
      a_in_flit[SourcePort[s]].flit.ctrl.vnet = vnet_e'(VcIndexWidth'(src_vc_i[s]) >> 1);
      a_in_flit[SourcePort[s]].flit.ctrl.vc = src_vc_i[s][0];
      a_in_flit[SourcePort[s]].flit.payload = Head;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        src_credit_q[s] <= {Vcs{CountWidth'(Depth)}};
        src_open_q[s]   <= '0;
      end else begin
        for (int unsigned v = 0; v < Vcs; v++) begin
          src_credit_q[s][v] <= src_credit_q[s][v]
              - CountWidth'(src_valid[s] && src_vc_i[s] == VcWidth'(v))
              + CountWidth'(a_in_credit[SourcePort[s]].valid
                            && a_in_credit[SourcePort[s]].vc == VcIndexWidth'(v));
        end
        if (src_valid[s]) begin
          src_open_q[s][src_vc_i[s]] <= !tail;
        end
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_idle_a
    if (p != PORT_LOCAL && p != PORT_NORTH) begin : gen_tie
      assign a_in_flit[p] = '0;
    end
    if (p != PORT_EAST) begin : gen_no_credit
      assign a_out_credit[p] = '0;
    end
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
      .x_i         (2'd0),
      .y_i         (2'd0),
      .in_flit_i   (a_in_flit),
      .in_credit_o (a_in_credit),
      .out_flit_o  (a_out_flit),
      .out_credit_i(a_out_credit)
  );

  always_comb begin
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
      .x_i         (2'd1),
      .y_i         (2'd0),
      .in_flit_i   (b_in_flit),
      .in_credit_o (b_in_credit),
      .out_flit_o  (b_out_flit),
      .out_credit_i(b_out_credit)
  );

  // ==========================================================================
  // Sink on the local output of router B
  // ==========================================================================

  logic [Vcs-1:0][CountWidth:0] sink_held_q;
  logic sink_valid;

  // Return a credit, at any time, only for a flit that was received
  assign sink_valid = rst_ni && sink_want_i && (sink_held_q[sink_vc_i] != '0);

  always_comb begin
    b_out_credit = '0;
    b_out_credit[PORT_LOCAL].valid = sink_valid;
    b_out_credit[PORT_LOCAL].vc = VcIndexWidth'(sink_vc_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sink_held_q <= '0;
    end else begin
      for (int unsigned v = 0; v < Vcs; v++) begin
        sink_held_q[v] <= sink_held_q[v]
            + (CountWidth + 1)'(b_out_flit[PORT_LOCAL].valid
                                && {b_out_flit[PORT_LOCAL].flit.ctrl.vnet,
                                    b_out_flit[PORT_LOCAL].flit.ctrl.vc} == VcIndexWidth'(v))
            - (CountWidth + 1)'(sink_valid && sink_vc_i == VcWidth'(v));
      end
    end
  end

  // ==========================================================================
  // Link state, per VC of the link from A east to B west
  // ==========================================================================

  logic [Vcs-1:0][CountWidth+1:0] link_total;
  logic [Vcs-1:0] link_open_q;
  logic [Vcs-1:0] head_write;
  logic [Vcs-1:0] tail_write;

  for (genvar v = 0; v < Vcs; v++) begin : gen_link
    logic  in_switch;
    logic  on_wire;
    logic  in_register;
    logic  credit_back;
    flit_t switch_flit;

    // Credit taken at the switch grant, flit in the crossbar stage
    assign switch_flit = u_a.switch_flit[u_a.gen_output[PORT_EAST].u_output.xbar_sel_q];
    assign in_switch = u_a.gen_output[PORT_EAST].u_output.xbar_valid_q
        && {switch_flit.ctrl.vnet, switch_flit.ctrl.vc} == VcIndexWidth'(v);
    assign on_wire = a_out_flit[PORT_EAST].valid
        && {a_out_flit[PORT_EAST].flit.ctrl.vnet, a_out_flit[PORT_EAST].flit.ctrl.vc}
           == VcIndexWidth'(v);
    assign in_register = u_b.gen_input[PORT_WEST].u_input.in_valid_q
        && u_b.gen_input[PORT_WEST].u_input.in_index == VcIndexWidth'(v);
    assign credit_back = b_in_credit[PORT_WEST].valid
        && b_in_credit[PORT_WEST].vc == VcIndexWidth'(v);

    assign link_total[v] = (CountWidth + 2)'(u_a.credit_count[PORT_EAST][v])
        + (CountWidth + 2)'(in_switch) + (CountWidth + 2)'(on_wire)
        + (CountWidth + 2)'(in_register)
        + (CountWidth + 2)'(u_b.gen_input[PORT_WEST].u_input.count[v])
        + (CountWidth + 2)'(credit_back);

    assign head_write[v] = u_b.gen_input[PORT_WEST].u_input.buffer_write[v]
        && u_b.gen_input[PORT_WEST].u_input.in_head;
    assign tail_write[v] = u_b.gen_input[PORT_WEST].u_input.buffer_write[v]
        && u_b.gen_input[PORT_WEST].u_input.in_tail;
  end

  // Packet open in each VC of B west, from its head write to its tail write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_open_q <= '0;
    end else begin
      for (int unsigned v = 0; v < Vcs; v++) begin
        if (head_write[v] || tail_write[v]) begin
          link_open_q[v] <= !tail_write[v];
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifdef FORMAL
  // Reset in the first cycle only
  logic f_first = 1'b1;

  always_ff @(posedge clk_i) begin
    f_first <= 1'b0;
  end

  always_comb begin
    if (f_first) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  for (genvar v = 0; v < Vcs; v++) begin : gen_formal
    CreditConserved_P :
    assert property (@(posedge clk_i) f_first || link_total[v] == Depth);
    NoInterleave_P :
    assert property (@(posedge clk_i) f_first || !(head_write[v] && link_open_q[v]));
    SinkInRange_P :
    assert property (@(posedge clk_i) f_first || sink_held_q[v] <= Depth);
  end
`else
  for (genvar v = 0; v < Vcs; v++) begin : gen_sva
    `HW_ASSERT(CreditConserved_A, link_total[v] == (CountWidth + 2)'(Depth))
    `HW_ASSERT(NoInterleave_A, head_write[v] |-> !link_open_q[v])
    `HW_ASSERT(SinkInRange_A, sink_held_q[v] <= (CountWidth + 1)'(Depth))
  end
`endif

endmodule
