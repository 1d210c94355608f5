// ============================================================================
// hw_top_harness.sv  Top level with its hosts, memory and cluster models
// ============================================================================

`timescale 1ns / 1ps

module hw_top_harness
  import hw_pkg::*;
  import hw_ref_pkg::*;
  import hw_harness_pkg::*;
#(
    parameter int unsigned MeshX       = SmallMeshDim,
    parameter int unsigned MeshY       = SmallMeshDim,
    parameter int unsigned Srams       = SmallSrams,
    parameter int unsigned FuseRecords = SmallRecords,
    parameter int unsigned MaxDefects  = 16,
    parameter int unsigned Clusters    = MeshX * MeshY
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              test_mode_i,
    input  longint unsigned                                   cycle_i,
    input  logic            [Clusters-1:0]                    power_on_i,
    // The fuse macro reads blank and programs nothing, so the caches boot
    // empty and every repair request is refused. Set before the first clock.
    input  logic                                              fuse_idle_i,
    // Pins of the top level
    output logic                                              tdo_o,
    output logic                                              tdo_oe_o,
    output logic            [        31:0]                    prdata_o,
    output logic                                              pready_o,
    output logic                                              pslverr_o,
    output axi_req_t                                          axi_req_o,
    output axi_rsp_t                                          axi_rsp_o,
    output logic                                              irq_o,
    output fuse_req_t                                         fuse_req_o,
    output fuse_rsp_t                                         fuse_rsp_o,
    output logic            [Clusters-1:0]                    pwr_ok_o,
    output scan_req_t       [Clusters-1:0]                    scan_req_o,
    output scan_rsp_t       [Clusters-1:0]                    scan_rsp_o,
    output sram_req_t       [Clusters-1:0]                    sram_req_o,
    output logic            [Clusters-1:0][SramDataWidth-1:0] sram_rdata_o,
    output repair_req_t     [Clusters-1:0]                    repair_req_o,
    output logic            [Clusters-1:0]                    repair_data_o,
    // Links of the hub endpoints and every router output, and the tile
    // sideband, as sampled at the last falling edge
    output link_flit_t                                        ctrl_flit_o,
    output link_credit_t                                      ctrl_credit_o,
    output link_flit_t                                        ctrl_in_flit_o,
    output link_flit_t                                        alloc_in_flit_o,
    output link_flit_t                                        alloc_out_flit_o,
    output link_flit_t      [Clusters-1:0][     NumPorts-1:0] tile_out_flit_o,
    output logic            [Clusters-1:0]                    fence_o,
    output logic            [Clusters-1:0]                    chain_loaded_o
);

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic        tck;
  logic        trst_n;
  logic        tms;
  logic        tdi;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;

  hw_top #(
      .MeshX      (MeshX),
      .MeshY      (MeshY),
      .Srams      (Srams),
      .FuseRecords(FuseRecords)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .test_mode_i  (test_mode_i),
      .tck_i        (tck),
      .trst_ni      (trst_n),
      .tms_i        (tms),
      .tdi_i        (tdi),
      .tdo_o        (tdo_o),
      .tdo_oe_o     (tdo_oe_o),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .paddr_i      (paddr),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .pprot_i      (pprot),
      .prdata_o     (prdata_o),
      .pready_o     (pready_o),
      .pslverr_o    (pslverr_o),
      .axi_req_o    (axi_req_o),
      .axi_rsp_i    (axi_rsp_o),
      .irq_o        (irq_o),
      .fuse_req_o   (fuse_req_o),
      .fuse_rsp_i   (fuse_rsp_o),
      .pwr_ok_i     (pwr_ok_o),
      .scan_req_o   (scan_req_o),
      .scan_rsp_i   (scan_rsp_o),
      .sram_req_o   (sram_req_o),
      .sram_rdata_i (sram_rdata_o),
      .repair_req_o (repair_req_o),
      .repair_data_i(repair_data_o)
  );

  // ==========================================================================
  // Hosts
  // ==========================================================================

  hw_jtag_host u_jtag (
      .tck_o   (tck),
      .trst_no (trst_n),
      .tms_o   (tms),
      .tdi_o   (tdi),
      .tdo_i   (tdo_o),
      .tdo_oe_i(tdo_oe_o)
  );

  hw_apb_host u_apb (
      .clk_i    (clk_i),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .prdata_i (prdata_o),
      .pready_i (pready_o),
      .pslverr_i(pslverr_o)
  );

  // ==========================================================================
  // Pattern memory and fuse macro
  // ==========================================================================

  // The models are clocked from the third edge inside the power-up reset.
  // From random start values a reset net that starts low gives no falling
  // edge in simulation, so outputs may keep those values until the first edge.
  logic model_clk;
  logic model_clk_en;

  initial begin
    model_clk_en = 1'b0;
    repeat (2) @(posedge clk_i);
    @(negedge clk_i);
    model_clk_en = 1'b1;
  end

  assign model_clk = clk_i & model_clk_en;

  // Reset with the fabric, as AXI's ARESETn
  hw_axi_mem #(
      .ReadLatency (100),
      .WriteLatency(20),
      .Seed        (7)
  ) u_mem (
      .clk_i    (model_clk),
      .rst_ni   (rst_ni),
      .axi_req_i(axi_req_o),
      .axi_rsp_o(axi_rsp_o)
  );

  // Kept across fabric resets. Blank fuses boot every cache empty.
  fuse_req_t fuse_model_req;
  fuse_rsp_t fuse_model_rsp;

  assign fuse_model_req = fuse_idle_i ? '0 : fuse_req_o;
  assign fuse_rsp_o     = fuse_idle_i ? '0 : fuse_model_rsp;

  // Clocked like the other models, because from a random start the strobe
  // keeps its start value until the design's first clock edge in reset
  hw_fuse_model #(
      .Records(FuseRecords)
  ) u_fuse (
      .clk_i      (model_clk),
      .host_rst_ni(rst_ni),
      .fuse_req_i (fuse_model_req),
      .fuse_rsp_o (fuse_model_rsp)
  );

  // ==========================================================================
  // Clusters and their power switches
  // ==========================================================================

  // Settings for each cluster model, applied at the next falling edge
  cluster_op_t     cluster_ops     [Clusters] [             $];

  // Model state, copied at each falling edge
  int unsigned     bus_errors      [Clusters];
  int unsigned     chain_errors    [Clusters];
  string           chain_error_text[Clusters];
  int unsigned     chain_loads     [Clusters];
  int unsigned     chain_last_ones [Clusters];
  int unsigned     scan_captures   [Clusters];
  int unsigned     scan_shifts     [Clusters];

  // Wrapper repair registers, live and as copied by CL_OP_SNAPSHOT
  repair_word_t    repair_words    [Clusters] [         Srams];
  repair_word_t    active_words    [Clusters] [         Srams];

  // Scan chain cells copied by CL_OP_SNAPSHOT, and the cycle at whose
  // falling edge the chains of a cluster last changed their hold
  scan_column_t    chain_cells     [Clusters] [MaxChainLength];
  longint unsigned hold_cycle      [Clusters];

  for (genvar c = 0; c < Clusters; c++) begin : g_cluster
    hw_power_switch u_switch (
        .on_i    (power_on_i[c]),
        .pwr_ok_o(pwr_ok_o[c])
    );

    hw_cluster_model #(
        .Srams     (Srams),
        .MaxDefects(MaxDefects)
    ) u_model (
        .clk_i          (model_clk),
        .pwr_i          (pwr_ok_o[c]),
        .scan_req_i     (scan_req_o[c]),
        .scan_rsp_o     (scan_rsp_o[c]),
        .sram_req_i     (sram_req_o[c]),
        .sram_rdata_o   (sram_rdata_o[c]),
        .repair_req_i   (repair_req_o[c]),
        .repair_data_o  (repair_data_o[c]),
        .repair_active_o(repair_words[c])
    );

    initial begin
      hold_cycle[c]       = 0;
      chain_error_text[c] = "";
    end

    // A fabric reset ends a chain load without power loss
    always @(negedge rst_ni) u_model.forget_partial();

    always @(negedge clk_i) begin
      cluster_op_t op;
      while (cluster_ops[c].size() != 0) begin
        op = cluster_ops[c].pop_front();
        case (op.kind)
          CL_OP_LATENCY:        u_model.set_latency(op.first);
          CL_OP_GEOMETRY:       u_model.set_geometry(op.first, op.second, op.third);
          CL_OP_DEFECT:         u_model.add_defect(op.first, op.defect);
          CL_OP_CLEAR_DEFECTS:  u_model.clear_defects();
          CL_OP_SCAN_LENGTH: begin
            u_model.u_chains.set_length(op.first);
            u_model.u_chains.clear_faults();
          end
          CL_OP_SCAN_READY:     u_model.u_chains.set_ready(op.first);
          CL_OP_SCAN_HOLD: begin
            u_model.u_chains.hold_ready_low(op.first != 0);
            hold_cycle[c] = cycle_i;
          end
          CL_OP_SCAN_FAULT:     u_model.u_chains.add_fault(op.first, op.second, op.third);
          CL_OP_SCAN_CLEAR:     u_model.u_chains.clear_faults();
          CL_OP_FORGET_PARTIAL: u_model.forget_partial();
          CL_OP_SCAN_PATTERN:   u_model.u_chains.set_ready_pattern(op.first, op.second);
          default: begin
            for (int s = 0; s < int'(Srams); s++) active_words[c][s] = repair_words[c][s];
            for (int i = 0; i < int'(op.first); i++) chain_cells[c][i] = u_model.u_chains.peek(i);
          end
        endcase
      end
      bus_errors[c]      = u_model.bus_errors;
      chain_loads[c]     = u_model.loads;
      chain_last_ones[c] = u_model.last_ones;
      scan_captures[c]   = u_model.u_chains.captures;
      scan_shifts[c]     = u_model.u_chains.shifts;
      if (chain_errors[c] != u_model.chain_errors) begin
        chain_errors[c]     = u_model.chain_errors;
        chain_error_text[c] = u_model.first_chain_error;
      end
    end
  end

  // Bus and chain faults of every cluster model, empty when there are none
  function automatic string model_errors();
    string text;
    text = "";
    for (int c = 0; c < int'(Clusters); c++) begin
      if (bus_errors[c] != 0)
        text = {text, $sformatf(" cluster %0d: %0d SRAM bus errors.", c, bus_errors[c])};
      if (chain_errors[c] != 0) begin
        text = {
          text,
          $sformatf(
              " cluster %0d: %0d repair chain errors, first: %s.",
              c,
              chain_errors[c],
              chain_error_text[c]
          )
        };
      end
    end
    return text;
  endfunction

  // ==========================================================================
  // Links and tile sideband from the probes
  // ==========================================================================

  // The controller enters router (0,0) from the west and the allocator from
  // the south
  assign ctrl_flit_o      = rtr_in_flit[0][0][PORT_WEST];
  assign ctrl_credit_o    = rtr_in_credit[0][0][PORT_WEST];
  assign ctrl_in_flit_o   = rtr_out_flit[0][0][PORT_WEST];
  assign alloc_in_flit_o  = rtr_out_flit[0][0][PORT_SOUTH];
  assign alloc_out_flit_o = rtr_in_flit[0][0][PORT_SOUTH];

  for (genvar c = 0; c < Clusters; c++) begin : g_link
    for (genvar p = 0; p < NumPorts; p++) begin : g_port
      assign tile_out_flit_o[c][p] = rtr_out_flit[c/MeshX][c%MeshX][p];
    end
    assign fence_o[c]        = tile_fence[c];
    assign chain_loaded_o[c] = tile_loaded[c];
  end

endmodule
