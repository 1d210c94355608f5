// ============================================================================
// hw_ni.sv  Network interface of a cluster tile or hub endpoint
// ============================================================================

module hw_ni #(
    parameter bit               HubMode = 1'b0,
    parameter hw_pkg::ep_port_e EpPort  = hw_pkg::EP_CLUSTER
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                 [  hw_pkg::CoordWidth-1:0] x_i,
    input  logic                 [  hw_pkg::CoordWidth-1:0] y_i,
    input  logic                 [hw_pkg::ClusterWidth-1:0] cluster_i,
    // Router side
    input  hw_pkg::link_la_t                                link_la_i,
    input  hw_pkg::link_flit_t                              link_in_i,
    output hw_pkg::link_credit_t                            link_credit_o,
    output hw_pkg::link_la_t                                link_la_o,
    output hw_pkg::link_flit_t                              link_out_o,
    input  hw_pkg::link_credit_t                            link_credit_i,
    // Client streams
    output logic                 [    hw_pkg::NumVnets-1:0] rx_valid_o,
    input  logic                 [    hw_pkg::NumVnets-1:0] rx_ready_i,
    output hw_pkg::pkt_flit_t    [    hw_pkg::NumVnets-1:0] rx_flit_o,
    input  logic                 [    hw_pkg::NumVnets-1:0] tx_valid_i,
    output logic                 [    hw_pkg::NumVnets-1:0] tx_ready_o,
    input  hw_pkg::pkt_flit_t    [    hw_pkg::NumVnets-1:0] tx_flit_i,
    // Cluster units
    output logic                 [    hw_pkg::NumUnits-1:0] cmd_valid_o,
    input  logic                 [    hw_pkg::NumUnits-1:0] cmd_ready_i,
    output hw_pkg::cmd_t                                    cmd_o,
    input  logic                 [    hw_pkg::NumUnits-1:0] msg_valid_i,
    output logic                 [    hw_pkg::NumUnits-1:0] msg_ready_o,
    input  hw_pkg::msg_t         [    hw_pkg::NumUnits-1:0] msg_i,
    input  logic                                            scan_release_i,
    output hw_pkg::reg_req_t                                reg_req_o,
    input  hw_pkg::reg_rsp_t     [    hw_pkg::NumUnits-1:0] reg_rsp_i,
    input  logic                                            fence_i,
    input  logic                                            pwr_ok_i,
    output logic                                            abort_o
);

  import hw_pkg::*;

  `include "hw_assert.svh"

  // ==========================================================================
  // Reset gate
  // ==========================================================================

  // Ports that accept transfers are held off until the first edge after reset.
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Inbound and outbound paths
  // ==========================================================================

  // An endpoint buffers every flit and does not use the router's lookahead.
  logic unused_lookahead;

  assign unused_lookahead = ^link_la_i;

  logic      [NumVnets-1:0] inbound_valid;
  logic      [NumVnets-1:0] inbound_ready;
  pkt_flit_t [NumVnets-1:0] inbound_flit;
  logic      [NumVnets-1:0] outbound_valid;
  logic      [NumVnets-1:0] outbound_ready;
  pkt_flit_t [NumVnets-1:0] outbound_flit;

  hw_ni_inbound #(
      .HubMode(HubMode)
  ) u_inbound (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .link_in_i    (link_in_i),
      .link_credit_o(link_credit_o),
      .out_valid_o  (inbound_valid),
      .out_ready_i  (inbound_ready),
      .out_flit_o   (inbound_flit)
  );

  hw_ni_outbound #(
      .HubMode(HubMode)
  ) u_outbound (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (outbound_valid),
      .in_ready_o   (outbound_ready),
      .in_flit_i    (outbound_flit),
      .x_i          (x_i),
      .y_i          (y_i),
      .link_la_o    (link_la_o),
      .link_out_o   (link_out_o),
      .link_credit_i(link_credit_i)
  );

  if (HubMode) begin : gen_hub

    // ========================================================================
    // Hub endpoint pass-through
    // ========================================================================

    logic unused_cluster;

    assign rx_valid_o = inbound_valid;
    assign rx_flit_o = inbound_flit;
    assign inbound_ready = rx_ready_i;
    assign outbound_valid = tx_valid_i & {NumVnets{active_q}};
    assign outbound_flit = tx_flit_i;
    assign tx_ready_o = outbound_ready & {NumVnets{active_q}};

    assign cmd_valid_o = '0;
    assign cmd_o = '0;
    assign msg_ready_o = '0;
    assign reg_req_o = '0;
    assign abort_o = 1'b0;

    assign unused_cluster = ^{cluster_i, cmd_ready_i, msg_valid_i, msg_i, scan_release_i, reg_rsp_i,
                              fence_i, pwr_ok_i};

  end else begin : gen_cluster

    // ========================================================================
    // Fence
    // ========================================================================

    logic    fenced;
    status_e fence_status;

    assign fenced       = fence_i || !pwr_ok_i;
    assign fence_status = fence_i ? STATUS_FENCED : STATUS_ABORTED;
    assign abort_o      = fenced;

    `HW_ASSERT(NiAbortWhileFenced_A, abort_o == (fence_i || !pwr_ok_i))

    // ========================================================================
    // Client streams
    // ========================================================================

    logic scan_sunk;
    logic unused_streams;

    hw_ni_sink u_scan_sink (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .fenced_i   (fenced),
        .in_valid_i (inbound_valid[VNET_SCAN]),
        .in_ready_o (inbound_ready[VNET_SCAN]),
        .in_flit_i  (inbound_flit[VNET_SCAN]),
        .out_valid_o(rx_valid_o[VNET_SCAN]),
        .out_ready_i(rx_ready_i[VNET_SCAN]),
        .out_flit_o (rx_flit_o[VNET_SCAN]),
        .sunk_o     (scan_sunk)
    );

    assign rx_valid_o[VNET_RSP] = inbound_valid[VNET_RSP];
    assign rx_flit_o[VNET_RSP] = inbound_flit[VNET_RSP];
    assign inbound_ready[VNET_RSP] = rx_ready_i[VNET_RSP];

    assign rx_valid_o[VNET_CTRL] = 1'b0;
    assign rx_flit_o[VNET_CTRL] = '0;
    assign rx_valid_o[VNET_REQ] = 1'b0;
    assign rx_flit_o[VNET_REQ] = '0;
    assign inbound_ready[VNET_REQ] = 1'b1;

    assign outbound_valid[VNET_REQ] = tx_valid_i[VNET_REQ] && active_q;
    assign outbound_flit[VNET_REQ] = tx_flit_i[VNET_REQ];
    assign tx_ready_o[VNET_REQ] = outbound_ready[VNET_REQ] && active_q;

    assign outbound_valid[VNET_SCAN] = 1'b0;
    assign outbound_flit[VNET_SCAN] = '0;
    assign outbound_valid[VNET_RSP] = 1'b0;
    assign outbound_flit[VNET_RSP] = '0;
    assign tx_ready_o[VNET_CTRL] = 1'b0;
    assign tx_ready_o[VNET_SCAN] = 1'b0;
    assign tx_ready_o[VNET_RSP] = 1'b0;

    assign unused_streams = ^{rx_ready_i[VNET_CTRL], rx_ready_i[VNET_REQ],
                              tx_valid_i[VNET_CTRL], tx_flit_i[VNET_CTRL],
                              tx_valid_i[VNET_SCAN], tx_flit_i[VNET_SCAN],
                              tx_valid_i[VNET_RSP], tx_flit_i[VNET_RSP],
                              inbound_valid[VNET_REQ], inbound_flit[VNET_REQ],
                              outbound_ready[VNET_SCAN], outbound_ready[VNET_RSP]};

    // ========================================================================
    // Command dispatch and register unit
    // ========================================================================

    logic                       regs_valid;
    logic                       regs_ready;
    hw_ni_pkg::regs_cmd_t       regs_cmd;
    logic                       unknown;
    logic                 [1:0] ctrl_credits;
    logic                       answer_valid;
    logic                       answer_ready;
    hw_ni_pkg::answer_t         answer;

    hw_ni_dispatch u_dispatch (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .fenced_i      (fenced),
        .fence_status_i(fence_status),
        .in_valid_i    (inbound_valid[VNET_CTRL]),
        .in_ready_o    (inbound_ready[VNET_CTRL]),
        .in_flit_i     (inbound_flit[VNET_CTRL]),
        .cmd_valid_o   (cmd_valid_o),
        .cmd_ready_i   (cmd_ready_i),
        .cmd_o         (cmd_o),
        .regs_valid_o  (regs_valid),
        .regs_ready_i  (regs_ready),
        .regs_cmd_o    (regs_cmd),
        .unknown_o     (unknown),
        .credits_o     (ctrl_credits)
    );

    hw_ni_regs u_regs (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .x_i           (x_i),
        .y_i           (y_i),
        .cluster_i     (cluster_i),
        .pwr_ok_i      (pwr_ok_i),
        .fence_i       (fence_i),
        .abort_i       (abort_o),
        .unknown_i     (unknown),
        .cmd_valid_i   (regs_valid),
        .cmd_ready_o   (regs_ready),
        .cmd_i         (regs_cmd),
        .reg_req_o     (reg_req_o),
        .reg_rsp_i     (reg_rsp_i),
        .answer_valid_o(answer_valid),
        .answer_ready_i(answer_ready),
        .answer_o      (answer)
    );

    // ========================================================================
    // Messages and credit return
    // ========================================================================

    logic [1:0] scan_credits;

    assign scan_credits = 2'(scan_release_i) + 2'(scan_sunk);

    hw_ni_msg #(
        .EpPort(EpPort)
    ) u_msg (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .x_i           (x_i),
        .y_i           (y_i),
        .answer_valid_i(answer_valid),
        .answer_ready_o(answer_ready),
        .answer_i      (answer),
        .msg_valid_i   (msg_valid_i & {NumUnits{active_q}}),
        .msg_ready_o   (msg_ready_o),
        .msg_i         (msg_i),
        .ctrl_credits_i(ctrl_credits),
        .scan_credits_i(scan_credits),
        .out_valid_o   (outbound_valid[VNET_CTRL]),
        .out_ready_i   (outbound_ready[VNET_CTRL]),
        .out_flit_o    (outbound_flit[VNET_CTRL])
    );

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  for (genvar v = 0; v < NumVnets; v++) begin : gen_stream_assert
    `HW_ASSERT_HANDSHAKE(RxHandshake_A, rx_valid_o[v], rx_ready_i[v], rx_flit_o[v])
    `HW_ASSERT_HANDSHAKE(TxHandshake_A, tx_valid_i[v], tx_ready_o[v], tx_flit_i[v])
  end

  for (genvar u = 0; u < NumUnits; u++) begin : gen_unit_assert
    `HW_ASSERT_HANDSHAKE(CmdHandshake_A, cmd_valid_o[u], cmd_ready_i[u], cmd_o)
    if (!HubMode && (u != UNIT_REGS)) begin : gen_msg
      `HW_ASSERT_HANDSHAKE(MsgHandshake_A, msg_valid_i[u], msg_ready_o[u], msg_i[u])
    end
  end

  `HW_ASSERT(CmdOneHot_A, $onehot0(cmd_valid_o))
  `HW_ASSERT_KNOWN(LinkOutValidKnown_A, link_out_o.valid)
  `HW_ASSERT_KNOWN(LinkCreditValidKnown_A, link_credit_o.valid)

endmodule
