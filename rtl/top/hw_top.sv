// ============================================================================
// hw_top.sv  Haworth-PSN top level
// ============================================================================

module hw_top
  import hw_pkg::*;
#(
    parameter int unsigned MeshX       = SmallMeshDim,
    parameter int unsigned MeshY       = SmallMeshDim,
    parameter int unsigned Srams       = SmallSrams,
    parameter int unsigned FuseRecords = SmallRecords,
    parameter int unsigned Clusters    = MeshX * MeshY
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          test_mode_i,
    // JTAG port
    input  logic                                          tck_i,
    input  logic                                          trst_ni,
    input  logic                                          tms_i,
    input  logic                                          tdi_i,
    output logic                                          tdo_o,
    output logic                                          tdo_oe_o,
    // APB4 slave
    input  logic                                          psel_i,
    input  logic                                          penable_i,
    input  logic                                          pwrite_i,
    input  logic        [        11:0]                    paddr_i,
    input  logic        [        31:0]                    pwdata_i,
    input  logic        [         3:0]                    pstrb_i,
    input  logic        [         2:0]                    pprot_i,
    output logic        [        31:0]                    prdata_o,
    output logic                                          pready_o,
    output logic                                          pslverr_o,
    // AXI4 master
    output axi_req_t                                      axi_req_o,
    input  axi_rsp_t                                      axi_rsp_i,
    output logic                                          irq_o,
    // Fuse macro
    output fuse_req_t                                     fuse_req_o,
    input  fuse_rsp_t                                     fuse_rsp_i,
    // Cluster pins
    input  logic        [Clusters-1:0]                    pwr_ok_i,
    output scan_req_t   [Clusters-1:0]                    scan_req_o,
    input  scan_rsp_t   [Clusters-1:0]                    scan_rsp_i,
    output sram_req_t   [Clusters-1:0]                    sram_req_o,
    input  logic        [Clusters-1:0][SramDataWidth-1:0] sram_rdata_i,
    output repair_req_t [Clusters-1:0]                    repair_req_o,
    input  logic        [Clusters-1:0]                    repair_data_i
);

  `include "hw_assert.svh"

  // ==========================================================================
  // Resets and power status
  // ==========================================================================

  logic                rst_n;
  logic [Clusters-1:0] pwr_ok;

  hw_rst_sync u_rst_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (rst_n)
  );

  hw_sync #(
      .Width(Clusters)
  ) u_pwr_sync (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .d_i   (pwr_ok_i),
      .q_o   (pwr_ok)
  );

  // ==========================================================================
  // Hub
  // ==========================================================================

  link_la_t ctrl_to_mesh_la;
  link_flit_t ctrl_to_mesh;
  link_credit_t ctrl_from_mesh_credit;
  link_la_t mesh_to_ctrl_la;
  link_flit_t mesh_to_ctrl;
  link_credit_t mesh_to_ctrl_credit;
  link_la_t alloc_to_mesh_la;
  link_flit_t alloc_to_mesh;
  link_credit_t alloc_from_mesh_credit;
  link_la_t mesh_to_alloc_la;
  link_flit_t mesh_to_alloc;
  link_credit_t mesh_to_alloc_credit;

  logic [Clusters-1:0] fence;
  logic [Clusters-1:0] chain_loaded;
  logic [Clusters-1:0] report_credit;

  hw_hub #(
      .MeshX      (MeshX),
      .MeshY      (MeshY),
      .Srams      (Srams),
      .FuseRecords(FuseRecords)
  ) u_hub (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .test_mode_i       (test_mode_i),
      .tck_i             (tck_i),
      .trst_ni           (trst_ni),
      .tms_i             (tms_i),
      .tdi_i             (tdi_i),
      .tdo_o             (tdo_o),
      .tdo_oe_o          (tdo_oe_o),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .paddr_i           (paddr_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pprot_i           (pprot_i),
      .prdata_o          (prdata_o),
      .pready_o          (pready_o),
      .pslverr_o         (pslverr_o),
      .axi_req_o         (axi_req_o),
      .axi_rsp_i         (axi_rsp_i),
      .irq_o             (irq_o),
      .fuse_req_o        (fuse_req_o),
      .fuse_rsp_i        (fuse_rsp_i),
      .ctrl_in_la_i      (mesh_to_ctrl_la),
      .ctrl_in_flit_i    (mesh_to_ctrl),
      .ctrl_in_credit_o  (mesh_to_ctrl_credit),
      .ctrl_out_la_o     (ctrl_to_mesh_la),
      .ctrl_out_flit_o   (ctrl_to_mesh),
      .ctrl_out_credit_i (ctrl_from_mesh_credit),
      .alloc_in_la_i     (mesh_to_alloc_la),
      .alloc_in_flit_i   (mesh_to_alloc),
      .alloc_in_credit_o (mesh_to_alloc_credit),
      .alloc_out_la_o    (alloc_to_mesh_la),
      .alloc_out_flit_o  (alloc_to_mesh),
      .alloc_out_credit_i(alloc_from_mesh_credit),
      .pwr_ok_i          (pwr_ok),
      .chain_loaded_i    (chain_loaded),
      .fence_o           (fence),
      .report_credit_o   (report_credit)
  );

  // ==========================================================================
  // Mesh of tiles
  // ==========================================================================

  link_credit_t [Clusters-1:0][NumPorts-1:0] tile_in_credit;
  link_la_t     [Clusters-1:0][NumPorts-1:0] tile_out_la;
  link_flit_t   [Clusters-1:0][NumPorts-1:0] tile_out_flit;

  for (genvar y = 0; y < MeshY; y++) begin : gen_row
    for (genvar x = 0; x < MeshX; x++) begin : gen_col
      localparam int unsigned Index = y * MeshX + x;
      // Neighbours, clamped at edge
      localparam int unsigned North = (y + 1 < MeshY) ? Index + MeshX : Index;
      localparam int unsigned South = (y > 0) ? Index - MeshX : Index;
      localparam int unsigned East = (x + 1 < MeshX) ? Index + 1 : Index;
      localparam int unsigned West = (x > 0) ? Index - 1 : Index;

      link_la_t     [NumPorts-1:0] in_la;
      link_flit_t   [NumPorts-1:0] in_flit;
      link_credit_t [NumPorts-1:0] out_credit;

      // Idle links at edge
      always_comb begin
        in_la      = '0;
        in_flit    = '0;
        out_credit = '0;

        if (y + 1 < MeshY) begin
          in_la[PORT_NORTH]      = tile_out_la[North][PORT_SOUTH];
          in_flit[PORT_NORTH]    = tile_out_flit[North][PORT_SOUTH];
          out_credit[PORT_NORTH] = tile_in_credit[North][PORT_SOUTH];
        end
        if (x + 1 < MeshX) begin
          in_la[PORT_EAST]      = tile_out_la[East][PORT_WEST];
          in_flit[PORT_EAST]    = tile_out_flit[East][PORT_WEST];
          out_credit[PORT_EAST] = tile_in_credit[East][PORT_WEST];
        end
        if (y > 0) begin
          in_la[PORT_SOUTH]      = tile_out_la[South][PORT_NORTH];
          in_flit[PORT_SOUTH]    = tile_out_flit[South][PORT_NORTH];
          out_credit[PORT_SOUTH] = tile_in_credit[South][PORT_NORTH];
        end
        if (x > 0) begin
          in_la[PORT_WEST]      = tile_out_la[West][PORT_EAST];
          in_flit[PORT_WEST]    = tile_out_flit[West][PORT_EAST];
          out_credit[PORT_WEST] = tile_in_credit[West][PORT_EAST];
        end

        // Hub endpoints at corner
        if (x == 0 && y == 0) begin
          in_la[PORT_WEST]       = ctrl_to_mesh_la;
          in_flit[PORT_WEST]     = ctrl_to_mesh;
          out_credit[PORT_WEST]  = mesh_to_ctrl_credit;
          in_la[PORT_SOUTH]      = alloc_to_mesh_la;
          in_flit[PORT_SOUTH]    = alloc_to_mesh;
          out_credit[PORT_SOUTH] = mesh_to_alloc_credit;
        end
      end

      hw_tile #(
          .Srams(Srams)
      ) u_tile (
          .clk_i          (clk_i),
          .rst_ni         (rst_n),
          .x_i            (CoordWidth'(x)),
          .y_i            (CoordWidth'(y)),
          .cluster_i      (ClusterWidth'(Index)),
          .in_la_i        (in_la),
          .in_flit_i      (in_flit),
          .in_credit_o    (tile_in_credit[Index]),
          .out_la_o       (tile_out_la[Index]),
          .out_flit_o     (tile_out_flit[Index]),
          .out_credit_i   (out_credit),
          .fence_i        (fence[Index]),
          .report_credit_i(report_credit[Index]),
          .pwr_ok_i       (pwr_ok[Index]),
          .scan_req_o     (scan_req_o[Index]),
          .scan_rsp_i     (scan_rsp_i[Index]),
          .sram_req_o     (sram_req_o[Index]),
          .sram_rdata_i   (sram_rdata_i[Index]),
          .repair_req_o   (repair_req_o[Index]),
          .repair_data_i  (repair_data_i[Index]),
          .chain_loaded_o (chain_loaded[Index])
      );
    end
  end

  assign mesh_to_ctrl_la        = tile_out_la[0][PORT_WEST];
  assign mesh_to_ctrl           = tile_out_flit[0][PORT_WEST];
  assign ctrl_from_mesh_credit  = tile_in_credit[0][PORT_WEST];
  assign mesh_to_alloc_la       = tile_out_la[0][PORT_SOUTH];
  assign mesh_to_alloc          = tile_out_flit[0][PORT_SOUTH];
  assign alloc_from_mesh_credit = tile_in_credit[0][PORT_SOUTH];

  `HW_ASSERT(TopBuildSize_A, Clusters <= MaxClusters)

endmodule
