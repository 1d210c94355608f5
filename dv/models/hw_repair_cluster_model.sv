// ============================================================================
// hw_repair_cluster_model.sv  Cluster SRAMs on a full-length repair chain
// ============================================================================

module hw_repair_cluster_model
  import hw_pkg::*;
  import hw_ref_pkg::*;
#(
    parameter int unsigned Srams      = SmallSrams,
    // SRAMs FirstModel to FirstModel+LowSrams-1 and the last HighSrams have
    // cell models; every other wrapper holds only its repair registers
    parameter int unsigned FirstModel = 0,
    parameter int unsigned LowSrams   = 4,
    parameter int unsigned HighSrams  = 2,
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

  // Kept apart from the testbench in Verilator, which puts the code of the
  // cell models in files of their own
  /*verilator no_inline_module*/

  localparam int unsigned ChainBits = Srams * RepairWordWidth;

  function automatic bit modelled(int unsigned sram);
    return (sram >= FirstModel && sram < FirstModel + LowSrams) || sram + HighSrams >= Srams;
  endfunction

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

  // Chain bookkeeping since the last update or power-up
  int unsigned shifts;
  int unsigned ones;
  int unsigned loads;
  int unsigned last_ones;
  int unsigned last_shifts;
  int unsigned chain_errors;
  string       first_chain_error;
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
    if (!modelled(sram)) begin
      $error("repair cluster model: SRAM %0d has no cell model", sram);
      bus_errors++;
      return;
    end
    if (defect_count[sram] >= MaxDefects) begin
      $error("repair cluster model: more than %0d defects in sram %0d", MaxDefects, sram);
      return;
    end
    defects[sram][defect_count[sram]] = defect;
    defect_count[sram]++;
    defect_epoch[sram]++;
  endtask

  function automatic repair_word_t active_repair(int unsigned sram);
    return repair_active[sram];
  endfunction

  // A fabric reset ends a load without power loss; the next load starts afresh
  task automatic forget_partial();
    shifts = 0;
    ones   = 0;
  endtask

  function automatic void chain_error(string text);
    chain_errors++;
    if (chain_errors == 1) first_chain_error = text;
    $error("repair cluster model: %s", text);
  endfunction

  initial begin
    latency = 3'd1;
    foreach (defect_epoch[s]) defect_epoch[s] = 0;
    foreach (row_bits[s]) row_bits[s] = 4'd10;
    foreach (col_bits[s]) col_bits[s] = 2'd3;
    clear_defects();
    bus_errors        = 0;
    shifts            = 0;
    ones              = 0;
    loads             = 0;
    last_ones         = 0;
    last_shifts       = 0;
    chain_errors      = 0;
    first_chain_error = "";
  end

  // ==========================================================================
  // SRAMs and wrappers on the repair chain, SRAM 0 nearest the input
  // ==========================================================================

  assign chain[0] = pwr_i && repair_req_i.data;

  for (genvar s = 0; s < Srams; s++) begin : g_sram
    if ((s >= FirstModel && s < FirstModel + LowSrams) || s + HighSrams >= Srams) begin : g_model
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
    end else begin : g_wrapper
      repair_word_t shift_q;
      repair_word_t active_q;

      initial begin
        shift_q  = '0;
        active_q = '0;
      end

      // Same register behaviour as the cell models' wrappers
      always @(posedge clk_i) begin
        if (!pwr_i) begin
          shift_q  <= '0;
          active_q <= '0;
        end else begin
          if (repair_req_i.shift) shift_q <= {shift_q[RepairWordWidth-2:0], chain[s]};
          if (repair_req_i.update) active_q <= shift_q;
        end
      end

      assign chain[s+1]       = pwr_i && shift_q[RepairWordWidth-1];
      assign repair_active[s] = active_q;
      assign rdata[s]         = '0;
      assign rvalid[s]        = 1'b0;
    end
  end

  assign repair_data_o = pwr_i && chain[Srams];

  // A load is exactly one chain length of shifts followed by one update
  always @(posedge clk_i) begin
    if (!pwr_i) begin
      shifts = 0;
      ones   = 0;
    end else begin
      if (repair_req_i.shift && repair_req_i.update) chain_error("shift and update in one cycle");
      if (repair_req_i.shift) begin
        ones += 32'(chain[Srams]);
        shifts++;
      end
      if (repair_req_i.update) begin
        if (shifts != ChainBits) begin
          chain_error($sformatf("update after %0d shifts, the chain holds %0d bits", shifts,
                                ChainBits));
        end
        loads++;
        last_ones   = ones;
        last_shifts = shifts;
        shifts      = 0;
        ones        = 0;
      end
    end
  end

  // ==========================================================================
  // SRAM test bus
  // ==========================================================================

  // Cycles without a read show the random filler of the first cell model, so
  // a sample at the wrong edge miscompares
  always_comb begin
    sram_rdata_o = pwr_i ? rdata[FirstModel] : '0;
    for (int s = 0; s < Srams; s++) begin
      if (rvalid[s]) sram_rdata_o = rdata[s];
    end
  end

  always @(posedge clk_i) begin
    if (pwr_i && sram_req_i.req && !sram_req_i.test_en) begin
      $error("repair cluster model: SRAM request without test_en");
      bus_errors++;
    end
    if (pwr_i && sram_req_i.req && (32'(sram_req_i.sram) >= Srams ||
                                    !modelled(sram_req_i.sram))) begin
      $error("repair cluster model: SRAM %0d has no cell model", sram_req_i.sram);
      bus_errors++;
    end
  end

  // No scan chains: the port is always ready and shifts out zero
  assign scan_rsp_o.ready = pwr_i;
  assign scan_rsp_o.data  = '0;

  logic unused_scan;
  assign unused_scan = ^scan_req_i;

endmodule
