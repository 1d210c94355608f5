// ============================================================================
// hw_tile.sv  Cluster tile: router, NI and test units
// ============================================================================

module hw_tile
  import hw_pkg::*;
#(
    parameter int unsigned Srams = SmallSrams
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic         [   CoordWidth-1:0] x_i,
    input  logic         [   CoordWidth-1:0] y_i,
    input  logic         [ ClusterWidth-1:0] cluster_i,
    // Mesh links, LOCAL entry unused
    input  link_la_t     [     NumPorts-1:0] in_la_i,
    input  link_flit_t   [     NumPorts-1:0] in_flit_i,
    output link_credit_t [     NumPorts-1:0] in_credit_o,
    output link_la_t     [     NumPorts-1:0] out_la_o,
    output link_flit_t   [     NumPorts-1:0] out_flit_o,
    input  link_credit_t [     NumPorts-1:0] out_credit_i,
    // Hub sideband
    input  logic                             fence_i,
    input  logic                             report_credit_i,
    input  logic                             pwr_ok_i,
    // Cluster pins
    output scan_req_t                        scan_req_o,
    input  scan_rsp_t                        scan_rsp_i,
    output sram_req_t                        sram_req_o,
    input  logic         [SramDataWidth-1:0] sram_rdata_i,
    output repair_req_t                      repair_req_o,
    input  logic                             repair_data_i,
    output logic                             chain_loaded_o
);

  `include "hw_assert.svh"

  // ==========================================================================
  // Router
  // ==========================================================================

  link_la_t     [NumPorts-1:0] rtr_in_la;
  link_flit_t   [NumPorts-1:0] rtr_in_flit;
  link_credit_t [NumPorts-1:0] rtr_in_credit;
  link_la_t     [NumPorts-1:0] rtr_out_la;
  link_flit_t   [NumPorts-1:0] rtr_out_flit;
  link_credit_t [NumPorts-1:0] rtr_out_credit;

  link_la_t                    ni_out_la;
  link_flit_t                  ni_out_flit;
  link_credit_t                ni_out_credit;

  always_comb begin
    rtr_in_la                  = in_la_i;
    rtr_in_flit                = in_flit_i;
    rtr_out_credit             = out_credit_i;
    rtr_in_la[PORT_LOCAL]      = ni_out_la;
    rtr_in_flit[PORT_LOCAL]    = ni_out_flit;
    rtr_out_credit[PORT_LOCAL] = ni_out_credit;
  end

  always_comb begin
    out_la_o                = rtr_out_la;
    out_flit_o              = rtr_out_flit;
    in_credit_o             = rtr_in_credit;
    out_la_o[PORT_LOCAL]    = '0;
    out_flit_o[PORT_LOCAL]  = '0;
    in_credit_o[PORT_LOCAL] = '0;
  end

  hw_rtr u_rtr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .x_i         (x_i),
      .y_i         (y_i),
      .in_la_i     (rtr_in_la),
      .in_flit_i   (rtr_in_flit),
      .in_credit_o (rtr_in_credit),
      .out_la_o    (rtr_out_la),
      .out_flit_o  (rtr_out_flit),
      .out_credit_i(rtr_out_credit)
  );

  // ==========================================================================
  // Network interface
  // ==========================================================================

  logic      [NumVnets-1:0] rx_valid;
  logic      [NumVnets-1:0] rx_ready;
  pkt_flit_t [NumVnets-1:0] rx_flit;
  logic      [NumVnets-1:0] tx_valid;
  logic      [NumVnets-1:0] tx_ready;
  pkt_flit_t [NumVnets-1:0] tx_flit;

  logic      [NumUnits-1:0] cmd_valid;
  logic      [NumUnits-1:0] cmd_ready;
  cmd_t                     cmd;
  logic      [NumUnits-1:0] msg_valid;
  logic      [NumUnits-1:0] msg_ready;
  msg_t      [NumUnits-1:0] msg;
  logic                     scan_release;
  reg_req_t                 reg_req;
  reg_rsp_t  [NumUnits-1:0] reg_rsp;
  logic                     abort;

  hw_ni #(
      .HubMode(1'b0),
      .EpPort (EP_CLUSTER)
  ) u_ni (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .x_i           (x_i),
      .y_i           (y_i),
      .cluster_i     (cluster_i),
      .link_la_i     (rtr_out_la[PORT_LOCAL]),
      .link_in_i     (rtr_out_flit[PORT_LOCAL]),
      .link_credit_o (ni_out_credit),
      .link_la_o     (ni_out_la),
      .link_out_o    (ni_out_flit),
      .link_credit_i (rtr_in_credit[PORT_LOCAL]),
      .rx_valid_o    (rx_valid),
      .rx_ready_i    (rx_ready),
      .rx_flit_o     (rx_flit),
      .tx_valid_i    (tx_valid),
      .tx_ready_o    (tx_ready),
      .tx_flit_i     (tx_flit),
      .cmd_valid_o   (cmd_valid),
      .cmd_ready_i   (cmd_ready),
      .cmd_o         (cmd),
      .msg_valid_i   (msg_valid),
      .msg_ready_o   (msg_ready),
      .msg_i         (msg),
      .scan_release_i(scan_release),
      .reg_req_o     (reg_req),
      .reg_rsp_i     (reg_rsp),
      .fence_i       (fence_i),
      .pwr_ok_i      (pwr_ok_i),
      .abort_o       (abort)
  );

  // ==========================================================================
  // Scan host
  // ==========================================================================

  scan_req_t scan_req;

  hw_scanhost u_scanhost (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .scan_valid_i  (rx_valid[VNET_SCAN]),
      .scan_ready_o  (rx_ready[VNET_SCAN]),
      .scan_flit_i   (rx_flit[VNET_SCAN]),
      .scan_release_o(scan_release),
      .msg_valid_o   (msg_valid[UNIT_SCAN]),
      .msg_ready_i   (msg_ready[UNIT_SCAN]),
      .msg_o         (msg[UNIT_SCAN]),
      .reg_req_i     (reg_req),
      .reg_rsp_o     (reg_rsp[UNIT_SCAN]),
      .abort_i       (abort),
      .scan_req_o    (scan_req),
      .scan_rsp_i    (scan_rsp_i)
  );

  // ==========================================================================
  // MBIST
  // ==========================================================================

  sram_req_t                  sram_req;
  logic                       bira_start;
  logic       [SramWidth-1:0] bira_sram;
  logic                       bira_fail_valid;
  fail_word_t                 bira_fail;
  logic                       bira_end;
  logic                       bira_usable;
  logic                       repair_ready;
  logic                       mbist_run;

  hw_mbist u_mbist (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_valid_i      (cmd_valid[UNIT_MBIST]),
      .cmd_ready_o      (cmd_ready[UNIT_MBIST]),
      .cmd_i            (cmd),
      .msg_valid_o      (msg_valid[UNIT_MBIST]),
      .msg_ready_i      (msg_ready[UNIT_MBIST]),
      .msg_o            (msg[UNIT_MBIST]),
      .reg_req_i        (reg_req),
      .reg_rsp_o        (reg_rsp[UNIT_MBIST]),
      .abort_i          (abort),
      .pwr_ok_i         (pwr_ok_i),
      .sram_req_o       (sram_req),
      .sram_rdata_i     (sram_rdata_i),
      .bira_start_o     (bira_start),
      .bira_sram_o      (bira_sram),
      .bira_fail_valid_o(bira_fail_valid),
      .bira_fail_o      (bira_fail),
      .bira_end_o       (bira_end),
      .bira_usable_o    (bira_usable),
      .repair_ready_i   (repair_ready),
      .run_o            (mbist_run)
  );

  // ==========================================================================
  // Redundancy analyser
  // ==========================================================================

  logic         [      SramWidth-1:0] bira_lookup_sram;
  logic         [2*SparesPerKind-1:0] spare_used;
  logic                               lrc_busy;
  logic                               bira_result_valid;
  logic                               bira_result_ready;
  bira_result_t                       bira_result;
  logic                               bira_discard;
  logic                               bira_busy;

  hw_bira u_bira (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (bira_start),
      .sram_i        (bira_sram),
      .fail_valid_i  (bira_fail_valid),
      .fail_i        (bira_fail),
      .end_i         (bira_end),
      .usable_i      (bira_usable),
      .pwr_ok_i      (pwr_ok_i),
      .fence_i       (fence_i),
      .spare_used_i  (spare_used),
      .sram_o        (bira_lookup_sram),
      .lrc_busy_i    (lrc_busy),
      .result_valid_o(bira_result_valid),
      .result_ready_i(bira_result_ready),
      .result_o      (bira_result),
      .discard_o     (bira_discard),
      .busy_o        (bira_busy)
  );

  // ==========================================================================
  // Local repair cache
  // ==========================================================================

  // The LRC has no fence input because REQ and RSP still pass the NI while the
  // cluster is fenced.
  repair_req_t repair_req;

  hw_lrc #(
      .Srams(Srams)
  ) u_lrc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .x_i            (x_i),
      .y_i            (y_i),
      .cluster_i      (cluster_i),
      .cmd_valid_i    (cmd_valid[UNIT_LRC]),
      .cmd_ready_o    (cmd_ready[UNIT_LRC]),
      .cmd_i          (cmd),
      .msg_valid_o    (msg_valid[UNIT_LRC]),
      .msg_ready_i    (msg_ready[UNIT_LRC]),
      .msg_o          (msg[UNIT_LRC]),
      .reg_req_i      (reg_req),
      .reg_rsp_o      (reg_rsp[UNIT_LRC]),
      .rsp_valid_i    (rx_valid[VNET_RSP]),
      .rsp_ready_o    (rx_ready[VNET_RSP]),
      .rsp_flit_i     (rx_flit[VNET_RSP]),
      .req_valid_o    (tx_valid[VNET_REQ]),
      .req_ready_i    (tx_ready[VNET_REQ]),
      .req_flit_o     (tx_flit[VNET_REQ]),
      .pwr_ok_i       (pwr_ok_i),
      .bira_sram_i    (bira_lookup_sram),
      .spare_used_o   (spare_used),
      .result_valid_i (bira_result_valid),
      .result_ready_o (bira_result_ready),
      .result_i       (bira_result),
      .lrc_busy_o     (lrc_busy),
      .bira_discard_i (bira_discard),
      .bira_busy_i    (bira_busy),
      .repair_req_o   (repair_req),
      .repair_data_i  (repair_data_i),
      .chain_loaded_o (chain_loaded_o),
      .repair_ready_o (repair_ready),
      .mbist_run_i    (mbist_run),
      .report_credit_i(report_credit_i)
  );

  // Unused NI streams
  assign cmd_ready[UNIT_REGS] = 1'b0;
  assign cmd_ready[UNIT_SCAN] = 1'b0;
  assign msg_valid[UNIT_REGS] = 1'b0;
  assign msg[UNIT_REGS]       = '0;
  assign reg_rsp[UNIT_REGS]   = '0;
  assign rx_ready[VNET_CTRL]  = 1'b0;
  assign rx_ready[VNET_REQ]   = 1'b0;
  assign tx_valid[VNET_CTRL]  = 1'b0;
  assign tx_valid[VNET_SCAN]  = 1'b0;
  assign tx_valid[VNET_RSP]   = 1'b0;
  assign tx_flit[VNET_CTRL]   = '0;
  assign tx_flit[VNET_SCAN]   = '0;
  assign tx_flit[VNET_RSP]    = '0;

  // Unread NI outputs
  logic unused_tile;
  assign unused_tile = ^{cmd_valid[UNIT_REGS], cmd_valid[UNIT_SCAN], rx_valid[VNET_CTRL],
                         rx_valid[VNET_REQ], rx_flit[VNET_CTRL], rx_flit[VNET_REQ],
                         tx_ready[VNET_CTRL], tx_ready[VNET_SCAN], tx_ready[VNET_RSP],
                         msg_ready[UNIT_REGS], in_flit_i[PORT_LOCAL], out_credit_i[PORT_LOCAL]};

  // ==========================================================================
  // Cluster pins
  // ==========================================================================

  assign scan_req_o = pwr_ok_i ? scan_req : '0;
  assign sram_req_o = pwr_ok_i ? sram_req : '0;
  assign repair_req_o = pwr_ok_i ? repair_req : '0;

  `HW_ASSERT(TileIdleWhenOff_A,
             !pwr_ok_i |-> scan_req_o == '0 && sram_req_o == '0 && repair_req_o == '0)
  `HW_ASSERT(TileChainLoadedPower_A, chain_loaded_o |-> pwr_ok_i)

  // Runs start on loaded chains
  `HW_ASSERT(TileStartGated_A, bira_start |-> $past(repair_ready || abort || !pwr_ok_i))
  // No chain load during runs
  `HW_ASSERT(TileNoShiftInRun_A, !(sram_req.test_en && (repair_req.shift || repair_req.update)))
  `HW_ASSERT(TileNoLoadInRun_A, mbist_run |-> !(repair_req.shift || repair_req.update))
  `HW_ASSERT(TileRunCoversBus_A, sram_req.test_en || sram_req.req |-> mbist_run)

endmodule
