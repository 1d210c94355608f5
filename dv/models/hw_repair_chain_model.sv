// ============================================================================
// hw_repair_chain_model.sv  Repair chain of the SRAM wrappers, with checks
// ============================================================================

module hw_repair_chain_model
  import hw_pkg::*;
#(
    parameter int unsigned Srams = SmallSrams
) (
    input  logic        clk_i,
    input  logic        pwr_i,
    input  repair_req_t repair_req_i,
    output logic        repair_data_o
);

  localparam int unsigned ChainBits = Srams * RepairWordWidth;

  // Shift registers, word s at bits [40s+39:40s]; bit 0 is the chain input
  logic [ChainBits-1:0] shift_q;
  repair_word_t         active_q[Srams];

  // Load bookkeeping: shifts and ones returned since the last update or
  // power-up, and the figures of the last complete load
  int unsigned shifts;
  int unsigned ones;
  int unsigned loads;
  int unsigned last_ones;
  int unsigned errors;
  int unsigned shifts_total;
  string       last_error;

  function automatic repair_word_t active(int unsigned sram);
    return active_q[sram];
  endfunction

  // The testbench reset drops a partial load of the cache without power loss
  function automatic void forget_partial();
    shifts = 0;
    ones   = 0;
  endfunction

  function automatic void error(string text);
    errors++;
    if (errors == 1) last_error = text;
    $error("repair chain: %s", text);
  endfunction

  // Wrappers power up with random shift registers and repair disabled
  task automatic power_up();
    for (int b = 0; b < ChainBits; b++) shift_q[b] = 1'($urandom);
    foreach (active_q[s]) active_q[s] = '0;
    shifts = 0;
    ones   = 0;
  endtask

  initial begin
    power_up();
    loads        = 0;
    last_ones    = 0;
    errors       = 0;
    shifts_total = 0;
    last_error   = "";
  end

  always @(posedge pwr_i) power_up();

  // ==========================================================================
  // Shift and update
  // ==========================================================================

  always @(posedge clk_i) begin
    if (pwr_i) begin
      if (repair_req_i.shift && repair_req_i.update) error("shift and update in one cycle");
      if (repair_req_i.shift) begin
        ones += 32'(shift_q[ChainBits-1]);
        shifts++;
        shifts_total++;
        shift_q <= {shift_q[ChainBits-2:0], repair_req_i.data};
      end
      if (repair_req_i.update) begin
        if (shifts != ChainBits) begin
          error($sformatf("update after %0d shifts, want %0d", shifts, ChainBits));
        end
        for (int s = 0; s < Srams; s++) begin
          active_q[s] <= shift_q[s*RepairWordWidth+:RepairWordWidth];
        end
        loads++;
        last_ones = ones;
        shifts    = 0;
        ones      = 0;
      end
    end
  end

  assign repair_data_o = pwr_i && shift_q[ChainBits-1];

endmodule
