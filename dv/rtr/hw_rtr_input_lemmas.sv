// ============================================================================
// hw_rtr_input_lemmas.sv  Input unit invariants, bound into hw_rtr_input
// ============================================================================

module hw_rtr_input_lemmas #(
    parameter  int unsigned Vnets      = hw_pkg::NumVnets,
    parameter  int unsigned Depth      = hw_pkg::VcDepth,
    localparam int unsigned Vcs        = Vnets * hw_pkg::VcsPerVnet,
    localparam int unsigned VcWidth    = $clog2(Vcs),
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic                                                                 clk_i,
    input logic                                                                 rst_ni,
    input logic          [             Vcs-1:0][           1:0]                 state_i,
    input logic          [             Vcs-1:0][CountWidth-1:0]                 count_i,
    input logic                                                                 in_valid_i,
    input logic                                                                 bypass_i,
    input hw_pkg::flit_t                                                        in_flit_i,
    input hw_pkg::port_e [             Vcs-1:0]                                 route_i,
    input logic          [             Vcs-1:0]                                 out_vc_i,
    input logic                                                                 sa_valid_i,
    input logic          [         VcWidth-1:0]                                 sa_vc_i,
    input hw_pkg::port_e                                                        sa_port_i,
    input logic          [             Vcs-1:0]                                 open_i,
    input logic          [hw_pkg::NumPorts-1:0][       Vcs-1:0][CountWidth-1:0] credit_count_i
);

  `include "hw_assert.svh"

  import hw_pkg::*;

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned PortSlots = 2 ** $bits(port_e);

  // VC state codes of the input unit
  localparam logic [1:0] StateIdle = 2'd0;
  localparam logic [1:0] StateHead = 2'd1;
  localparam logic [1:0] StateActive = 2'd2;

  logic [PortSlots-1:0][Vcs-1:0][CountWidth-1:0] count_slots;
  logic [Vcs-1:0] vc_ok;
  logic unit_ok;

  assign count_slots = (PortSlots * Vcs * CountWidth)'(credit_count_i);

  for (genvar v = 0; v < Vcs; v++) begin : gen_lemma_vc
    localparam int unsigned Vnet = v / VcsPerVnet;

    logic [1:0] state;
    logic [CountWidth-1:0] count;
    logic [PtrWidth-1:0] rd_ptr;
    logic in_here;
    logic in_write;
    logic in_head;
    logic in_tail;
    logic sa_here;
    logic [Depth-1:0] entry_ok;
    logic [Depth-1:0] entry_last_tail;
    logic last_tail;
    logic buffer_ok;
    logic state_ok;
    logic open_ok;
    logic link_ok;
    logic switch_ok;

    assign state    = state_i[v];
    assign count    = count_i[v];
    assign rd_ptr   = gen_buffer[v].u_buffer.rd_ptr_q;
    assign in_here  = in_valid_i && {in_flit_i.ctrl.vnet, in_flit_i.ctrl.vc} == VcIndexWidth'(v);
    assign in_write = in_here && !bypass_i;
    assign in_head  = in_flit_i.ctrl.ftype[0];
    assign in_tail  = in_flit_i.ctrl.ftype[1];
    assign sa_here  = sa_valid_i && sa_vc_i == VcWidth'(v);

    // Buffer entries by their place in the queue, counted from the read pointer
    for (genvar k = 0; k < Depth; k++) begin : gen_entry
      logic [CountWidth:0] position;
      flit_ctrl_t ctrl;
      logic head;
      logic tail;

      assign position = (PtrWidth'(k) >= rd_ptr) ? (CountWidth + 1)'(PtrWidth'(k) - rd_ptr)
          : (CountWidth + 1)'(k + Depth) - (CountWidth + 1)'(rd_ptr);
      assign ctrl = gen_buffer[v].u_buffer.mem_q[k][FlitWidth-1-:$bits(flit_ctrl_t)];
      assign head = ctrl.ftype[0];
      assign tail = ctrl.ftype[1];

      // A head only in front of a VC whose head waits, a tail only last
      assign entry_ok[k] = (position >= (CountWidth + 1)'(count))
          || ({ctrl.vnet, ctrl.vc} == VcIndexWidth'(v)
              && head == (position == '0 && state == StateHead)
              && (!tail || (position == (CountWidth + 1)'(count) - 1'b1 && !in_here)));
      assign entry_last_tail[k] = tail && (position == (CountWidth + 1)'(count) - 1'b1);
    end

    assign last_tail = entry_last_tail != '0;
    assign buffer_ok = &entry_ok;

    // An idle VC is empty, and a waiting head is in the buffer or being written
    assign state_ok = (state != 2'd3)
        && (state != StateIdle || (count == '0 && !in_write))
        && (state != StateHead || count != '0 || (in_write && in_head))
        && (route_i[v] < NumPorts);

    // Packet state after the link register follows the last entry, or the VC
    // state when nothing of the VC is buffered or in the link register
    assign open_ok = (count != '0) ? (open_i[v] == !last_tail)
        : (in_here || (open_i[v] == (state == StateActive)));

    // The flit in the link register continues the packet state, a head into an
    // empty VC, and a bypassed flit has already moved the VC state on
    assign link_ok = !in_here
        || ((in_head == !open_i[v])
            && (!in_head || count == '0)
            && (!bypass_i || count == '0)
            && (!bypass_i || state == (in_tail ? StateIdle : StateActive))
            && (!in_write || count != '0 || state == (in_head ? StateHead : StateActive)));

    // A buffered request has its flit, and a body its credit
    assign switch_ok = !sa_here
        || (count != '0 && state != StateIdle
            && (state != StateActive
                || count_slots[route_i[v]][Vnet*VcsPerVnet+int'(out_vc_i[v])] != '0));

    assign vc_ok[v] = buffer_ok && state_ok && open_ok && link_ok && switch_ok;
  end

  assign unit_ok = (&vc_ok) && (sa_port_i < NumPorts) && (!bypass_i || in_valid_i)
      && (!sa_valid_i || sa_port_i == route_i[sa_vc_i]);

`ifdef FORMAL
  InputLemmas_P :
  assert property (@(posedge clk_i) !rst_ni || unit_ok);
`else
  `HW_ASSERT(InputLemmas_A, unit_ok)
`endif

endmodule

bind hw_rtr_input hw_rtr_input_lemmas #(
    .Vnets(Vnets),
    .Depth(Depth)
) u_lemmas (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .state_i       (state_q),
    .count_i       (count),
    .in_valid_i    (in_valid_q),
    .bypass_i      (bypass_q),
    .in_flit_i     (in_flit_q),
    .route_i       (route_q),
    .out_vc_i      (out_vc_q),
    .sa_valid_i    (sa_valid_q),
    .sa_vc_i       (sa_vc_q),
    .sa_port_i     (sa_port_q),
    .open_i        (open_q),
    .credit_count_i(credit_count_i)
);
