// ============================================================================
// hw_ni_outbound.sv  Outbound queues, VC selection and link output
// ============================================================================

module hw_ni_outbound #(
    parameter bit HubMode = 1'b0
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                 [hw_pkg::CoordWidth-1:0] x_i,
    input  logic                 [hw_pkg::CoordWidth-1:0] y_i,
    input  logic                 [  hw_pkg::NumVnets-1:0] in_valid_i,
    output logic                 [  hw_pkg::NumVnets-1:0] in_ready_o,
    input  hw_pkg::pkt_flit_t    [  hw_pkg::NumVnets-1:0] in_flit_i,
    output hw_pkg::link_la_t                              link_la_o,
    output hw_pkg::link_flit_t                            link_out_o,
    input  hw_pkg::link_credit_t                          link_credit_i
);

  import hw_pkg::*;

  `include "hw_assert.svh"

  localparam int unsigned VnetWidth = $clog2(NumVnets);
  localparam int unsigned CreditWidth = $clog2(VcDepth + 1);

  // ==========================================================================
  // Packet queues
  // ==========================================================================

  logic      [NumVnets-1:0] queue_valid;
  logic      [NumVnets-1:0] queue_pop;
  pkt_flit_t [NumVnets-1:0] queue_flit;
  logic      [NumVnets-1:0] queue_has_packet;

  // Hub-mode SCAN buffers
  logic                     scan_req;
  logic                     scan_grant;
  pkt_flit_t                scan_flit;
  logic                     scan_vc;
  logic      [         1:0] scan_open_count;

  for (genvar v = 0; v < NumVnets; v++) begin : gen_queue
    localparam int unsigned Depth = hw_ni_pkg::tx_queue_depth(HubMode, vnet_e'(v));

    if (HubMode && (v == VNET_SCAN)) begin : gen_scan
      logic unused_scan;

      assign queue_valid[v]      = 1'b0;
      assign queue_flit[v]       = '0;
      assign queue_has_packet[v] = 1'b0;
      assign unused_scan         = queue_pop[v] | queue_valid[v] | queue_has_packet[v];
    end else if (Depth > 0) begin : gen_fifo
      localparam int unsigned CountWidth = $clog2(Depth + 1);

      logic                  push;
      logic [CountWidth-1:0] count;
      logic [CountWidth-1:0] packets_q;
      logic [CountWidth-1:0] packets_d;
      logic                  in_packet_q;

      assign push = in_valid_i[v] && in_ready_o[v];

      hw_fifo #(
          .Width($bits(pkt_flit_t)),
          .Depth(Depth)
      ) u_queue (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .clear_i    (1'b0),
          .in_valid_i (in_valid_i[v]),
          .in_ready_o (in_ready_o[v]),
          .in_data_i  (in_flit_i[v]),
          .out_valid_o(queue_valid[v]),
          .out_ready_i(queue_pop[v]),
          .out_data_o (queue_flit[v]),
          .count_o    (count)
      );

      // Whole packets, counted by tails
      always_comb begin
        packets_d = packets_q;
        if (push && in_flit_i[v].tail) begin
          packets_d = packets_d + 1'b1;
        end
        if (queue_pop[v] && queue_flit[v].tail) begin
          packets_d = packets_d - 1'b1;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          packets_q   <= '0;
          in_packet_q <= 1'b0;
        end else begin
          packets_q <= packets_d;
          if (push) begin
            in_packet_q <= !in_flit_i[v].tail;
          end
        end
      end

      assign queue_has_packet[v] = (packets_q != '0);

      `HW_ASSERT(OutboundFraming_A, push |-> (in_flit_i[v].head == !in_packet_q))
      `HW_ASSERT(OutboundPacketFits_A, !((count == CountWidth'(Depth)) && (packets_q == '0)))
      `HW_ASSERT(OutboundPacketsInRange_A, packets_q <= count)
    end else begin : gen_none
      logic      unused_valid;
      pkt_flit_t unused_flit;

      assign in_ready_o[v]       = 1'b0;
      assign queue_valid[v]      = 1'b0;
      assign queue_flit[v]       = '0;
      assign queue_has_packet[v] = 1'b0;
      assign unused_valid        = in_valid_i[v] | queue_pop[v];
      assign unused_flit         = in_flit_i[v];
    end
  end

  // ==========================================================================
  // Credits and VC state
  // ==========================================================================

  logic [     NumVcs-1:0] credit_take;
  logic [     NumVcs-1:0] credit_give;
  logic [     NumVcs-1:0] credit_available;
  logic [     NumVcs-1:0] credit_full;
  logic [CreditWidth-1:0] credit_count     [NumVcs];
  logic [     NumVcs-1:0] vc_busy_q;
  logic [     NumVcs-1:0] vc_busy_d;
  logic [     NumVcs-1:0] vc_free;

  for (genvar vc = 0; vc < NumVcs; vc++) begin : gen_vc
    assign credit_give[vc] = link_credit_i.valid && (link_credit_i.vc == VcIndexWidth'(vc));

    hw_credit_cnt #(
        .Credits(VcDepth)
    ) u_credit (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .take_i     (credit_take[vc]),
        .give_i     (credit_give[vc]),
        .available_o(credit_available[vc]),
        .full_o     (credit_full[vc]),
        .count_o    (credit_count[vc])
    );

    // Last credit usable on arrival
    assign vc_free[vc] = !vc_busy_q[vc] &&
        (credit_full[vc] ||
         (credit_give[vc] && (credit_count[vc] == CreditWidth'(VcDepth - 1))));
  end

  if (HubMode) begin : gen_scan_buf
    hw_ni_scan_buf u_scan_buf (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .in_valid_i        (in_valid_i[VNET_SCAN]),
        .in_ready_o        (in_ready_o[VNET_SCAN]),
        .in_flit_i         (in_flit_i[VNET_SCAN]),
        .vc_free_i         (vc_free[VNET_SCAN*VcsPerVnet+:VcsPerVnet]),
        .credit_available_i(credit_available[VNET_SCAN*VcsPerVnet+:VcsPerVnet]),
        .req_o             (scan_req),
        .grant_i           (scan_grant),
        .flit_o            (scan_flit),
        .vc_o              (scan_vc),
        .open_count_o      (scan_open_count)
    );
  end else begin : gen_no_scan_buf
    assign scan_req        = 1'b0;
    assign scan_flit       = '0;
    assign scan_vc         = 1'b0;
    assign scan_open_count = '0;

    logic unused_scan_buf;
    assign unused_scan_buf = scan_req | scan_vc;
  end

  // ==========================================================================
  // Injection arbitration
  // ==========================================================================

  logic [NumVnets-1:0] sending_q;
  logic [NumVnets-1:0] sending_d;
  logic [NumVnets-1:0] packet_vc_q;
  logic [NumVnets-1:0] packet_vc_d;
  logic [NumVnets-1:0] new_vc;
  logic [NumVnets-1:0] use_vc;
  logic [NumVnets-1:0] inject_req;
  logic [NumVnets-1:0] arb_req;
  logic [NumVnets-1:0] inject_grant;
  logic [VnetWidth-1:0] inject_vnet;
  logic inject_valid;
  logic [VcIndexWidth-1:0] inject_vc;
  pkt_flit_t inject_flit;

  for (genvar v = 0; v < NumVnets; v++) begin : gen_vnet
    localparam int unsigned Vc0 = v * VcsPerVnet;
    localparam int unsigned Vc1 = v * VcsPerVnet + 1;

    assign new_vc[v] = !vc_free[Vc0];

    if (HubMode && (v == VNET_SCAN)) begin : gen_scan_req
      logic unused_new_vc;

      assign use_vc[v]     = scan_vc;
      assign inject_req[v] = scan_req;
      assign unused_new_vc = new_vc[v];
    end else begin : gen_queue_req
      assign use_vc[v] = sending_q[v] ? packet_vc_q[v] : new_vc[v];

      // Whole packet and free VC
      assign inject_req[v] = sending_q[v] ?
          (queue_valid[v] && credit_available[{VnetWidth'(v), packet_vc_q[v]}]) :
          (queue_has_packet[v] && (vc_free[Vc0] || vc_free[Vc1]));

      `HW_ASSERT(InjectWholePacket_A,
                 inject_grant[v] && !sending_q[v] |-> queue_has_packet[v] && queue_flit[v].head)
      `HW_ASSERT(InjectNoGap_A, sending_q[v] |-> queue_valid[v])
      `HW_ASSERT(InjectHeadOnFreeVc_A,
                 inject_grant[v] && !sending_q[v] |-> vc_free[{VnetWidth'(v), new_vc[v]}])
    end
  end

  // A SCAN flit that can go takes the link ahead of every other network, so
  // CTRL traffic never shifts the controller's slot grid.
  assign arb_req = (HubMode && inject_req[VNET_SCAN]) ? NumVnets'(1) << VNET_SCAN : inject_req;
  assign scan_grant = HubMode && inject_grant[VNET_SCAN];

  hw_rr_arb #(
      .Num(NumVnets)
  ) u_inject_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (arb_req),
      .advance_i(1'b1),
      .grant_o  (inject_grant),
      .index_o  (inject_vnet),
      .valid_o  (inject_valid)
  );

  assign queue_pop   = inject_grant;
  assign inject_vc   = {inject_vnet, use_vc[inject_vnet]};
  assign inject_flit = (HubMode && (inject_vnet == VnetWidth'(VNET_SCAN))) ? scan_flit :
      queue_flit[inject_vnet];

  always_comb begin
    credit_take = '0;
    if (inject_valid) begin
      credit_take[inject_vc] = 1'b1;
    end
  end

  // Packet and VC state
  always_comb begin
    sending_d   = sending_q;
    packet_vc_d = packet_vc_q;
    vc_busy_d   = vc_busy_q;
    if (inject_valid) begin
      if (!scan_grant) begin
        sending_d[inject_vnet]   = !inject_flit.tail;
        packet_vc_d[inject_vnet] = use_vc[inject_vnet];
      end
      vc_busy_d[inject_vc] = !inject_flit.tail;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sending_q   <= '0;
      packet_vc_q <= '0;
      vc_busy_q   <= '0;
    end else begin
      sending_q   <= sending_d;
      packet_vc_q <= packet_vc_d;
      vc_busy_q   <= vc_busy_d;
    end
  end

  // ==========================================================================
  // Lookahead and link output
  // ==========================================================================

  // Route held for the packet
  localparam int unsigned DstWidth = $bits(endpoint_t);

  port_e [NumVcs-1:0] packet_port_q;
  port_e inject_port;
  head_t inject_head;
  link_la_t la_q;
  link_flit_t flit_q;
  link_flit_t out_q;

  always_comb begin
    inject_head = head_t'(inject_flit.payload);
    inject_port = packet_port_q[inject_vc];
    if (inject_flit.head) begin
      inject_port = xy_route(endpoint_t'(inject_flit.payload[PayloadWidth-1-:DstWidth]), x_i, y_i);
    end
    inject_head.la_port = inject_port;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet_port_q <= {NumVcs{PORT_LOCAL}};
    end else if (inject_valid && inject_flit.head) begin
      packet_port_q[inject_vc] <= inject_port;
    end
  end

  // Lookahead one cycle before flit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      la_q   <= '0;
      flit_q <= '0;
      out_q  <= '0;
    end else begin
      la_q.valid   <= inject_valid;
      flit_q.valid <= inject_valid;
      if (inject_valid) begin
        la_q.ftype             <= flit_type_e'({inject_flit.tail, inject_flit.head});
        la_q.vnet              <= vnet_e'(inject_vnet);
        la_q.vc                <= use_vc[inject_vnet];
        la_q.port              <= inject_port;
        flit_q.flit.ctrl.ftype <= flit_type_e'({inject_flit.tail, inject_flit.head});
        flit_q.flit.ctrl.vnet  <= vnet_e'(inject_vnet);
        flit_q.flit.ctrl.vc    <= use_vc[inject_vnet];
        flit_q.flit.ctrl.err   <= 1'b0;
        flit_q.flit.ctrl.spare <= '0;
        flit_q.flit.payload    <= inject_flit.head ? inject_head : inject_flit.payload;
      end
      out_q.valid <= flit_q.valid;
      if (flit_q.valid) begin
        out_q.flit <= flit_q.flit;
      end
    end
  end

  assign link_la_o  = la_q;
  assign link_out_o = out_q;

  `HW_ASSERT(InjectOneFlit_A, $onehot0(credit_take))
  `HW_ASSERT(InjectWithCredit_A, inject_valid |-> credit_available[inject_vc])
  `HW_ASSERT(InjectBusyMatchesSending_A,
             $countones(vc_busy_q) == $countones(sending_q) + 32'(scan_open_count))
  if (HubMode) begin : gen_scan_assert
    `HW_ASSERT(InjectScanFirst_A, inject_req[VNET_SCAN] |-> scan_grant)
  end

endmodule
