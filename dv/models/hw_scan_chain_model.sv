// ============================================================================
// hw_scan_chain_model.sv  Sixteen scan chains with capture and faults
// ============================================================================

module hw_scan_chain_model
  import hw_pkg::*;
  import hw_ref_pkg::*;
(
    input  logic      clk_i,
    input  logic      pwr_i,
    input  scan_req_t scan_req_i,
    output scan_rsp_t scan_rsp_o
);

  typedef struct {
    int unsigned pattern;
    int unsigned chain;
    int unsigned position;
  } capture_fault_t;

  // Cells of all chains at one position, stored as a ring so a shift writes one entry
  scan_column_t cells[MaxChainLength];
  int unsigned  length;
  int unsigned  base;

  int unsigned    ready_percent;
  int unsigned    ready_period;
  int unsigned    ready_high;
  int unsigned    ready_phase;
  bit             ready_hold_low;
  capture_fault_t faults[$];

  int unsigned shifts;
  int unsigned captures;
  int unsigned stalled_requests;

  logic         ready_q;
  bit           ready_draw;
  scan_column_t last_q;

  // Position i of the chain sits at ring entry base + i
  function automatic int unsigned ring_index(int unsigned position);
    return (base + position) % length;
  endfunction

  // ==========================================================================
  // Testbench controls
  // ==========================================================================

  task automatic set_length(int unsigned chain_length);
    length   = chain_length;
    base     = 0;
    captures = 0;
    shifts   = 0;
    for (int i = 0; i < MaxChainLength; i++) cells[i] = NumChains'($urandom);
  endtask

  task automatic set_ready(int unsigned percent);
    ready_percent = percent;
  endtask

  // Ready in the first high cycles of every period, the same in every
  // simulator. A period of 0 goes back to the random percentage.
  task automatic set_ready_pattern(int unsigned high, int unsigned period);
    ready_high   = high;
    ready_period = period;
    ready_phase  = 0;
  endtask

  task automatic hold_ready_low(bit hold);
    ready_hold_low = hold;
  endtask

  // Flip the captured bit of one chain position in capture number pattern
  task automatic add_fault(int unsigned pattern, int unsigned chain, int unsigned position);
    capture_fault_t fault;
    fault.pattern  = pattern;
    fault.chain    = chain;
    fault.position = position;
    faults.push_back(fault);
  endtask

  task automatic clear_faults();
    faults.delete();
  endtask

  function automatic scan_column_t peek(int unsigned position);
    return cells[ring_index(position)];
  endfunction

  initial begin
    ready_percent  = 100;
    ready_period   = 0;
    ready_high     = 0;
    ready_phase    = 0;
    ready_hold_low = 1'b0;
    set_length(1);
  end

  // ==========================================================================
  // Shift and capture
  // ==========================================================================

  // The capture function is scan_capture_cell of the reference model
  task automatic capture();
    scan_column_t state[];
    state = new[length];
    for (int unsigned i = 0; i < length; i++) state[i] = cells[ring_index(i)];
    for (int unsigned i = 0; i < length; i++) begin
      cells[ring_index(i)] = scan_capture_cell(state, i, length);
    end
    foreach (faults[f]) begin
      if (faults[f].pattern == captures && faults[f].position < length) begin
        cells[ring_index(faults[f].position)][faults[f].chain] =
            !cells[ring_index(faults[f].position)][faults[f].chain];
      end
    end
    captures++;
  endtask

  always @(negedge pwr_i) set_length(length);

  always @(posedge clk_i) begin
    if (pwr_i && ready_q) begin
      if (scan_req_i.shift && scan_req_i.capture) begin
        $error("scan chains: shift and capture together");
      end else if (scan_req_i.shift) begin
        base = (base == 0) ? length - 1 : base - 1;
        cells[base] = scan_req_i.data;
        shifts++;
      end else if (scan_req_i.capture) begin
        capture();
      end
    end else if (pwr_i && (scan_req_i.shift || scan_req_i.capture)) begin
      stalled_requests++;
    end

    // Draw in pattern mode too, so the run's random sequence stays as it was
    ready_draw = $urandom_range(99) < ready_percent;
    if (ready_period != 0) begin
      ready_draw  = ready_phase < ready_high;
      ready_phase = (ready_phase + 1 == ready_period) ? 0 : ready_phase + 1;
    end
    ready_q <= pwr_i && !ready_hold_low && ready_draw;
    last_q  <= cells[ring_index(length - 1)];
  end

  // The last cell is shown before the shift that moves it out. It comes from
  // a flop so that the block samples the value from before the edge.
  always_comb begin
    scan_rsp_o       = '0;
    scan_rsp_o.ready = pwr_i && ready_q;
    if (pwr_i) scan_rsp_o.data = last_q;
  end

endmodule
