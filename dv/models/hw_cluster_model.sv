// ============================================================================
// hw_cluster_model.sv  Cluster SRAMs, repair chain, scan chains and power
// ============================================================================

module hw_cluster_model
  import hw_pkg::*;
  import hw_ref_pkg::*;
#(
    parameter int unsigned Srams      = SmallSrams,
    parameter int unsigned MaxDefects = 16
) (
    input  logic                     clk_i,
    input  logic                     pwr_i,
    input  scan_req_t                scan_req_i,
    output scan_rsp_t                scan_rsp_o,
    input  sram_req_t                sram_req_i,
    output logic [SramDataWidth-1:0] sram_rdata_o,
    input  repair_req_t              repair_req_i,
    output logic                     repair_data_o
);

  // Geometry and defects of each SRAM, set by the testbench
  logic [3:0]   row_bits[Srams];
  logic [1:0]   col_bits[Srams];
  logic [2:0]   latency;
  sram_defect_t defects[Srams][MaxDefects];
  int unsigned  defect_count[Srams];
  int unsigned  defect_epoch[Srams];

  logic [SramDataWidth-1:0] rdata[Srams];
  logic                     rvalid[Srams];
  logic                     chain[Srams+1];
  repair_word_t             repair_active[Srams];

  int unsigned bus_errors;

  // ==========================================================================
  // Testbench controls
  // ==========================================================================

  task automatic set_latency(int unsigned cycles);
    latency = 3'(cycles);
  endtask

  task automatic set_geometry(int unsigned sram, int unsigned rows_log2, int unsigned cols_log2);
    row_bits[sram] = 4'(rows_log2);
    col_bits[sram] = 2'(cols_log2);
  endtask

  task automatic clear_defects();
    foreach (defects[s, i]) defects[s][i] = '0;
    foreach (defect_count[s]) defect_count[s] = 0;
    foreach (defect_epoch[s]) defect_epoch[s]++;
  endtask

  task automatic add_defect(int unsigned sram, sram_defect_t defect);
    if (defect_count[sram] >= MaxDefects) begin
      $error("cluster model: more than %0d defects in sram %0d", MaxDefects, sram);
      return;
    end
    defects[sram][defect_count[sram]] = defect;
    defect_count[sram]++;
    defect_epoch[sram]++;
  endtask

  function automatic repair_word_t active_repair(int unsigned sram);
    return repair_active[sram];
  endfunction

  initial begin
    latency = 3'd1;
    foreach (defect_epoch[s]) defect_epoch[s] = 0;
    foreach (row_bits[s]) row_bits[s] = 4'd10;
    foreach (col_bits[s]) col_bits[s] = 2'd3;
    clear_defects();
    bus_errors = 0;
  end

  // ==========================================================================
  // SRAMs on the shared test bus and the repair chain
  // ==========================================================================

  assign chain[0] = pwr_i && repair_req_i.data;

  for (genvar s = 0; s < Srams; s++) begin : g_sram
    hw_sram_model #(
        .Index     (s),
        .MaxDefects(MaxDefects)
    ) u_sram (
        .clk_i          (clk_i),
        .pwr_i          (pwr_i),
        .row_bits_i     (row_bits[s]),
        .col_bits_i     (col_bits[s]),
        .latency_i      (latency),
        .defects_i      (defects[s]),
        .defect_epoch_i (defect_epoch[s]),
        .sram_req_i     (sram_req_i),
        .rdata_o        (rdata[s]),
        .rvalid_o       (rvalid[s]),
        .repair_shift_i (repair_req_i.shift),
        .repair_data_i  (chain[s]),
        .repair_update_i(repair_req_i.update),
        .repair_data_o  (chain[s+1]),
        .repair_active_o(repair_active[s])
    );
  end

  assign repair_data_o = pwr_i && chain[Srams];

  // Read data of the SRAM that was selected a latency ago. Other cycles show
  // the random filler of SRAM 0, so a sample at the wrong edge miscompares.
  always_comb begin
    sram_rdata_o = pwr_i ? rdata[0] : '0;
    for (int s = 0; s < Srams; s++) begin
      if (rvalid[s]) sram_rdata_o = rdata[s];
    end
  end

  always @(posedge clk_i) begin
    if (pwr_i && sram_req_i.req && !sram_req_i.test_en) begin
      $error("cluster model: SRAM request without test_en");
      bus_errors++;
    end
    if (pwr_i && sram_req_i.req && 32'(sram_req_i.sram) >= Srams) begin
      $error("cluster model: SRAM %0d does not exist", sram_req_i.sram);
      bus_errors++;
    end
  end

  // ==========================================================================
  // Scan chains
  // ==========================================================================

  hw_scan_chain_model u_chains (
      .clk_i     (clk_i),
      .pwr_i     (pwr_i),
      .scan_req_i(scan_req_i),
      .scan_rsp_o(scan_rsp_o)
  );

endmodule
