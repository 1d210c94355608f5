// ============================================================================
// hw_rtr_single.sv  One router between abstract neighbours
// ============================================================================

module hw_rtr_single #(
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
  localparam int unsigned TotalWidth = CountWidth + 2;
  localparam int unsigned NumSources = 2;
  localparam port_e SourcePort[NumSources] = '{PORT_LOCAL, PORT_NORTH};

  // The router sits at (0,0) and sends every packet east
  localparam head_t Head = '{
      dst: '{x: 2'd1, y: 2'd0, port: EP_CLUSTER},
      src: '{x: 2'd0, y: 2'd0, port: EP_CLUSTER},
      mtype: MSG_SCAN_DATA,
      len: 4'd2,
      tag: '0,
      la_port: PORT_LOCAL,
      fields: '0
  };

  link_flit_t [NumPorts-1:0] in_flit, out_flit;
  link_credit_t [NumPorts-1:0] in_credit, out_credit;

  // ==========================================================================
  // Upstream neighbours on two inputs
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
      in_flit[SourcePort[s]] = '0;
      in_flit[SourcePort[s]].valid = src_valid[s];
      in_flit[SourcePort[s]].flit.ctrl.ftype = src_type_i[s];
      in_flit[SourcePort[s]].flit.ctrl.vnet = vnet_e'(VcIndexWidth'(src_vc_i[s]) >> 1);
      in_flit[SourcePort[s]].flit.ctrl.vc = src_vc_i[s][0];
      in_flit[SourcePort[s]].flit.payload = Head;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        src_credit_q[s] <= {Vcs{CountWidth'(Depth)}};
        src_open_q[s]   <= '0;
      end else begin
        for (int unsigned v = 0; v < Vcs; v++) begin
          src_credit_q[s][v] <= src_credit_q[s][v]
              - CountWidth'(src_valid[s] && src_vc_i[s] == VcWidth'(v))
              + CountWidth'(in_credit[SourcePort[s]].valid
                            && in_credit[SourcePort[s]].vc == VcIndexWidth'(v));
        end
        if (src_valid[s]) begin
          src_open_q[s][src_vc_i[s]] <= !tail;
        end
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_idle
    if (p != PORT_LOCAL && p != PORT_NORTH) begin : gen_tie
      assign in_flit[p] = '0;
    end
    if (p != PORT_EAST) begin : gen_no_credit
      assign out_credit[p] = '0;
    end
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
      .x_i         (2'd0),
      .y_i         (2'd0),
      .in_flit_i   (in_flit),
      .in_credit_o (in_credit),
      .out_flit_o  (out_flit),
      .out_credit_i(out_credit)
  );

  // ==========================================================================
  // Downstream neighbour on the east output
  // ==========================================================================

  logic [Vcs-1:0][CountWidth:0] sink_held_q;
  logic [Vcs-1:0] sink_open_q;
  logic sink_valid;
  logic [VcIndexWidth-1:0] out_index;

  // Return a credit, at any time, only for a flit that was received
  assign sink_valid = rst_ni && sink_want_i && (sink_held_q[sink_vc_i] != '0);
  assign out_index = {out_flit[PORT_EAST].flit.ctrl.vnet, out_flit[PORT_EAST].flit.ctrl.vc};

  assign out_credit[PORT_EAST].valid = sink_valid;
  assign out_credit[PORT_EAST].vc = VcIndexWidth'(sink_vc_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sink_held_q <= '0;
      sink_open_q <= '0;
    end else begin
      for (int unsigned v = 0; v < Vcs; v++) begin
        sink_held_q[v] <= sink_held_q[v]
            + (CountWidth + 1)'(out_flit[PORT_EAST].valid && out_index == VcIndexWidth'(v))
            - (CountWidth + 1)'(sink_valid && sink_vc_i == VcWidth'(v));
        if (out_flit[PORT_EAST].valid && out_index == VcIndexWidth'(v)) begin
          sink_open_q[v] <= !out_flit[PORT_EAST].flit.ctrl.ftype[1];
        end
      end
    end
  end

  // ==========================================================================
  // Link totals, per VC
  // ==========================================================================

  logic [NumSources-1:0][Vcs-1:0][TotalWidth-1:0] in_total;
  logic [Vcs-1:0][TotalWidth-1:0] out_total;
  logic [Vcs-1:0] head_into_open;

  for (genvar s = 0; s < NumSources; s++) begin : gen_in_link
    for (genvar v = 0; v < Vcs; v++) begin : gen_vc
      logic in_register;
      logic credit_back;

      assign in_register = u_rtr.gen_input[SourcePort[s]].u_input.in_valid_q
          && u_rtr.gen_input[SourcePort[s]].u_input.in_index == VcIndexWidth'(v);
      assign credit_back = in_credit[SourcePort[s]].valid
          && in_credit[SourcePort[s]].vc == VcIndexWidth'(v);
      assign in_total[s][v] = TotalWidth'(src_credit_q[s][v]) + TotalWidth'(in_register)
          + TotalWidth'(u_rtr.gen_input[SourcePort[s]].u_input.count[v])
          + TotalWidth'(credit_back);
    end
  end

  for (genvar v = 0; v < Vcs; v++) begin : gen_out_link
    logic  in_switch;
    logic  on_wire;
    flit_t switch_flit;

    // Credit taken at the switch grant, flit in the crossbar stage
    assign switch_flit = u_rtr.switch_flit[u_rtr.gen_output[PORT_EAST].u_output.xbar_sel_q];
    assign in_switch = u_rtr.gen_output[PORT_EAST].u_output.xbar_valid_q
        && {switch_flit.ctrl.vnet, switch_flit.ctrl.vc} == VcIndexWidth'(v);
    assign on_wire = out_flit[PORT_EAST].valid && out_index == VcIndexWidth'(v);
    assign out_total[v] = TotalWidth'(u_rtr.credit_count[PORT_EAST][v]) + TotalWidth'(in_switch)
        + TotalWidth'(on_wire) + TotalWidth'(sink_held_q[v]);

    // A head reaches the downstream VC while a packet is still open in it
    assign head_into_open[v] = on_wire && out_flit[PORT_EAST].flit.ctrl.ftype[0] && sink_open_q[v];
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
    for (genvar s = 0; s < NumSources; s++) begin : gen_source
      InCreditConserved_P :
      assert property (@(posedge clk_i) f_first || in_total[s][v] == TotalWidth'(Depth));
    end
    OutCreditConserved_P :
    assert property (@(posedge clk_i) f_first || out_total[v] == TotalWidth'(Depth));
    NoInterleave_P :
    assert property (@(posedge clk_i) f_first || !head_into_open[v]);
  end

  // Reachability of reuse and of two packets in flight, against vacuous proofs
  logic [Vcs-1:0][1:0] f_heads_q = '0;

  always_ff @(posedge clk_i) begin
    if (!f_first) begin
      for (int unsigned v = 0; v < Vcs; v++) begin
        if (out_flit[PORT_EAST].valid && out_index == VcIndexWidth'(v)
            && out_flit[PORT_EAST].flit.ctrl.ftype[0] && f_heads_q[v] != 2'd3) begin
          f_heads_q[v] <= f_heads_q[v] + 2'd1;
        end
      end
    end
  end

  VcReused_C :
  cover property (@(posedge clk_i) !f_first && f_heads_q[0] == 2'd2);
  BothVcsOpen_C :
  cover property (@(posedge clk_i) !f_first && sink_open_q == '1 && sink_held_q[0] == 3'(Depth));

  // --------------------------------------------------------------------------
  // Strengthening invariants for the induction proof
  // --------------------------------------------------------------------------

  localparam int unsigned PtrWidth = $clog2(Depth);
  // VC state codes of the input unit
  localparam logic [1:0] StateIdle = 2'd0;
  localparam logic [1:0] StateHead = 2'd2;
  localparam logic [1:0] StateActive = 2'd3;

  // Downstream VC holders, by source and VC
  logic [Vcs-1:0][NumSources-1:0][Vcs-1:0] f_holder;
  logic [Vcs-1:0][NumSources-1:0][Vcs-1:0] f_holder_active;
  logic [NumSources-1:0][Vcs-1:0] f_input_ok;

  for (genvar s = 0; s < NumSources; s++) begin : gen_lemma_source
    for (genvar v = 0; v < Vcs; v++) begin : gen_vc
      logic [1:0] state;
      logic [CountWidth-1:0] count;
      logic [PtrWidth-1:0] rd_ptr;
      logic [PtrWidth-1:0] wr_ptr;
      logic in_reg;
      logic in_reg_head;
      logic in_reg_tail;
      logic rc_here;
      logic [Depth-1:0] entry_ok;
      logic [Depth-1:0] entry_tail;
      logic tail_inside;
      logic sa_here;
      logic holds;
      logic [VcWidth-1:0] out_vc;

      assign state = 2'(u_rtr.gen_input[SourcePort[s]].u_input.state_q[v]);
      assign count = u_rtr.gen_input[SourcePort[s]].u_input.count[v];
      assign rd_ptr = u_rtr.gen_input[SourcePort[s]].u_input.gen_buffer[v].u_buffer.rd_ptr_q;
      assign wr_ptr = u_rtr.gen_input[SourcePort[s]].u_input.gen_buffer[v].u_buffer.wr_ptr_q;
      assign in_reg = u_rtr.gen_input[SourcePort[s]].u_input.buffer_write[v];
      assign in_reg_head = in_reg && u_rtr.gen_input[SourcePort[s]].u_input.in_head;
      assign in_reg_tail = in_reg && u_rtr.gen_input[SourcePort[s]].u_input.in_tail;
      assign rc_here = u_rtr.gen_input[SourcePort[s]].u_input.rc_valid_q
          && u_rtr.gen_input[SourcePort[s]].u_input.rc_vc_q == VcWidth'(v);
      assign holds = (state == StateHead) || (state == StateActive);

      // Downstream VC index, in the virtual network of this VC
      assign out_vc = VcWidth'(v / VcsPerVnet * VcsPerVnet)
          + VcWidth'(u_rtr.gen_input[SourcePort[s]].u_input.out_vc_q[v]);

      // Buffer entries in order from the read pointer
      for (genvar k = 0; k < Depth; k++) begin : gen_entry
        logic [PtrWidth-1:0] position;
        flit_t entry;

        assign position = PtrWidth'(PtrWidth'(k) - rd_ptr);
        assign entry = u_rtr.gen_input[SourcePort[s]].u_input.gen_buffer[v].u_buffer.mem_q[k];
        assign entry_tail[k] = (CountWidth'(position) < count) && entry.ctrl.ftype[1];
        assign entry_ok[k] = (CountWidth'(position) >= count)
            || ((entry.ctrl.ftype[0] == (position == '0 && state != StateActive))
                && (!entry.ctrl.ftype[1] || (CountWidth'(position) == count - 1'b1 && !in_reg))
                && (entry.ctrl.vnet == vnet_e'(v / VcsPerVnet)));
      end

      assign tail_inside = in_reg_tail || (entry_tail != '0);
      assign sa_here = u_rtr.gen_input[SourcePort[s]].u_input.sa_valid_q
          && u_rtr.gen_input[SourcePort[s]].u_input.sa_vc_q == VcWidth'(v) && holds;

      assign f_input_ok[s][v] = (PtrWidth'(wr_ptr - rd_ptr) == PtrWidth'(count))
          && (count <= CountWidth'(Depth)) && (&entry_ok)
          // State against buffer and route register
          && ((state == StateIdle) ? ((count == '0 && !rc_here) || (count != '0 && rc_here))
                                   : (count != '0 || state == StateActive))
          && (!rc_here || (state == StateIdle && count != '0))
          && (state == StateIdle || u_rtr.gen_input[SourcePort[s]].u_input.route_q[v] == PORT_EAST)
          // Link register against buffer
          && (!in_reg_head || (state == StateIdle && count == '0 && !rc_here))
          && (!in_reg || in_reg_head || state != StateIdle || rc_here)
          // Source packet state against the router
          && (src_open_q[s][v] ? (!tail_inside && (state != StateIdle || count != '0 || in_reg))
                               : (tail_inside || (state == StateIdle && count == '0 && !in_reg)))
          // A switch request has a flit and a credit
          && (!sa_here || (count != '0 && u_rtr.credit_count[PORT_EAST][out_vc] != '0));

      for (genvar w = 0; w < Vcs; w++) begin : gen_out_vc
        assign f_holder[w][s][v] = holds && out_vc == VcWidth'(w);
        assign f_holder_active[w][s][v] = f_holder[w][s][v] && state == StateActive;
      end
    end
  end

  // Downstream VC state against the flits in flight and the sink
  logic [Vcs-1:0] f_output_ok;

  for (genvar w = 0; w < Vcs; w++) begin : gen_lemma_out
    logic switch_valid;
    flit_t switch_flit;
    logic open_after_wire;
    logic open_after_switch;
    logic [NumSources*Vcs-1:0] holders;

    assign holders = f_holder[w];
    assign switch_valid = u_rtr.gen_output[PORT_EAST].u_output.xbar_valid_q
        && gen_out_link[w].in_switch;
    assign switch_flit = gen_out_link[w].switch_flit;
    assign open_after_wire = gen_out_link[w].on_wire ? !out_flit[PORT_EAST].flit.ctrl.ftype[1]
                                                     : sink_open_q[w];
    assign open_after_switch = switch_valid ? !switch_flit.ctrl.ftype[1] : open_after_wire;

    assign f_output_ok[w] = ((holders & (holders - 1'b1)) == '0)
        && (u_rtr.gen_output[PORT_EAST].u_output.busy_q[w] == (f_holder[w] != '0))
        && (!gen_out_link[w].on_wire
            || out_flit[PORT_EAST].flit.ctrl.ftype[0] == !sink_open_q[w])
        && (!switch_valid || switch_flit.ctrl.ftype[0] == !open_after_wire)
        && (open_after_switch == (f_holder_active[w] != '0))
        && (!(f_holder[w] != '0 && f_holder_active[w] == '0)
            || u_rtr.credit_count[PORT_EAST][w] == CountWidth'(Depth));
  end

  logic f_crossbar_ok;

  assign f_crossbar_ok = !u_rtr.gen_output[PORT_EAST].u_output.xbar_valid_q
      || u_rtr.gen_output[PORT_EAST].u_output.xbar_sel_q == 3'(PORT_LOCAL)
      || u_rtr.gen_output[PORT_EAST].u_output.xbar_sel_q == 3'(PORT_NORTH);

  Lemmas_P :
  assert property (@(posedge clk_i) f_first || ((&f_input_ok) && (&f_output_ok) && f_crossbar_ok));
`else
  for (genvar v = 0; v < Vcs; v++) begin : gen_sva
    for (genvar s = 0; s < NumSources; s++) begin : gen_source
      `HW_ASSERT(InCreditConserved_A, in_total[s][v] == TotalWidth'(Depth))
    end
    `HW_ASSERT(OutCreditConserved_A, out_total[v] == TotalWidth'(Depth))
    `HW_ASSERT(NoInterleave_A, !head_into_open[v])
  end
`endif

endmodule
