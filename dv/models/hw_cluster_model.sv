// ============================================================================
// hw_cluster_model.sv  Cluster SRAMs, repair chain, scan chains and power
// ============================================================================

module hw_cluster_model
  import hw_pkg::*;
  import hw_ref_pkg::*;
  import hw_sram_pkg::*;
#(
    parameter int unsigned Srams      = SmallSrams,
    parameter int unsigned MaxDefects = 16
) (
    input  logic                             clk_i,
    input  logic                             pwr_i,
    input  scan_req_t                        scan_req_i,
    output scan_rsp_t                        scan_rsp_o,
    input  sram_req_t                        sram_req_i,
    output logic         [SramDataWidth-1:0] sram_rdata_o,
    input  repair_req_t                      repair_req_i,
    output logic                             repair_data_o,
    output repair_word_t                     repair_active_o[Srams]
);

  // Kept apart from the testbench in Verilator, which then compiles its code
  // once for every cluster
  /*verilator no_inline_module*/

  localparam int unsigned MaxLatency = 4;
  localparam int unsigned ChainBits = Srams * RepairWordWidth;

  // Cells of each SRAM, and the geometry set by the testbench
  hw_sram_cells                     srams             [       Srams];
  logic         [              3:0] row_bits          [       Srams];
  logic         [              1:0] col_bits          [       Srams];
  logic         [              2:0] latency;

  // Read pipeline of the shared test bus, the wrappers' repair registers as
  // one chain with SRAM 0 nearest the input, and their active words
  logic         [SramDataWidth-1:0] read_pipe_q       [1:MaxLatency];
  logic                             valid_pipe_q      [1:MaxLatency];
  logic         [    ChainBits-1:0] chain_q;
  repair_word_t                     active_q          [       Srams];

  // Chain bookkeeping since the last update or power-up
  int unsigned                      shifts;
  int unsigned                      ones;
  int unsigned                      loads;
  int unsigned                      last_ones;
  int unsigned                      last_shifts;
  int unsigned                      chain_errors;
  string                            first_chain_error;
  int unsigned                      bus_errors;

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
    foreach (srams[s]) srams[s].clear_defects();
  endtask

  task automatic add_defect(int unsigned sram, sram_defect_t defect);
    if (sram >= Srams) begin
      $error("cluster model: SRAM %0d does not exist", sram);
      bus_errors++;
      return;
    end
    if (!srams[sram].add_defect(defect)) begin
      $error("cluster model: more than %0d defects in sram %0d", MaxDefects, sram);
    end
  endtask

  function automatic repair_word_t active_repair(int unsigned sram);
    return active_q[sram];
  endfunction

  // A fabric reset ends a load without power loss; the next load starts afresh
  task automatic forget_partial();
    shifts = 0;
    ones   = 0;
  endtask

  function automatic void chain_error(string text);
    chain_errors++;
    if (chain_errors == 1) first_chain_error = text;
    $error("cluster model: %s", text);
  endfunction

  initial begin
    latency = 3'd1;
    foreach (srams[s]) srams[s] = new(s, MaxDefects);
    foreach (row_bits[s]) row_bits[s] = 4'd10;
    foreach (col_bits[s]) col_bits[s] = 2'd3;
    foreach (valid_pipe_q[i]) valid_pipe_q[i] = 1'b0;
    foreach (active_q[s]) active_q[s] = '0;
    chain_q           = '0;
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
  // SRAM test bus and repair chain
  // ==========================================================================

  // Contents are random after power-up; the repair registers clear at the
  // next edge
  always @(negedge pwr_i) begin
    foreach (srams[s]) begin
      if (srams[s] != null) srams[s].power_loss();
    end
  end

  // The access of an edge uses the repair words from before that edge
  always @(posedge clk_i) begin
    logic        [SramDataWidth-1:0] data;
    logic                            valid;
    int unsigned                     sram;

    data  = $urandom;
    valid = 1'b0;
    sram  = 32'(sram_req_i.sram);
    if (pwr_i && sram_req_i.req && !sram_req_i.test_en) begin
      $error("cluster model: SRAM request without test_en");
      bus_errors++;
    end
    if (pwr_i && sram_req_i.req && sram >= Srams) begin
      $error("cluster model: SRAM %0d does not exist", sram);
      bus_errors++;
    end else if (pwr_i && sram_req_i.req) begin
      if (32'(sram_req_i.row) >= (32'd1 << row_bits[sram]) ||
          32'(sram_req_i.col) >= (32'd1 << col_bits[sram])) begin
        $error("sram %0d: access to row %0d col %0d outside %0d x %0d", sram, sram_req_i.row,
               sram_req_i.col, 1 << row_bits[sram], 1 << col_bits[sram]);
      end
      if (sram_req_i.write) begin
        srams[sram].write_word(sram_req_i.row, sram_req_i.col, sram_req_i.wdata);
      end else begin
        data  = srams[sram].read_word(sram_req_i.row, sram_req_i.col);
        valid = 1'b1;
      end
    end
    for (int i = MaxLatency; i > 1; i--) begin
      read_pipe_q[i]  <= read_pipe_q[i-1];
      valid_pipe_q[i] <= valid_pipe_q[i-1];
    end
    read_pipe_q[1]  <= data;
    valid_pipe_q[1] <= valid && pwr_i;

    if (!pwr_i) begin
      chain_q <= '0;
      foreach (active_q[s]) begin
        active_q[s] <= '0;
        srams[s].repair = '0;
      end
    end else begin
      if (repair_req_i.shift) chain_q <= {chain_q[ChainBits-2:0], repair_req_i.data};
      if (repair_req_i.update) begin
        foreach (active_q[s]) begin
          active_q[s] <= chain_q[s*RepairWordWidth+:RepairWordWidth];
          srams[s].repair = chain_q[s*RepairWordWidth+:RepairWordWidth];
        end
      end
    end
  end

  // Other cycles show random filler, so a sample at the wrong edge miscompares
  always_comb begin
    int unsigned stage;
    stage        = (latency < 1) ? 1 : (latency > MaxLatency) ? MaxLatency : int'(latency);
    sram_rdata_o = pwr_i ? read_pipe_q[stage] : '0;
  end

  assign repair_data_o   = pwr_i && chain_q[ChainBits-1];
  assign repair_active_o = active_q;

  // A load is exactly one chain length of shifts followed by one update
  always @(posedge clk_i) begin
    if (!pwr_i) begin
      shifts = 0;
      ones   = 0;
    end else begin
      if (repair_req_i.shift && repair_req_i.update) chain_error("shift and update in one cycle");
      if (repair_req_i.shift) begin
        ones += 32'(repair_data_o);
        shifts++;
      end
      if (repair_req_i.update) begin
        if (shifts != ChainBits) begin
          chain_error($sformatf(
                      "update after %0d shifts, the chain holds %0d bits", shifts, ChainBits));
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
  // Scan chains
  // ==========================================================================

  hw_scan_chain_model u_chains (
      .clk_i     (clk_i),
      .pwr_i     (pwr_i),
      .scan_req_i(scan_req_i),
      .scan_rsp_o(scan_rsp_o)
  );

endmodule
