// ============================================================================
// hw_rtr_input.sv  Router input unit with VC buffers and state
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
    input hw_pkg::link_flit_t in_flit_i,
    output hw_pkg::link_credit_t in_credit_o,
    // Downstream VC state of every output
    input logic [hw_pkg::NumPorts-1:0][Vcs-1:0] out_free_i,
    input logic [hw_pkg::NumPorts-1:0][Vcs-1:0] credit_give_i,
    input logic [hw_pkg::NumPorts-1:0][Vcs-1:0][CreditWidth-1:0] credit_count_i,
    // VC allocation
    output logic [Vcs-1:0] va_req_o,
    output hw_pkg::port_e [Vcs-1:0] va_port_o,
    output logic [Vcs-1:0] va_vc_o,
    input logic [Vcs-1:0] va_grant_i,
    // Switch allocation
    output logic sa_req_o,
    output hw_pkg::port_e sa_port_o,
    output logic [hw_pkg::VcIndexWidth-1:0] sa_out_vc_o,
    output logic sa_tail_o,
    input logic sa_grant_i,
    output hw_pkg::flit_t switch_flit_o,
    // VC ownership, for assertions
    output logic [Vcs-1:0] owner_active_o,
    output hw_pkg::port_e [Vcs-1:0] owner_port_o,
    output logic [Vcs-1:0] owner_vc_o
);

  `include "hw_assert.svh"

  import hw_pkg::*;

  localparam int unsigned VcWidth = $clog2(Vcs);
  localparam int unsigned BufferCountWidth = $clog2(Depth + 1);

  typedef enum logic [1:0] {
    VC_IDLE   = 2'd0,
    VC_WAIT   = 2'd1,
    VC_HEAD   = 2'd2,
    VC_ACTIVE = 2'd3
  } vc_state_e;

  // ==========================================================================
  // Link register
  // ==========================================================================

  logic in_valid_q;
  flit_t in_flit_q;
  logic [VcIndexWidth-1:0] in_index;
  logic in_head;
  logic in_tail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= in_flit_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_flit_i.valid) begin
      in_flit_q <= in_flit_i.flit;
    end
  end

  assign in_index = {in_flit_q.ctrl.vnet, in_flit_q.ctrl.vc};
  assign in_head  = in_flit_q.ctrl.ftype[0];
  assign in_tail  = in_flit_q.ctrl.ftype[1];

  // ==========================================================================
  // VC buffers
  // ==========================================================================

  logic [Vcs-1:0] buffer_write;
  logic [Vcs-1:0] buffer_read;
  flit_t [Vcs-1:0] front;
  logic [Vcs-1:0][BufferCountWidth-1:0] count;
  logic [Vcs-1:0] buffer_ready;
  logic [Vcs-1:0] unused_buffer_valid;

  logic sa_valid_q;
  logic [VcWidth-1:0] sa_vc_q;

  for (genvar v = 0; v < Vcs; v++) begin : gen_buffer
    assign buffer_write[v] = in_valid_q && (in_index == VcIndexWidth'(v));
    assign buffer_read[v]  = sa_grant_i && (sa_vc_q == VcWidth'(v));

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
  // Route computation
  // ==========================================================================

  // At most one head a cycle arrives on a link, so one route unit serves
  // every VC of the input in the cycle after the head's buffer write.
  logic rc_valid_q;
  logic [VcWidth-1:0] rc_vc_q;
  endpoint_t rc_dst_q;
  port_e rc_port;

  endpoint_t in_dst;

  // Destination is the top field of head_t
  assign in_dst = endpoint_t'(in_flit_q.payload[PayloadWidth-1-:$bits(endpoint_t)]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rc_valid_q <= 1'b0;
      rc_vc_q    <= '0;
      rc_dst_q   <= '0;
    end else begin
      rc_valid_q <= in_valid_q && in_head;
      if (in_valid_q && in_head) begin
        rc_vc_q  <= VcWidth'(in_index);
        rc_dst_q <= in_dst;
      end
    end
  end

  hw_rtr_route u_route (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .x_i    (x_i),
      .y_i    (y_i),
      .valid_i(rc_valid_q),
      .dst_i  (rc_dst_q),
      .port_o (rc_port)
  );

  // ==========================================================================
  // VC state
  // ==========================================================================

  vc_state_e [Vcs-1:0] state_q, state_d;
  port_e [Vcs-1:0] route_q, route_d;
  logic [Vcs-1:0] out_vc_q, out_vc_d;
  logic [Vcs-1:0] front_tail;

  for (genvar v = 0; v < Vcs; v++) begin : gen_front
    assign front_tail[v] = front[v].ctrl.ftype[1];
  end

  always_comb begin
    state_d  = state_q;
    route_d  = route_q;
    out_vc_d = out_vc_q;
    for (int unsigned v = 0; v < Vcs; v++) begin
      unique case (state_q[v])
        VC_IDLE: begin
          if (rc_valid_q && rc_vc_q == VcWidth'(v)) begin
            state_d[v] = VC_WAIT;
            route_d[v] = rc_port;
          end
        end
        VC_WAIT: begin
          if (va_grant_i[v]) begin
            state_d[v]  = VC_HEAD;
            out_vc_d[v] = va_vc_o[v];
          end
        end
        VC_HEAD: begin
          if (buffer_read[v]) begin
            state_d[v] = front_tail[v] ? VC_IDLE : VC_ACTIVE;
          end
        end
        VC_ACTIVE: begin
          if (buffer_read[v] && front_tail[v]) begin
            state_d[v] = VC_IDLE;
          end
        end
        default: state_d[v] = VC_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= {Vcs{VC_IDLE}};
      route_q  <= {Vcs{PORT_LOCAL}};
      out_vc_q <= '0;
    end else begin
      state_q  <= state_d;
      route_q  <= route_d;
      out_vc_q <= out_vc_d;
    end
  end

  // ==========================================================================
  // VC allocation requests
  // ==========================================================================

  // Age of the two heads of each virtual network: the VC whose head came first
  logic [Vnets-1:0] age_q, age_d;

  always_comb begin
    age_d = age_q;
    for (int unsigned n = 0; n < Vnets; n++) begin
      if (in_valid_q && in_head && in_index[VcIndexWidth-1:1] == (VcIndexWidth - 1)'(n)) begin
        age_d[n] = !in_index[0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      age_q <= age_d;
    end
  end

  // Output state padded to every port code, so that reads stay in range
  localparam int unsigned PortSlots = 2 ** $bits(port_e);

  logic [PortSlots-1:0][Vcs-1:0] free_slots;
  logic [PortSlots-1:0][Vcs-1:0] give_slots;
  logic [PortSlots-1:0][Vcs-1:0][CreditWidth-1:0] count_slots;

  assign free_slots  = (PortSlots * Vcs)'(out_free_i);
  assign give_slots  = (PortSlots * Vcs)'(credit_give_i);
  assign count_slots = (PortSlots * Vcs * CreditWidth)'(credit_count_i);

  logic [Vcs-1:0] holds_vc;
  logic [Vcs-1:0] head_waits;
  logic [Vcs-1:0] order_blocked;
  logic [Vcs-1:0][VcsPerVnet-1:0] free_pair;

  for (genvar v = 0; v < Vcs; v++) begin : gen_va_req
    localparam int unsigned Vnet = v / VcsPerVnet;
    localparam int unsigned Other = v ^ 1;

    assign holds_vc[v] = (state_q[v] == VC_HEAD) || (state_q[v] == VC_ACTIVE);
    assign head_waits[v] = (state_q[v] == VC_WAIT) || (state_q[v] == VC_HEAD);

    // An older head of this virtual network, bound for the same output, has
    // not left yet. It blocks until it wins the switch, not only until it
    // holds a VC, because heads could otherwise leave in the wrong order.
    assign order_blocked[v] = head_waits[Other]
        && (route_q[Other] == route_q[v])
        && (age_q[Vnet] == 1'(Other % VcsPerVnet));

    assign free_pair[v] = free_slots[route_q[v]][Vnet*VcsPerVnet+:VcsPerVnet];
    assign va_req_o[v] = (state_q[v] == VC_WAIT) && !order_blocked[v] && (free_pair[v] != '0);
    assign va_vc_o[v] = !free_pair[v][0];
    assign va_port_o[v] = route_q[v];
  end

  // ==========================================================================
  // Switch allocation, input stage
  // ==========================================================================

  // The VC that requests the switch in the next cycle is chosen here from
  // registered state. A request still pending in this cycle is assumed to
  // win, so its flit and credit are not offered twice. A head whose VC
  // allocation is under way is offered too and drops out if it loses.
  logic [Vcs-1:0] pending;
  logic [Vcs-1:0] flit_ready;
  logic [Vcs-1:0] credit_ready;
  logic [Vcs-1:0] active_ready;
  logic [Vcs-1:0] offer;
  logic [Vcs-1:0] unused_offer_grant;
  logic [VcWidth-1:0] offer_vc;
  logic offer_valid;
  port_e sa_port_q;

  for (genvar v = 0; v < Vcs; v++) begin : gen_offer
    localparam int unsigned Vnet = v / VcsPerVnet;

    logic [BufferCountWidth:0] flits;
    logic [CreditWidth:0] credits;

    assign pending[v] = sa_valid_q && (sa_vc_q == VcWidth'(v));
    assign flits = (BufferCountWidth + 1)'(count[v]) + (BufferCountWidth + 1)'(buffer_write[v]);
    assign credits = (CreditWidth + 1)'(count_slots[route_q[v]][Vnet*VcsPerVnet+out_vc_q[v]])
        + (CreditWidth + 1)'(give_slots[route_q[v]][Vnet*VcsPerVnet+out_vc_q[v]]);

    assign flit_ready[v] = flits > (BufferCountWidth + 1)'(pending[v]);
    assign credit_ready[v] = credits > (CreditWidth + 1)'(pending[v]);
    assign active_ready[v] = holds_vc[v] && flit_ready[v] && credit_ready[v]
        && !(pending[v] && front_tail[v]);
    assign offer[v] = active_ready[v] || va_req_o[v];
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sa_valid_q <= 1'b0;
      sa_vc_q    <= '0;
      sa_port_q  <= PORT_LOCAL;
    end else begin
      sa_valid_q <= offer_valid;
      if (offer_valid) begin
        sa_vc_q   <= offer_vc;
        sa_port_q <= route_q[offer_vc];
      end
    end
  end

  // ==========================================================================
  // Switch allocation request and switch read
  // ==========================================================================

  flit_t sa_flit;
  flit_t switch_flit_q;
  link_credit_t credit_q;

  assign sa_req_o = sa_valid_q && holds_vc[sa_vc_q];
  assign sa_port_o = sa_port_q;
  assign sa_out_vc_o = (VcIndexWidth'(sa_vc_q) & ~VcIndexWidth'(1))
      | VcIndexWidth'(out_vc_q[sa_vc_q]);
  assign sa_tail_o = front_tail[sa_vc_q];

  always_comb begin
    sa_flit = front[sa_vc_q];
    sa_flit.ctrl.vc = out_vc_q[sa_vc_q];
  end

  always_ff @(posedge clk_i) begin
    if (sa_grant_i) begin
      switch_flit_q <= sa_flit;
    end
  end

  // Credit for the freed slot leaves with the switch grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q.valid <= sa_grant_i;
      credit_q.vc    <= VcIndexWidth'(sa_vc_q);
    end
  end

  assign in_credit_o   = credit_q;
  assign switch_flit_o = switch_flit_q;

  for (genvar v = 0; v < Vcs; v++) begin : gen_owner
    assign owner_active_o[v] = holds_vc[v];
    assign owner_port_o[v]   = route_q[v];
    assign owner_vc_o[v]     = out_vc_q[v];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Packet open in each VC, from head to tail as written
  logic [Vcs-1:0] open_q;
  logic [VcWidth-1:0] in_vc;

  assign in_vc = in_index[VcWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      for (int unsigned v = 0; v < Vcs; v++) begin
        if (buffer_write[v]) begin
          open_q[v] <= !in_tail;
        end
      end
    end
  end

  if (Vcs < NumVcs) begin : gen_range_check
    `HW_ASSERT(InVcInRange_A, in_valid_q |-> in_index < VcIndexWidth'(Vcs))
  end
  `HW_ASSERT(InNoWriteWhenFull_A, (buffer_write & ~buffer_ready) == '0)
  `HW_ASSERT(InHeadStartsPacket_A, in_valid_q && in_head |-> !open_q[in_vc])
  `HW_ASSERT(InBodyInPacket_A, in_valid_q && !in_head |-> open_q[in_vc])
  `HW_ASSERT(InHeadIntoIdleVc_A,
             in_valid_q && in_head |-> state_q[in_vc] == VC_IDLE && count[in_vc] == '0)
  `HW_ASSERT(InRouteOnIdle_A, rc_valid_q |-> state_q[rc_vc_q] == VC_IDLE)
  `HW_ASSERT(InVaGrantRequested_A, (va_grant_i & ~va_req_o) == '0)
  `HW_ASSERT(InSaGrantRequested_A, sa_grant_i |-> sa_req_o)
  `HW_ASSERT(InSaHasFlit_A, sa_req_o |-> count[sa_vc_q] != '0)
  `HW_ASSERT(InCreditKnown_A, !$isunknown(in_credit_o.valid))

endmodule
