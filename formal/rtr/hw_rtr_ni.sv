// ============================================================================
// hw_rtr_ni.sv  Router with a cluster NI on its local port
// ============================================================================

module hw_rtr_ni #(
    localparam int unsigned Vcs      = hw_pkg::NumVcs,
    localparam int unsigned VcWidth  = $clog2(Vcs),
    // Sinks on every output but the local one
    localparam int unsigned NumSinks = hw_pkg::NumPorts - 1
) (
    input logic                                                       clk_i,
    input logic                                                       rst_ni,
    // Raw stimulus of the east neighbour, made legal in it
    input logic                                                       src_want_i,
    input logic               [             VcWidth-1:0]              src_vc_i,
    input hw_pkg::flit_type_e                                         src_type_i,
    input logic               [hw_pkg::PayloadWidth-1:0]              src_payload_i,
    input hw_pkg::port_e                                              src_port_i,
    input logic               [            NumSinks-1:0]              sink_want_i,
    input logic               [            NumSinks-1:0][VcWidth-1:0] sink_vc_i,
    // Cluster side of the NI
    input logic               [    hw_pkg::NumVnets-1:0]              rx_ready_i,
    input logic                                                       req_valid_i,
    input logic                                                       req_tail_i,
    input logic               [hw_pkg::PayloadWidth-1:0]              req_payload_i,
    input logic               [    hw_pkg::NumUnits-1:0]              cmd_ready_i,
    input logic               [    hw_pkg::NumUnits-1:0]              msg_valid_i,
    input hw_pkg::msg_t       [    hw_pkg::NumUnits-1:0]              msg_i,
    input logic                                                       scan_release_i,
    input hw_pkg::reg_rsp_t   [    hw_pkg::NumUnits-1:0]              reg_rsp_i,
    input logic                                                       fence_i,
    input logic                                                       pwr_ok_i
);

  `include "hw_assert.svh"

  import hw_pkg::*;

  localparam int unsigned Depth = VcDepth;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  // Control field of an unused flight stage
  localparam flit_ctrl_t Idle = '0;
  localparam link_la_t IdleLa = '0;
  localparam logic [CoordWidth-1:0] TileX = 2'd1;
  localparam logic [CoordWidth-1:0] TileY = 2'd1;

  link_la_t [NumPorts-1:0] in_la, out_la;
  link_flit_t [NumPorts-1:0] in_flit, out_flit;
  link_credit_t [NumPorts-1:0] in_credit, out_credit;

  // ==========================================================================
  // Upstream neighbour on the east input
  // ==========================================================================

  logic [Vcs-1:0][CountWidth-1:0] src_credit;
  logic [Vcs-1:0] src_open;
  port_e [Vcs-1:0] src_port;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_idle
    if (p != PORT_LOCAL && p != PORT_EAST) begin : gen_tie
      assign in_la[p]   = '0;
      assign in_flit[p] = '0;
    end
  end

  hw_rtr_fv_source #(
      .Vcs  (Vcs),
      .Depth(Depth)
  ) u_source (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .want_i        (src_want_i),
      .vc_i          (src_vc_i),
      .type_i        (src_type_i),
      .payload_i     (src_payload_i),
      .port_i        (src_port_i),
      .la_o          (in_la[PORT_EAST]),
      .flit_o        (in_flit[PORT_EAST]),
      .credit_i      (in_credit[PORT_EAST]),
      .credit_count_o(src_credit),
      .open_o        (src_open),
      .port_o        (src_port)
  );

  hw_rtr_link_check #(
      .Vcs  (Vcs),
      .Depth(Depth)
  ) u_east_check (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .credit_count_i(src_credit),
      .sent_open_i(src_open),
      .stage_valid_i({1'b0, in_flit[PORT_EAST].valid, u_rtr.u_lemmas.register_valid_o[PORT_EAST]}),
      .stage_ctrl_i({
        Idle, in_flit[PORT_EAST].flit.ctrl, u_rtr.u_lemmas.register_ctrl_o[PORT_EAST]
      }),
      .stage_hold_i({2'b11, u_rtr.u_lemmas.register_hold_o[PORT_EAST]}),
      .stage_la_known_i(3'b010),
      .stage_la_i({IdleLa, u_rtr.u_lemmas.register_la_o[PORT_EAST], IdleLa}),
      .port_known_i(1'b1),
      .sent_port_i(src_port),
      .route_i(u_rtr.u_lemmas.route_o[PORT_EAST]),
      .buffer_count_i(u_rtr.u_lemmas.buffer_count_o[PORT_EAST]),
      .buffer_open_i(u_rtr.u_lemmas.buffer_open_o[PORT_EAST]),
      .credit_i(in_credit[PORT_EAST])
  );

  // ==========================================================================
  // Router and NI
  // ==========================================================================

  hw_rtr u_rtr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .x_i         (TileX),
      .y_i         (TileY),
      .in_la_i     (in_la),
      .in_flit_i   (in_flit),
      .in_credit_o (in_credit),
      .out_la_o    (out_la),
      .out_flit_o  (out_flit),
      .out_credit_i(out_credit)
  );

  logic      [NumVnets-1:0] tx_valid;
  logic      [NumVnets-1:0] tx_ready;
  pkt_flit_t [NumVnets-1:0] tx_flit;
  logic                     req_push;
  logic                     req_open_q;

  // REQ packets from the cluster, framed: a head exactly when none is open
  always_comb begin
    tx_valid = '0;
    tx_flit = '0;
    tx_valid[VNET_REQ] = req_valid_i;
    tx_flit[VNET_REQ].head = !req_open_q;
    tx_flit[VNET_REQ].tail = req_tail_i;
    tx_flit[VNET_REQ].payload = req_payload_i;
  end

  assign req_push = tx_valid[VNET_REQ] && tx_ready[VNET_REQ];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_open_q <= 1'b0;
    end else if (req_push) begin
      req_open_q <= !req_tail_i;
    end
  end

  logic [NumVnets-1:0] unused_rx_valid;
  pkt_flit_t [NumVnets-1:0] unused_rx_flit;
  logic [NumUnits-1:0] unused_cmd_valid;
  cmd_t unused_cmd;
  logic [NumUnits-1:0] msg_ready;
  reg_req_t unused_reg_req;
  logic unused_abort;

  hw_ni #(
      .HubMode(1'b0),
      .EpPort (EP_CLUSTER)
  ) u_ni (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .x_i           (TileX),
      .y_i           (TileY),
      .cluster_i     (ClusterWidth'(5)),
      .link_la_i     (out_la[PORT_LOCAL]),
      .link_in_i     (out_flit[PORT_LOCAL]),
      .link_credit_o (out_credit[PORT_LOCAL]),
      .link_la_o     (in_la[PORT_LOCAL]),
      .link_out_o    (in_flit[PORT_LOCAL]),
      .link_credit_i (in_credit[PORT_LOCAL]),
      .rx_valid_o    (unused_rx_valid),
      .rx_ready_i    (rx_ready_i),
      .rx_flit_o     (unused_rx_flit),
      .tx_valid_i    (tx_valid),
      .tx_ready_o    (tx_ready),
      .tx_flit_i     (tx_flit),
      .cmd_valid_o   (unused_cmd_valid),
      .cmd_ready_i   (cmd_ready_i),
      .cmd_o         (unused_cmd),
      .msg_valid_i   (msg_valid_i),
      .msg_ready_o   (msg_ready),
      .msg_i         (msg_i),
      .scan_release_i(scan_release_i),
      .reg_req_o     (unused_reg_req),
      .reg_rsp_i     (reg_rsp_i),
      .fence_i       (fence_i),
      .pwr_ok_i      (pwr_ok_i),
      .abort_o       (unused_abort)
  );

  // ==========================================================================
  // NI to router link
  // ==========================================================================

  logic [Vcs-1:0][CountWidth-1:0] ni_credit;
  logic [Vcs-1:0][CountWidth-1:0] ni_held;

  for (genvar v = 0; v < Vcs; v++) begin : gen_ni_count
    assign ni_credit[v] = u_ni.u_outbound.credit_count[v];
    assign ni_held[v]   = u_ni.u_inbound.vc_count[v];
  end

  hw_rtr_link_check #(
      .Vcs  (Vcs),
      .Depth(Depth)
  ) u_inject_check (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .credit_count_i(ni_credit),
      .sent_open_i(u_ni.u_outbound.vc_busy_q),
      .stage_valid_i({
        u_ni.u_outbound.flit_q.valid,
        in_flit[PORT_LOCAL].valid,
        u_rtr.u_lemmas.register_valid_o[PORT_LOCAL]
      }),
      .stage_ctrl_i({
        u_ni.u_outbound.flit_q.flit.ctrl,
        in_flit[PORT_LOCAL].flit.ctrl,
        u_rtr.u_lemmas.register_ctrl_o[PORT_LOCAL]
      }),
      .stage_hold_i({2'b11, u_rtr.u_lemmas.register_hold_o[PORT_LOCAL]}),
      .stage_la_known_i(3'b110),
      .stage_la_i({in_la[PORT_LOCAL], u_rtr.u_lemmas.register_la_o[PORT_LOCAL], IdleLa}),
      .port_known_i(1'b1),
      .sent_port_i(u_ni.u_outbound.packet_port_q),
      .route_i(u_rtr.u_lemmas.route_o[PORT_LOCAL]),
      .buffer_count_i(u_rtr.u_lemmas.buffer_count_o[PORT_LOCAL]),
      .buffer_open_i(u_rtr.u_lemmas.buffer_open_o[PORT_LOCAL]),
      .credit_i(in_credit[PORT_LOCAL])
  );

  // ==========================================================================
  // Router to NI link
  // ==========================================================================

  hw_rtr_link_check #(
      .Vcs  (Vcs),
      .Depth(Depth)
  ) u_eject_check (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .credit_count_i(u_rtr.credit_count[PORT_LOCAL]),
      .sent_open_i(u_rtr.u_lemmas.sent_open_o[PORT_LOCAL]),
      .stage_valid_i({1'b0, u_rtr.u_lemmas.switch_valid_o[PORT_LOCAL], out_flit[PORT_LOCAL].valid}),
      .stage_ctrl_i({
        Idle, u_rtr.u_lemmas.switch_ctrl_o[PORT_LOCAL], out_flit[PORT_LOCAL].flit.ctrl
      }),
      .stage_hold_i(3'b111),
      .stage_la_known_i(3'b010),
      .stage_la_i({IdleLa, u_rtr.u_lemmas.switch_la_o[PORT_LOCAL], IdleLa}),
      .port_known_i(1'b0),
      .sent_port_i('0),
      .route_i('0),
      .buffer_count_i(ni_held),
      .buffer_open_i(u_ni.u_inbound.vc_in_packet_q),
      .credit_i(out_credit[PORT_LOCAL])
  );

  // ==========================================================================
  // Downstream neighbours on the other outputs
  // ==========================================================================

  logic [NumSinks-1:0][Vcs-1:0][CountWidth-1:0] sink_held;
  logic [NumSinks-1:0][Vcs-1:0] sink_open;

  for (genvar k = 0; k < NumSinks; k++) begin : gen_sink
    localparam int unsigned Port = k + 1;

    hw_rtr_fv_sink #(
        .Vcs  (Vcs),
        .Depth(Depth)
    ) u_sink (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .want_i  (sink_want_i[k]),
        .vc_i    (sink_vc_i[k]),
        .flit_i  (out_flit[Port]),
        .credit_o(out_credit[Port]),
        .held_o  (sink_held[k]),
        .open_o  (sink_open[k])
    );

    hw_rtr_link_check #(
        .Vcs  (Vcs),
        .Depth(Depth)
    ) u_out_check (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .credit_count_i  (u_rtr.credit_count[Port]),
        .sent_open_i     (u_rtr.u_lemmas.sent_open_o[Port]),
        .stage_valid_i   ({1'b0, u_rtr.u_lemmas.switch_valid_o[Port], out_flit[Port].valid}),
        .stage_ctrl_i    ({Idle, u_rtr.u_lemmas.switch_ctrl_o[Port], out_flit[Port].flit.ctrl}),
        .stage_hold_i    (3'b111),
        .stage_la_known_i(3'b010),
        .stage_la_i      ({IdleLa, u_rtr.u_lemmas.switch_la_o[Port], IdleLa}),
        .port_known_i    (1'b0),
        .sent_port_i     ('0),
        .route_i         ('0),
        .buffer_count_i  (sink_held[k]),
        .buffer_open_i   (sink_open[k]),
        .credit_i        (out_credit[Port])
    );
  end

  // ==========================================================================
  // NI injection invariants
  // ==========================================================================

  logic [NumVnets-1:0] ni_vnet_ok;

  for (genvar n = 0; n < NumVnets; n++) begin : gen_ni_lemma
    localparam int unsigned QueueDepth = hw_ni_pkg::tx_queue_depth(1'b0, vnet_e'(n));

    logic sending;
    logic busy_ok;
    logic queue_ok;
    logic source_ok;

    assign sending = u_ni.u_outbound.sending_q[n];

    // One VC of the network carries the packet being sent, and no other
    assign busy_ok = u_ni.u_outbound.vc_busy_q[2*n] == (sending && !u_ni.u_outbound.packet_vc_q[n])
        && u_ni.u_outbound.vc_busy_q[2*n+1] == (sending && u_ni.u_outbound.packet_vc_q[n]);

    if (QueueDepth > 0) begin : gen_queue
      localparam int unsigned PtrWidth = (QueueDepth > 1) ? $clog2(QueueDepth) : 1;
      localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);

      logic [PtrWidth-1:0] rd_ptr;
      logic [QueueCountWidth-1:0] count;
      logic in_packet;
      logic [QueueDepth-1:0] entry_ok;
      logic [QueueDepth-1:0] entry_last_tail;
      logic [QueueDepth-1:0] entry_tail;
      logic [QueueDepth-1:0] entry_packet;
      logic [QueueCountWidth-1:0] packets;

      assign rd_ptr = u_ni.u_outbound.gen_queue[n].gen_fifo.u_queue.rd_ptr_q;
      assign count = u_ni.u_outbound.gen_queue[n].gen_fifo.u_queue.count_q;
      assign in_packet = u_ni.u_outbound.gen_queue[n].gen_fifo.in_packet_q;

      // Queued flits are framed from the packet being sent to the one being written
      for (genvar k = 0; k < QueueDepth; k++) begin : gen_entry
        localparam int unsigned Previous = (k == 0) ? QueueDepth - 1 : k - 1;

        logic [QueueCountWidth:0] position;
        pkt_flit_t entry;

        assign position = (PtrWidth'(k) >= rd_ptr)
            ? (QueueCountWidth + 1)'(PtrWidth'(k) - rd_ptr)
            : (QueueCountWidth + 1)'(k + QueueDepth) - (QueueCountWidth + 1)'(rd_ptr);
        assign entry = u_ni.u_outbound.gen_queue[n].gen_fifo.u_queue.mem_q[k];
        assign entry_tail[k] = entry.tail;
        assign entry_last_tail[k] = entry.tail
            && (position == (QueueCountWidth + 1)'(count) - 1'b1);
        assign entry_ok[k] = (position >= (QueueCountWidth + 1)'(count))
            || (entry.head == ((position == '0) ? !sending : entry_tail[Previous]));
        assign entry_packet[k] = entry.tail && (position < (QueueCountWidth + 1)'(count));
      end

      // Whole packets queued, counted by their tails
      always_comb begin
        packets = '0;
        for (int k = 0; k < QueueDepth; k++) begin
          packets = packets + QueueCountWidth'(entry_packet[k]);
        end
      end

      assign queue_ok = (&entry_ok)
          && (in_packet == ((count == '0) ? sending : (entry_last_tail == '0)))
          && (u_ni.u_outbound.gen_queue[n].gen_fifo.packets_q == packets);
    end else begin : gen_no_queue
      assign queue_ok = !sending;
    end

    // What writes each queue is framed as the queue's writer side sees it
    if (n == VNET_CTRL) begin : gen_msg
      assign source_ok = (u_ni.u_outbound.gen_queue[n].gen_fifo.in_packet_q
                          == u_ni.gen_cluster.u_msg.stage_tail_q)
          && (!u_ni.gen_cluster.u_msg.stage_tail_q
              || (u_ni.gen_cluster.u_msg.stage_valid_q && u_ni.gen_cluster.u_msg.stage_q.has_data));
    end else if (n == VNET_REQ) begin : gen_req
      assign source_ok = u_ni.u_outbound.gen_queue[n].gen_fifo.in_packet_q == req_open_q;
    end else begin : gen_none
      assign source_ok = 1'b1;
    end

    assign ni_vnet_ok[n] = busy_ok && queue_ok && source_ok;
  end

`ifdef FORMAL
  `include "hw_fv_reset.svh"

  NiLemmas_P :
  assert property (@(posedge clk_i) !rst_ni || (&ni_vnet_ok));

  // Packets in both directions, against vacuous proofs
  NiReceivesTail_C :
  cover property (@(posedge clk_i) !f_first && out_flit[PORT_LOCAL].valid
                  && out_flit[PORT_LOCAL].flit.ctrl.ftype == FLIT_TAIL);
  NiSendsTail_C :
  cover property (@(posedge clk_i) !f_first && in_flit[PORT_LOCAL].valid
                  && in_flit[PORT_LOCAL].flit.ctrl.ftype == FLIT_TAIL);
`else
  `HW_ASSERT(NiLemmas_A, &ni_vnet_ok)
`endif

endmodule
