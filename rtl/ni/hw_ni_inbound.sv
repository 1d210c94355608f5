// ============================================================================
// hw_ni_inbound.sv  Inbound VC buffers, ordered drain and queues
// ============================================================================

module hw_ni_inbound #(
    parameter bit HubMode = 1'b0
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  hw_pkg::link_flit_t                          link_in_i,
    output hw_pkg::link_credit_t                        link_credit_o,
    output logic                 [hw_pkg::NumVnets-1:0] out_valid_o,
    input  logic                 [hw_pkg::NumVnets-1:0] out_ready_i,
    output hw_pkg::pkt_flit_t    [hw_pkg::NumVnets-1:0] out_flit_o
);

  import hw_pkg::*;

  `include "hw_assert.svh"

  localparam int unsigned VnetWidth = $clog2(NumVnets);
  localparam int unsigned OrderCountWidth = $clog2(VcsPerVnet + 1);
  localparam int unsigned VcCountWidth = $clog2(VcDepth + 1);

  // ==========================================================================
  // VC buffers
  // ==========================================================================

  logic      [VcIndexWidth-1:0] in_vc;
  pkt_flit_t                    in_flit;
  logic                         in_head;
  logic      [      NumVcs-1:0] vc_push;
  logic      [      NumVcs-1:0] vc_pop;
  logic      [      NumVcs-1:0] vc_in_ready;
  logic      [      NumVcs-1:0] vc_out_valid;
  pkt_flit_t [      NumVcs-1:0] vc_out_flit;
  logic      [      NumVcs-1:0] vc_in_packet_q;
  logic      [VcCountWidth-1:0] vc_count       [NumVcs];

  assign in_vc           = {link_in_i.flit.ctrl.vnet, link_in_i.flit.ctrl.vc};
  assign in_head         = link_in_i.flit.ctrl.ftype inside {FLIT_HEAD, FLIT_HEADTAIL};
  assign in_flit.head    = in_head;
  assign in_flit.tail    = link_in_i.flit.ctrl.ftype inside {FLIT_TAIL, FLIT_HEADTAIL};
  assign in_flit.payload = link_in_i.flit.payload;

  for (genvar vc = 0; vc < NumVcs; vc++) begin : gen_vc
    assign vc_push[vc] = link_in_i.valid && (in_vc == VcIndexWidth'(vc));

    hw_fifo #(
        .Width($bits(pkt_flit_t)),
        .Depth(VcDepth)
    ) u_buffer (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (1'b0),
        .in_valid_i (vc_push[vc]),
        .in_ready_o (vc_in_ready[vc]),
        .in_data_i  (in_flit),
        .out_valid_o(vc_out_valid[vc]),
        .out_ready_i(vc_pop[vc]),
        .out_data_o (vc_out_flit[vc]),
        .count_o    (vc_count[vc])
    );

    // Packet framing per VC
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        vc_in_packet_q[vc] <= 1'b0;
      end else if (vc_push[vc]) begin
        vc_in_packet_q[vc] <= !in_flit.tail;
      end
    end

    `HW_ASSERT(InboundVcNoOverflow_A, vc_push[vc] |-> vc_in_ready[vc])
    `HW_ASSERT(InboundVcNoInterleave_A, vc_push[vc] |-> (in_head == !vc_in_packet_q[vc]))
    `HW_ASSERT(InboundVcCount_A, vc_count[vc] <= VcCountWidth'(VcDepth))
  end

  // ==========================================================================
  // Head order per virtual network
  // ==========================================================================

  // A VC holds at most one packet because the router reuses it only after every
  // credit is back. Two entries therefore cover both VCs.
  logic [NumVnets-1:0] order_push;
  logic [NumVnets-1:0] order_pop;
  logic [NumVnets-1:0] order_in_ready;
  logic [NumVnets-1:0] order_valid;
  logic [NumVnets-1:0] order_vc;
  logic [OrderCountWidth-1:0] unused_order_count[NumVnets];

  for (genvar v = 0; v < NumVnets; v++) begin : gen_order
    assign order_push[v] = link_in_i.valid && in_head && (link_in_i.flit.ctrl.vnet == vnet_e'(v));

    hw_fifo #(
        .Width(1),
        .Depth(VcsPerVnet)
    ) u_order (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (1'b0),
        .in_valid_i (order_push[v]),
        .in_ready_o (order_in_ready[v]),
        .in_data_i  (link_in_i.flit.ctrl.vc),
        .out_valid_o(order_valid[v]),
        .out_ready_i(order_pop[v]),
        .out_data_o (order_vc[v]),
        .count_o    (unused_order_count[v])
    );

    `HW_ASSERT(InboundOrderNoOverflow_A, order_push[v] |-> order_in_ready[v])
  end

  // ==========================================================================
  // Drain arbitration
  // ==========================================================================

  logic      [    NumVnets-1:0] cand_valid;
  pkt_flit_t [    NumVnets-1:0] cand_flit;
  logic      [    NumVnets-1:0] queue_in_ready;
  logic      [    NumVnets-1:0] drain_req;
  logic      [    NumVnets-1:0] drain_grant;
  logic      [   VnetWidth-1:0] drain_vnet;
  logic                         drain_valid;
  logic      [VcIndexWidth-1:0] drain_vc;
  logic      [    NumVnets-1:0] deliver_mid_q;

  for (genvar v = 0; v < NumVnets; v++) begin : gen_cand
    assign cand_valid[v] = order_valid[v] && vc_out_valid[{VnetWidth'(v), order_vc[v]}];
    assign cand_flit[v]  = vc_out_flit[{VnetWidth'(v), order_vc[v]}];
    assign drain_req[v]  = cand_valid[v] && queue_in_ready[v];
    assign order_pop[v]  = drain_grant[v] && cand_flit[v].tail;

    // Delivered framing per network
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        deliver_mid_q[v] <= 1'b0;
      end else if (drain_grant[v]) begin
        deliver_mid_q[v] <= !cand_flit[v].tail;
      end
    end

    `HW_ASSERT(InboundDrainFraming_A, drain_grant[v] |-> (cand_flit[v].head == !deliver_mid_q[v]))
  end

  hw_rr_arb #(
      .Num(NumVnets)
  ) u_drain_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (drain_req),
      .advance_i(1'b1),
      .grant_o  (drain_grant),
      .index_o  (drain_vnet),
      .valid_o  (drain_valid)
  );

  assign drain_vc = {drain_vnet, order_vc[drain_vnet]};

  always_comb begin
    vc_pop = '0;
    if (drain_valid) begin
      vc_pop[drain_vc] = 1'b1;
    end
  end

  // Registered credit return
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_credit_o <= '0;
    end else begin
      link_credit_o.valid <= drain_valid;
      link_credit_o.vc    <= drain_vc;
    end
  end

  `HW_ASSERT(InboundDrainOneFlit_A, $onehot0(vc_pop))
  `HW_ASSERT(InboundDrainHasFlit_A, drain_valid |-> vc_out_valid[drain_vc])

  // ==========================================================================
  // Inbound queues
  // ==========================================================================

  for (genvar v = 0; v < NumVnets; v++) begin : gen_queue
    localparam int unsigned Depth = hw_ni_pkg::rx_queue_depth(HubMode, vnet_e'(v));

    if (Depth > 0) begin : gen_fifo
      logic [$clog2(Depth+1)-1:0] unused_count;

      hw_fifo #(
          .Width($bits(pkt_flit_t)),
          .Depth(Depth)
      ) u_queue (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .clear_i    (1'b0),
          .in_valid_i (drain_grant[v]),
          .in_ready_o (queue_in_ready[v]),
          .in_data_i  (cand_flit[v]),
          .out_valid_o(out_valid_o[v]),
          .out_ready_i(out_ready_i[v]),
          .out_data_o (out_flit_o[v]),
          .count_o    (unused_count)
      );
    end else begin : gen_sink
      // Unused mode, drained flits dropped
      logic unused_ready;

      assign queue_in_ready[v] = 1'b1;
      assign out_valid_o[v]    = 1'b0;
      assign out_flit_o[v]     = '0;
      assign unused_ready      = out_ready_i[v];
    end
  end

endmodule
