// ============================================================================
// hw_rtr_input.sv  Router input unit with VC buffers and bypass
// ============================================================================

module hw_rtr_input #(
    parameter int unsigned Vnets = hw_pkg::NumVnets,
    parameter int unsigned Depth = hw_pkg::VcDepth,
    localparam int unsigned Vcs = Vnets * hw_pkg::VcsPerVnet,
    localparam int unsigned CreditWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [hw_pkg::CoordWidth-1:0] x_i,
    input logic [hw_pkg::CoordWidth-1:0] y_i,
    input hw_pkg::link_la_t in_la_i,
    input hw_pkg::link_flit_t in_flit_i,
    output hw_pkg::link_credit_t in_credit_o,
    // Downstream VC state
    input logic [hw_pkg::NumPorts-1:0][Vnets-1:0] queue_ready_i,
    input logic [hw_pkg::NumPorts-1:0][Vnets-1:0] queue_return_i,
    input logic [hw_pkg::NumPorts-1:0][Vcs-1:0] credit_give_i,
    input logic [hw_pkg::NumPorts-1:0][Vcs-1:0][CreditWidth-1:0] credit_count_i,
    input logic [hw_pkg::NumPorts-1:0][Vcs-1:0] credit_some_i,
    // Switch request
    output logic req_o,
    output hw_pkg::port_e req_port_o,
    output logic req_head_o,
    output logic req_tail_o,
    output logic [hw_pkg::VcIndexWidth-1:0] req_vc_o,
    output hw_pkg::endpoint_t req_dst_o,
    input logic grant_i,
    input logic grant_vc_i,
    output hw_pkg::flit_t switch_flit_o,
    // VC ownership for assertions
    output logic [Vcs-1:0] owner_active_o,
    output hw_pkg::port_e [Vcs-1:0] owner_port_o,
    output logic [Vcs-1:0] owner_vc_o
);

  `include "hw_assert.svh"

  import hw_pkg::*;

  localparam int unsigned VcWidth = $clog2(Vcs);
  localparam int unsigned VnetWidth = VcIndexWidth - 1;
  localparam int unsigned BufferCountWidth = $clog2(Depth + 1);
  localparam int unsigned PortSlots = 2 ** $bits(port_e);

  typedef enum logic [1:0] {
    VC_IDLE   = 2'd0,
    VC_HEAD   = 2'd1,
    VC_ACTIVE = 2'd2
  } vc_state_e;

  // ==========================================================================
  // Lookahead and link registers
  // ==========================================================================

  link_la_t la_q;
  logic in_valid_q;
  logic bypass_q;
  flit_t in_flit_q;
  logic bypass_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      la_q       <= '0;
      in_valid_q <= 1'b0;
      bypass_q   <= 1'b0;
    end else begin
      la_q       <= in_la_i;
      in_valid_q <= in_flit_i.valid;
      bypass_q   <= bypass_grant;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_flit_i.valid) begin
      in_flit_q <= in_flit_i.flit;
    end
  end

  logic [VcIndexWidth-1:0] in_index;
  logic [VcWidth-1:0] in_vc;
  logic in_head;
  logic in_tail;
  logic [VcWidth-1:0] la_vc;
  logic [VnetWidth-1:0] la_vnet;
  logic la_head;
  logic la_tail;

  assign in_index = {in_flit_q.ctrl.vnet, in_flit_q.ctrl.vc};
  assign in_vc    = in_index[VcWidth-1:0];
  assign in_head  = in_flit_q.ctrl.ftype[0];
  assign in_tail  = in_flit_q.ctrl.ftype[1];
  assign la_vnet  = VnetWidth'(la_q.vnet);
  assign la_vc    = VcWidth'({la_q.vnet, la_q.vc});
  assign la_head  = la_q.ftype[0];
  assign la_tail  = la_q.ftype[1];

  // ==========================================================================
  // VC buffers
  // ==========================================================================

  logic [Vcs-1:0] buffer_write;
  logic [Vcs-1:0] buffer_read;
  flit_t [Vcs-1:0] front;
  logic [Vcs-1:0][BufferCountWidth-1:0] count;
  logic [Vcs-1:0] buffer_ready;
  logic [Vcs-1:0] unused_buffer_valid;
  logic [Vcs-1:0] front_tail;

  logic sa_valid_q;
  logic [VcWidth-1:0] sa_vc_q;
  port_e sa_port_q;

  for (genvar v = 0; v < Vcs; v++) begin : gen_buffer
    // Bypassed flits skip the buffer
    assign buffer_write[v] = in_valid_q && !bypass_q && (in_index == VcIndexWidth'(v));
    assign buffer_read[v]  = grant_i && sa_valid_q && (sa_vc_q == VcWidth'(v));
    assign front_tail[v]   = front[v].ctrl.ftype[1];

    hw_fifo #(
        .Width(FlitWidth),
        .Depth(Depth)
    ) u_buffer (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (1'b0),
        .in_valid_i (buffer_write[v]),
        .in_ready_o (buffer_ready[v]),
        .in_data_i  (in_flit_q),
        .out_valid_o(unused_buffer_valid[v]),
        .out_ready_i(buffer_read[v]),
        .out_data_o (front[v]),
        .count_o    (count[v])
    );
  end

  // ==========================================================================
  // VC state
  // ==========================================================================

  vc_state_e [Vcs-1:0] state_q, state_d;
  port_e [Vcs-1:0] route_q, route_d;
  logic [Vcs-1:0] out_vc_q, out_vc_d;

  // Head age per network
  logic [Vnets-1:0] age_q, age_d;

  // VC state update
  always_comb begin
    state_d  = state_q;
    route_d  = route_q;
    out_vc_d = out_vc_q;
    age_d    = age_q;

    if (la_q.valid && la_head) begin
      route_d[la_vc] = la_q.port;
      age_d[la_vnet] = !la_q.vc;
      if (!bypass_grant) begin
        state_d[la_vc] = VC_HEAD;
      end else begin
        state_d[la_vc]  = la_tail ? VC_IDLE : VC_ACTIVE;
        out_vc_d[la_vc] = grant_vc_i;
      end
    end else if (la_q.valid && la_tail && bypass_grant) begin
      state_d[la_vc] = VC_IDLE;
    end

    if (grant_i && sa_valid_q) begin
      if (state_q[sa_vc_q] == VC_HEAD) begin
        state_d[sa_vc_q]  = front_tail[sa_vc_q] ? VC_IDLE : VC_ACTIVE;
        out_vc_d[sa_vc_q] = grant_vc_i;
      end else if (front_tail[sa_vc_q]) begin
        state_d[sa_vc_q] = VC_IDLE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= {Vcs{VC_IDLE}};
      route_q  <= {Vcs{PORT_LOCAL}};
      out_vc_q <= '0;
      age_q    <= '0;
    end else begin
      state_q  <= state_d;
      route_q  <= route_d;
      out_vc_q <= out_vc_d;
      age_q    <= age_d;
    end
  end

  // ==========================================================================
  // Switch allocation, input stage
  // ==========================================================================

  // Output state padded to ports
  logic [PortSlots-1:0][Vnets-1:0] ready_slots;
  logic [PortSlots-1:0][Vnets-1:0] return_slots;
  logic [PortSlots-1:0][Vcs-1:0] give_slots;
  logic [PortSlots-1:0][Vcs-1:0][CreditWidth-1:0] count_slots;
  logic [PortSlots-1:0][Vcs-1:0] some_slots;

  assign ready_slots  = (PortSlots * Vnets)'(queue_ready_i);
  assign return_slots = (PortSlots * Vnets)'(queue_return_i);
  assign give_slots   = (PortSlots * Vcs)'(credit_give_i);
  assign count_slots  = (PortSlots * Vcs * CreditWidth)'(credit_count_i);
  assign some_slots   = (PortSlots * Vcs)'(credit_some_i);

  // The VC that requests the switch next cycle is chosen here from registered
  // state. A request still pending this cycle is assumed to win, so its flit
  // and credit are not offered twice, and the flit behind a pending head is
  // offered on the fresh VC that the head will take.
  logic [Vcs-1:0] pending;
  logic [Vcs-1:0] order_blocked;
  logic [Vcs-1:0] head_ready;
  logic [Vcs-1:0] body_ready;
  logic [Vcs-1:0] offer;
  logic [Vcs-1:0] unused_offer_grant;
  logic [VcWidth-1:0] offer_vc;
  logic offer_valid;

  for (genvar v = 0; v < Vcs; v++) begin : gen_offer
    localparam int unsigned Vnet = v / VcsPerVnet;
    localparam int unsigned Other = v ^ 1;

    logic [BufferCountWidth:0] flits;
    logic [CreditWidth:0] credits;
    logic active;

    assign pending[v] = sa_valid_q && (sa_vc_q == VcWidth'(v));
    assign flits = (BufferCountWidth + 1)'(count[v]) + (BufferCountWidth + 1)'(buffer_write[v]);
    assign credits = (CreditWidth + 1)'(count_slots[route_q[v]][Vnet*VcsPerVnet+out_vc_q[v]])
        + (CreditWidth + 1)'(give_slots[route_q[v]][Vnet*VcsPerVnet+out_vc_q[v]]);
    assign active = state_q[v] == VC_ACTIVE;

    // Older head goes first
    assign order_blocked[v] = (state_q[Other] == VC_HEAD)
        && (route_q[Other] == route_q[v])
        && (age_q[Vnet] == 1'(Other % VcsPerVnet));

    assign head_ready[v] = (state_q[v] == VC_HEAD) && !pending[v] && (flits != '0)
        && !order_blocked[v] && return_slots[route_q[v]][Vnet];

    assign body_ready[v] = active ?
        ((flits > (BufferCountWidth + 1)'(pending[v]))
          && (credits > (CreditWidth + 1)'(pending[v]))
          && !(pending[v] && front_tail[v])) :
        ((state_q[v] == VC_HEAD) && pending[v] && !front_tail[v]
          && (flits > (BufferCountWidth + 1)'(1)));

    assign offer[v] = head_ready[v] || body_ready[v];
  end

  hw_rr_arb #(
      .Num(Vcs)
  ) u_offer_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (offer),
      .advance_i(1'b1),
      .grant_o  (unused_offer_grant),
      .index_o  (offer_vc),
      .valid_o  (offer_valid)
  );

  // A buffered request that lost at the output arbiter is held for the next
  // cycle and the choice made here is dropped. A waiting flit then requests
  // every cycle, which bounds its wait by the output rotation.
  logic sa_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sa_valid_q <= 1'b0;
      sa_vc_q    <= '0;
      sa_port_q  <= PORT_LOCAL;
    end else if (!sa_hold) begin
      sa_valid_q <= offer_valid;
      if (offer_valid) begin
        sa_vc_q   <= offer_vc;
        sa_port_q <= route_q[offer_vc];
      end
    end
  end

  // ==========================================================================
  // Switch request
  // ==========================================================================

  logic [VnetWidth-1:0] sa_vnet;
  logic sa_head;
  logic sa_ok;
  logic la_other_waits;
  logic la_free;
  logic la_credit;
  logic la_ok;

  assign sa_vnet = VnetWidth'(VcIndexWidth'(sa_vc_q) >> 1);
  assign sa_head = state_q[sa_vc_q] == VC_HEAD;
  assign sa_ok = !sa_head || ready_slots[sa_port_q][sa_vnet];

  // Bypass needs an empty VC with no lost flit in the link register, no
  // buffered request at this input, and no older head ahead of a head.
  assign la_other_waits = (state_q[la_vc^VcWidth'(1)] == VC_HEAD)
      && (route_q[la_vc^VcWidth'(1)] == la_q.port);
  assign la_free = (count[la_vc] == '0) && !buffer_write[la_vc];
  assign la_credit = some_slots[la_q.port][VcWidth'({la_vnet, out_vc_q[la_vc]})];
  assign la_ok = la_q.valid && !sa_valid_q && la_free
      && (la_head ? (!la_other_waits && ready_slots[la_q.port][la_vnet])
                  : ((state_q[la_vc] == VC_ACTIVE) && la_credit));

  assign req_o = sa_valid_q ? sa_ok : la_ok;
  assign req_port_o = sa_valid_q ? sa_port_q : la_q.port;
  assign req_head_o = sa_valid_q ? sa_head : la_head;
  assign req_tail_o = sa_valid_q ? front_tail[sa_vc_q] : la_tail;
  assign req_vc_o = sa_valid_q ? {sa_vnet, out_vc_q[sa_vc_q]} : {la_vnet, out_vc_q[la_vc]};

  // Next-hop destination
  localparam int unsigned DstWidth = $bits(endpoint_t);

  assign req_dst_o = sa_valid_q ? endpoint_t'(front[sa_vc_q].payload[PayloadWidth-1-:DstWidth])
                                : endpoint_t'(in_flit_i.flit.payload[PayloadWidth-1-:DstWidth]);

  assign bypass_grant = grant_i && !sa_valid_q;
  assign sa_hold = sa_valid_q && sa_ok && !grant_i;

  // ==========================================================================
  // Switch register and credit
  // ==========================================================================

  flit_t switch_flit_q;
  link_credit_t credit_q;

  always_ff @(posedge clk_i) begin
    if (grant_i && sa_valid_q) begin
      switch_flit_q <= front[sa_vc_q];
    end
  end

  assign switch_flit_o = bypass_q ? in_flit_q : switch_flit_q;

  // Credit with the switch grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q.valid <= grant_i;
      credit_q.vc    <= VcIndexWidth'(sa_valid_q ? sa_vc_q : la_vc);
    end
  end

  assign in_credit_o = credit_q;

  for (genvar v = 0; v < Vcs; v++) begin : gen_owner
    assign owner_active_o[v] = state_q[v] == VC_ACTIVE;
    assign owner_port_o[v]   = route_q[v];
    assign owner_vc_o[v]     = out_vc_q[v];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Open packet per VC
  logic [Vcs-1:0] open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else if (in_valid_q) begin
      open_q[in_vc] <= !in_tail;
    end
  end

  // Flits owed a credit upstream. Each is returned once, at the bypass grant or
  // at the buffered flit's grant.
  localparam int unsigned OwedWidth = $clog2(Depth + 2);

  logic [Vcs-1:0][OwedWidth-1:0] owed_q;
  logic [Vcs-1:0] owed_ok;

  for (genvar v = 0; v < Vcs; v++) begin : gen_owed
    logic here;
    logic credit_here;

    assign here = in_valid_q && (in_vc == VcWidth'(v));
    assign credit_here = credit_q.valid && (credit_q.vc == VcIndexWidth'(v));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owed_q[v] <= '0;
      end else begin
        owed_q[v] <= owed_q[v] + OwedWidth'(here) - OwedWidth'(credit_here);
      end
    end

    assign owed_ok[v] = (owed_q[v] + OwedWidth'(here)
                         == OwedWidth'(count[v]) + OwedWidth'(buffer_write[v]) + OwedWidth'(credit_here))
        && (owed_q[v] <= OwedWidth'(Depth));
  end

  // Lookahead precedes its flit
  logic la_seen_q;
  logic [VcIndexWidth-1:0] la_index_q;
  flit_type_e la_type_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      la_seen_q  <= 1'b0;
      la_index_q <= '0;
      la_type_q  <= FLIT_BODY;
    end else begin
      la_seen_q  <= la_q.valid;
      la_index_q <= {la_q.vnet, la_q.vc};
      la_type_q  <= la_q.ftype;
    end
  end

  // Route against lookahead
  port_e check_port;

  hw_rtr_route u_check_route (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .x_i    (x_i),
      .y_i    (y_i),
      .valid_i(in_valid_q && in_head),
      .dst_i  (endpoint_t'(in_flit_q.payload[PayloadWidth-1-:$bits(endpoint_t)])),
      .port_o (check_port)
  );

  if (Vcs < NumVcs) begin : gen_range_check
    `HW_ASSERT(InVcInRange_A, in_valid_q |-> in_index < VcIndexWidth'(Vcs))
    `HW_ASSERT(InLaVcInRange_A, la_q.valid |-> {la_q.vnet, la_q.vc} < VcIndexWidth'(Vcs))
  end
  `HW_ASSERT(InFlitAfterLookahead_A, in_valid_q == la_seen_q)
  `HW_ASSERT(InLookaheadMatches_A,
             in_valid_q |-> in_index == la_index_q && in_flit_q.ctrl.ftype == la_type_q)
  `HW_ASSERT(InLookaheadRoute_A, in_valid_q && in_head |-> route_q[in_vc] == check_port)
  `HW_ASSERT(InNoWriteWhenFull_A, (buffer_write & ~buffer_ready) == '0)
  `HW_ASSERT(InHeadStartsPacket_A, in_valid_q && in_head |-> !open_q[in_vc])
  `HW_ASSERT(InBodyInPacket_A, in_valid_q && !in_head |-> open_q[in_vc])
  `HW_ASSERT(InHeadIntoIdleVc_A, la_q.valid && la_head |-> state_q[la_vc] == VC_IDLE && la_free)
  `HW_ASSERT(InBodyRouteKept_A, la_q.valid && !la_head |-> route_q[la_vc] == la_q.port)
  `HW_ASSERT(InSaHasFlit_A, sa_valid_q |-> count[sa_vc_q] != '0)
  `HW_ASSERT(InSaHolds_A, sa_valid_q |-> state_q[sa_vc_q] != VC_IDLE)
  `HW_ASSERT(InBypassInOrder_A, bypass_grant |-> la_free)
  `HW_ASSERT(InCreditsConserved_A, &owed_ok)
  `HW_ASSERT(InCreditKnown_A, !$isunknown(in_credit_o.valid))

endmodule
