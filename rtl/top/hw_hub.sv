// ============================================================================
// hw_hub.sv  Hub: host access, scheduler, DMA, allocator, endpoints
// ============================================================================

module hw_hub
  import hw_pkg::*;
  import hw_reg_pkg::*;
#(
    parameter int unsigned MeshX       = 2,
    parameter int unsigned MeshY       = 2,
    parameter int unsigned Srams       = 16,
    parameter int unsigned FuseRecords = 32,
    parameter int unsigned Clusters    = MeshX * MeshY
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        test_mode_i,
    // JTAG port
    input  logic                        tck_i,
    input  logic                        trst_ni,
    input  logic                        tms_i,
    input  logic                        tdi_i,
    output logic                        tdo_o,
    output logic                        tdo_oe_o,
    // APB4 slave
    input  logic                        psel_i,
    input  logic                        penable_i,
    input  logic                        pwrite_i,
    input  logic         [        11:0] paddr_i,
    input  logic         [        31:0] pwdata_i,
    input  logic         [         3:0] pstrb_i,
    input  logic         [         2:0] pprot_i,
    output logic         [        31:0] prdata_o,
    output logic                        pready_o,
    output logic                        pslverr_o,
    // AXI4 master
    output axi_req_t                    axi_req_o,
    input  axi_rsp_t                    axi_rsp_i,
    output logic                        irq_o,
    // Fuse macro
    output fuse_req_t                   fuse_req_o,
    input  fuse_rsp_t                   fuse_rsp_i,
    // Controller endpoint, west port
    input  link_la_t                    ctrl_in_la_i,
    input  link_flit_t                  ctrl_in_flit_i,
    output link_credit_t                ctrl_in_credit_o,
    output link_la_t                    ctrl_out_la_o,
    output link_flit_t                  ctrl_out_flit_o,
    input  link_credit_t                ctrl_out_credit_i,
    // Allocator endpoint, south port
    input  link_la_t                    alloc_in_la_i,
    input  link_flit_t                  alloc_in_flit_i,
    output link_credit_t                alloc_in_credit_o,
    output link_la_t                    alloc_out_la_o,
    output link_flit_t                  alloc_out_flit_o,
    input  link_credit_t                alloc_out_credit_i,
    // Cluster status and fences
    input  logic         [Clusters-1:0] pwr_ok_i,
    input  logic         [Clusters-1:0] chain_loaded_i,
    output logic         [Clusters-1:0] fence_o,
    output logic         [Clusters-1:0] report_credit_o
);

  `include "hw_assert.svh"

  // ==========================================================================
  // Host access
  // ==========================================================================

  reg_req_t [        3:0] unit_req;
  reg_rsp_t [        3:0] unit_rsp;
  host_e                  lock_owner;
  logic     [NumIrqs-1:0] irq_event;
  logic     [NumIrqs-1:0] sched_irq_event;
  logic     [NumIrqs-1:0] alloc_irq_event;
  logic     [NumIrqs-1:0] pdma_irq_event;

  // Interrupt events
  assign irq_event = sched_irq_event | alloc_irq_event | pdma_irq_event;

  hw_access #(
      .MeshX      (MeshX),
      .MeshY      (MeshY),
      .Srams      (Srams),
      .FuseRecords(FuseRecords)
  ) u_access (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .test_mode_i (test_mode_i),
      .tck_i       (tck_i),
      .trst_ni     (trst_ni),
      .tms_i       (tms_i),
      .tdi_i       (tdi_i),
      .tdo_o       (tdo_o),
      .tdo_oe_o    (tdo_oe_o),
      .psel_i      (psel_i),
      .penable_i   (penable_i),
      .pwrite_i    (pwrite_i),
      .paddr_i     (paddr_i),
      .pwdata_i    (pwdata_i),
      .pstrb_i     (pstrb_i),
      .pprot_i     (pprot_i),
      .prdata_o    (prdata_o),
      .pready_o    (pready_o),
      .pslverr_o   (pslverr_o),
      .unit_req_o  (unit_req),
      .unit_rsp_i  (unit_rsp),
      .lock_owner_o(lock_owner),
      .irq_event_i (irq_event),
      .irq_o       (irq_o)
  );

  // ==========================================================================
  // Controller endpoint
  // ==========================================================================

  logic      [NumVnets-1:0] ctrl_rx_valid;
  logic      [NumVnets-1:0] ctrl_rx_ready;
  pkt_flit_t [NumVnets-1:0] ctrl_rx_flit;
  logic      [NumVnets-1:0] ctrl_tx_valid;
  logic      [NumVnets-1:0] ctrl_tx_ready;
  pkt_flit_t [NumVnets-1:0] ctrl_tx_flit;
  logic                     ctrl_abort;
  logic      [NumUnits-1:0] ctrl_cmd_valid;
  cmd_t                     ctrl_cmd;
  logic      [NumUnits-1:0] ctrl_msg_ready;
  reg_req_t                 ctrl_reg_req;

  hw_ni #(
      .HubMode(1'b1),
      .EpPort (EP_CTRL)
  ) u_ctrl_ni (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .x_i           ('0),
      .y_i           ('0),
      .cluster_i     ('0),
      .link_la_i     (ctrl_in_la_i),
      .link_in_i     (ctrl_in_flit_i),
      .link_credit_o (ctrl_in_credit_o),
      .link_la_o     (ctrl_out_la_o),
      .link_out_o    (ctrl_out_flit_o),
      .link_credit_i (ctrl_out_credit_i),
      .rx_valid_o    (ctrl_rx_valid),
      .rx_ready_i    (ctrl_rx_ready),
      .rx_flit_o     (ctrl_rx_flit),
      .tx_valid_i    (ctrl_tx_valid),
      .tx_ready_o    (ctrl_tx_ready),
      .tx_flit_i     (ctrl_tx_flit),
      .cmd_valid_o   (ctrl_cmd_valid),
      .cmd_ready_i   ('0),
      .cmd_o         (ctrl_cmd),
      .msg_valid_i   ('0),
      .msg_ready_o   (ctrl_msg_ready),
      .msg_i         ('0),
      .scan_release_i(1'b0),
      .reg_req_o     (ctrl_reg_req),
      .reg_rsp_i     ('0),
      .fence_i       (1'b0),
      .pwr_ok_i      (1'b1),
      .abort_o       (ctrl_abort)
  );

  // ==========================================================================
  // Scheduler
  // ==========================================================================

  // Scheduler to DMA
  logic       [    Clusters-1:0]                   job_valid_vec;
  logic       [    Clusters-1:0][JobCostWidth-1:0] job_cost;
  logic       [    Clusters-1:0]                   job_admit;
  logic       [    Clusters-1:0]                   job_stop;
  logic       [    Clusters-1:0]                   pkt_valid;
  pdma_pkt_t  [    Clusters-1:0]                   pkt_info;
  logic                                            take_valid;
  logic       [ClusterWidth-1:0]                   take_cluster;
  logic                                            dma_flit_valid;
  logic                                            dma_flit_ready;
  pkt_flit_t                                       dma_flit;
  logic                                            event_valid;
  logic                                            event_ready;
  job_event_t                                      job_event;
  logic       [    Clusters-1:0][ WeightWidth-1:0] cl_weight;

  hw_sched #(
      .MeshX(MeshX),
      .MeshY(MeshY)
  ) u_sched (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reg_req_i      (unit_req[HUB_UNIT_SCHED]),
      .reg_rsp_o      (unit_rsp[HUB_UNIT_SCHED]),
      .lock_owner_i   (lock_owner),
      .tx_valid_o     (ctrl_tx_valid),
      .tx_ready_i     (ctrl_tx_ready),
      .tx_flit_o      (ctrl_tx_flit),
      .rx_valid_i     (ctrl_rx_valid),
      .rx_ready_o     (ctrl_rx_ready),
      .rx_flit_i      (ctrl_rx_flit),
      .pwr_ok_i       (pwr_ok_i),
      .chain_loaded_i (chain_loaded_i),
      .fence_o        (fence_o),
      .report_credit_o(report_credit_o),
      .job_valid_i    (job_valid_vec),
      .job_cost_i     (job_cost),
      .job_admit_o    (job_admit),
      .job_stop_i     (job_stop),
      .pkt_valid_i    (pkt_valid),
      .pkt_info_i     (pkt_info),
      .take_valid_o   (take_valid),
      .take_cluster_o (take_cluster),
      .dma_valid_i    (dma_flit_valid),
      .dma_ready_o    (dma_flit_ready),
      .dma_flit_i     (dma_flit),
      .event_valid_o  (event_valid),
      .event_ready_i  (event_ready),
      .event_o        (job_event),
      .irq_event_o    (sched_irq_event),
      .cl_weight_o    (cl_weight)
  );

  // ==========================================================================
  // Allocator endpoint and allocator
  // ==========================================================================

  logic      [NumVnets-1:0] alloc_rx_valid;
  logic      [NumVnets-1:0] alloc_rx_ready;
  pkt_flit_t [NumVnets-1:0] alloc_rx_flit;
  logic      [NumVnets-1:0] alloc_tx_valid;
  logic      [NumVnets-1:0] alloc_tx_ready;
  pkt_flit_t [NumVnets-1:0] alloc_tx_flit;
  logic                     alloc_abort;
  logic      [NumUnits-1:0] alloc_cmd_valid;
  cmd_t                     alloc_cmd;
  logic      [NumUnits-1:0] alloc_msg_ready;
  reg_req_t                 alloc_reg_req;
  logic                     alloc_req_ready;
  logic                     alloc_rsp_valid;
  pkt_flit_t                alloc_rsp_flit;

  hw_ni #(
      .HubMode(1'b1),
      .EpPort (EP_ALLOC)
  ) u_alloc_ni (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .x_i           ('0),
      .y_i           ('0),
      .cluster_i     ('0),
      .link_la_i     (alloc_in_la_i),
      .link_in_i     (alloc_in_flit_i),
      .link_credit_o (alloc_in_credit_o),
      .link_la_o     (alloc_out_la_o),
      .link_out_o    (alloc_out_flit_o),
      .link_credit_i (alloc_out_credit_i),
      .rx_valid_o    (alloc_rx_valid),
      .rx_ready_i    (alloc_rx_ready),
      .rx_flit_o     (alloc_rx_flit),
      .tx_valid_i    (alloc_tx_valid),
      .tx_ready_o    (alloc_tx_ready),
      .tx_flit_i     (alloc_tx_flit),
      .cmd_valid_o   (alloc_cmd_valid),
      .cmd_ready_i   ('0),
      .cmd_o         (alloc_cmd),
      .msg_valid_i   ('0),
      .msg_ready_o   (alloc_msg_ready),
      .msg_i         ('0),
      .scan_release_i(1'b0),
      .reg_req_o     (alloc_reg_req),
      .reg_rsp_i     ('0),
      .fence_i       (1'b0),
      .pwr_ok_i      (1'b1),
      .abort_o       (alloc_abort)
  );

  // Only REQ reaches the allocator. Flits of any other virtual network are sunk.
  always_comb begin
    alloc_rx_ready           = '1;
    alloc_rx_ready[VNET_REQ] = alloc_req_ready;
    alloc_tx_valid           = '0;
    alloc_tx_valid[VNET_RSP] = alloc_rsp_valid;
    alloc_tx_flit            = '0;
    alloc_tx_flit[VNET_RSP]  = alloc_rsp_flit;
  end

  hw_alloc #(
      .MeshX      (MeshX),
      .MeshY      (MeshY),
      .Srams      (Srams),
      .FuseRecords(FuseRecords)
  ) u_alloc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .reg_req_i   (unit_req[HUB_UNIT_ALLOC]),
      .reg_rsp_o   (unit_rsp[HUB_UNIT_ALLOC]),
      .lock_owner_i(lock_owner),
      .req_valid_i (alloc_rx_valid[VNET_REQ]),
      .req_ready_o (alloc_req_ready),
      .req_flit_i  (alloc_rx_flit[VNET_REQ]),
      .rsp_valid_o (alloc_rsp_valid),
      .rsp_ready_i (alloc_tx_ready[VNET_RSP]),
      .rsp_flit_o  (alloc_rsp_flit),
      .fuse_req_o  (fuse_req_o),
      .fuse_rsp_i  (fuse_rsp_i),
      .irq_event_o (alloc_irq_event)
  );

  // ==========================================================================
  // Pattern DMA
  // ==========================================================================

  hw_pdma #(
      .MeshX(MeshX),
      .MeshY(MeshY)
  ) u_pdma (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .reg_req_i     (unit_req[HUB_UNIT_PDMA]),
      .reg_rsp_o     (unit_rsp[HUB_UNIT_PDMA]),
      .lock_owner_i  (lock_owner),
      .axi_req_o     (axi_req_o),
      .axi_rsp_i     (axi_rsp_i),
      .job_valid_o   (job_valid_vec),
      .job_cost_o    (job_cost),
      .job_admit_i   (job_admit),
      .job_stop_o    (job_stop),
      .pkt_valid_o   (pkt_valid),
      .pkt_info_o    (pkt_info),
      .take_valid_i  (take_valid),
      .take_cluster_i(take_cluster),
      .flit_valid_o  (dma_flit_valid),
      .flit_ready_i  (dma_flit_ready),
      .flit_o        (dma_flit),
      .event_valid_i (event_valid),
      .event_ready_o (event_ready),
      .event_i       (job_event),
      .irq_event_o   (pdma_irq_event),
      .cl_weight_i   (cl_weight)
  );

  // ==========================================================================
  // Unused
  // ==========================================================================

  assign unit_rsp[HUB_UNIT_ACCESS] = '0;

  // Unused cluster-mode ports
  logic unused_hub;
  assign unused_hub = ^{unit_req[HUB_UNIT_ACCESS], ctrl_abort,
                        alloc_rx_valid, alloc_rx_flit, alloc_tx_ready, alloc_abort,
                        ctrl_cmd_valid, ctrl_cmd, ctrl_msg_ready, ctrl_reg_req, alloc_cmd_valid,
                        alloc_cmd, alloc_msg_ready, alloc_reg_req};

endmodule
