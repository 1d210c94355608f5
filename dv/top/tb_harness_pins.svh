// ============================================================================
// tb_harness_pins.svh  Harness instance and the pins it shows
// ============================================================================

logic                                     tdo;
logic                                     tdo_oe;
logic        [            31:0]           prdata;
logic                                     pready;
logic                                     pslverr;
axi_req_t                                 axi_req;
axi_rsp_t                                 axi_rsp;
logic                                     irq;
fuse_req_t                                fuse_req;
fuse_rsp_t                                fuse_rsp;
logic        [    Clusters-1:0]           pwr_ok;
scan_req_t   [    Clusters-1:0]           scan_req;
scan_rsp_t   [    Clusters-1:0]           scan_rsp;
sram_req_t   [    Clusters-1:0]           sram_req;
logic        [    Clusters-1:0][    31:0] sram_rdata;
repair_req_t [    Clusters-1:0]           repair_req;
logic        [    Clusters-1:0]           repair_data;
link_flit_t                               ctrl_flit;
link_credit_t                             ctrl_credit;
link_flit_t                               ctrl_in_flit;
link_flit_t                               alloc_in_flit;
link_flit_t                               alloc_out_flit;
link_flit_t  [    Clusters-1:0][NumPorts-1:0] tile_out_flit;
logic        [    Clusters-1:0]           fence;
logic        [    Clusters-1:0]           chain_loaded;
logic        [    Clusters-1:0]           power_on;

initial power_on = '1;

hw_top_harness #(
    .MeshX      (MeshX),
    .MeshY      (MeshY),
    .Srams      (Srams),
    .FuseRecords(FuseRecords)
) u_harness (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .test_mode_i     (test_mode),
    .cycle_i         (cycle),
    .power_on_i      (power_on),
    .fuse_idle_i     (fuse_idle),
    .tdo_o           (tdo),
    .tdo_oe_o        (tdo_oe),
    .prdata_o        (prdata),
    .pready_o        (pready),
    .pslverr_o       (pslverr),
    .axi_req_o       (axi_req),
    .axi_rsp_o       (axi_rsp),
    .irq_o           (irq),
    .fuse_req_o      (fuse_req),
    .fuse_rsp_o      (fuse_rsp),
    .pwr_ok_o        (pwr_ok),
    .scan_req_o      (scan_req),
    .scan_rsp_o      (scan_rsp),
    .sram_req_o      (sram_req),
    .sram_rdata_o    (sram_rdata),
    .repair_req_o    (repair_req),
    .repair_data_o   (repair_data),
    .ctrl_flit_o     (ctrl_flit),
    .ctrl_credit_o   (ctrl_credit),
    .ctrl_in_flit_o  (ctrl_in_flit),
    .alloc_in_flit_o (alloc_in_flit),
    .alloc_out_flit_o(alloc_out_flit),
    .tile_out_flit_o (tile_out_flit),
    .fence_o         (fence),
    .chain_loaded_o  (chain_loaded)
);
