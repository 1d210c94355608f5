// ============================================================================
// hw_scanhost_cmp.sv  Scan response compare, counts and fail log
// ============================================================================

module hw_scanhost_cmp
  import hw_pkg::*;
  import hw_scanhost_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           run_start_i,
    // Shift and response
    input  logic                           op_valid_i,
    input  scan_op_t                       op_i,
    input  logic        [   NumChains-1:0] expected_i,
    input  logic        [   NumChains-1:0] mask_i,
    input  logic        [   NumChains-1:0] response_i,
    // To the event queue
    output logic                           event_valid_o,
    output scan_event_t                    event_o,
    output logic        [             1:0] in_flight_o,
    output logic                           drained_o,
    // Counts and log
    output logic        [PatternWidth-1:0] patterns_o,
    output logic        [PatternWidth-1:0] fails_o,
    input  logic        [LogSlotWidth-1:0] log_index_i,
    output scan_log_t                      log_entry_o
);

  `include "hw_assert.svh"

  // ==========================================================================
  // Stage 1: sample the response
  // ==========================================================================

  logic                     valid1_q;
  scan_op_t                 op1_q;
  logic     [NumChains-1:0] response1_q;
  logic     [NumChains-1:0] expected1_q;
  logic     [NumChains-1:0] mask1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= op_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_valid_i) begin
      op1_q       <= op_i;
      response1_q <= response_i;
      expected1_q <= expected_i;
      mask1_q     <= mask_i;
    end
  end

  // ==========================================================================
  // Stage 2: masked difference
  // ==========================================================================

  logic                     valid2_q;
  scan_op_t                 op2_q;
  logic     [NumChains-1:0] diff2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid1_q) begin
      op2_q   <= op1_q;
      diff2_q <= op1_q.compare ? (response1_q ^ expected1_q) & mask1_q : '0;
    end
  end

  // ==========================================================================
  // Stage 3: half counts and first failing chain
  // ==========================================================================

  function automatic logic [HalfCountWidth-1:0] popcount(logic [HalfChains-1:0] bits);
    logic [HalfCountWidth-1:0] count;
    count = '0;
    for (int i = 0; i < HalfChains; i++) begin
      count = count + HalfCountWidth'(bits[i]);
    end
    return count;
  endfunction

  function automatic logic [ChainIndexWidth-1:0] lowest_chain(logic [NumChains-1:0] bits);
    logic [ChainIndexWidth-1:0] index;
    index = '0;
    for (int i = NumChains - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = ChainIndexWidth'(i);
      end
    end
    return index;
  endfunction

  logic                           valid3_q;
  scan_op_t                       op3_q;
  logic     [ HalfCountWidth-1:0] count_low3_q;
  logic     [ HalfCountWidth-1:0] count_high3_q;
  logic     [ChainIndexWidth-1:0] chain3_q;
  logic                           any3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3_q <= 1'b0;
    end else begin
      valid3_q <= valid2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid2_q) begin
      op3_q         <= op2_q;
      count_low3_q  <= popcount(diff2_q[HalfChains-1:0]);
      count_high3_q <= popcount(diff2_q[NumChains-1:HalfChains]);
      chain3_q      <= lowest_chain(diff2_q);
      any3_q        <= (diff2_q != '0);
    end
  end

  // ==========================================================================
  // Stage 4: accumulate the window and report
  // ==========================================================================

  localparam int unsigned SumWidth = FailCountWidth + 1;

  logic [FailCountWidth-1:0] fail_bits_q, fail_bits_d;
  logic failed_q, failed_d;
  logic [ChainIndexWidth-1:0] first_chain_q, first_chain_d;
  logic [ChainLengthWidth-1:0] first_cell_q, first_cell_d;
  logic [PatternWidth-1:0] patterns_q, patterns_d;
  logic [PatternWidth-1:0] fails_q, fails_d;
  logic [LogSlotWidth:0] log_count_q, log_count_d;
  scan_log_t                      log_q         [LogEntries];
  logic                           log_write;

  logic      [      SumWidth-1:0] sum;
  logic      [FailCountWidth-1:0] window_bits;
  logic                           window_failed;
  logic                           result;

  assign sum = SumWidth'(fail_bits_q) + SumWidth'(count_low3_q) + SumWidth'(count_high3_q);
  assign window_bits = sum[FailCountWidth] ? '1 : sum[FailCountWidth-1:0];
  assign window_failed = failed_q || any3_q;
  assign result = valid3_q && op3_q.compare && op3_q.window_end;

  always_comb begin
    fail_bits_d   = fail_bits_q;
    failed_d      = failed_q;
    first_chain_d = first_chain_q;
    first_cell_d  = first_cell_q;
    patterns_d    = patterns_q;
    fails_d       = fails_q;
    log_count_d   = log_count_q;
    log_write     = 1'b0;

    if (valid3_q && op3_q.compare) begin
      fail_bits_d = window_bits;
      failed_d    = window_failed;
      if (any3_q && !failed_q) begin
        first_chain_d = chain3_q;
        first_cell_d  = op3_q.cell_index;
      end
    end

    if (result) begin
      fail_bits_d = '0;
      failed_d    = 1'b0;
      patterns_d  = patterns_q + 1'b1;
      if (window_failed) begin
        fails_d = fails_q + 1'b1;
        if (log_count_q != (LogSlotWidth + 1)'(LogEntries)) begin
          log_write   = 1'b1;
          log_count_d = log_count_q + 1'b1;
        end
      end
    end

    if (run_start_i) begin
      fail_bits_d = '0;
      failed_d    = 1'b0;
      patterns_d  = '0;
      fails_d     = '0;
      log_count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_bits_q   <= '0;
      failed_q      <= 1'b0;
      first_chain_q <= '0;
      first_cell_q  <= '0;
      patterns_q    <= '0;
      fails_q       <= '0;
      log_count_q   <= '0;
    end else begin
      fail_bits_q   <= fail_bits_d;
      failed_q      <= failed_d;
      first_chain_q <= first_chain_d;
      first_cell_q  <= first_cell_d;
      patterns_q    <= patterns_d;
      fails_q       <= fails_d;
      log_count_q   <= log_count_d;
    end
  end

  // Fail log
  scan_log_t log_new;

  always_comb begin
    log_new            = '0;
    log_new.pattern    = patterns_q;
    log_new.chain      = failed_q ? first_chain_q : chain3_q;
    log_new.cell_index = failed_q ? first_cell_q : op3_q.cell_index;
    log_new.fail_bits  = window_bits;
  end

  always_ff @(posedge clk_i) begin
    if (log_write) begin
      log_q[log_count_q[LogSlotWidth-1:0]] <= log_new;
    end
  end

  // Entries past count read zero
  assign log_entry_o = ((LogSlotWidth + 1)'(log_index_i) < log_count_q) ? log_q[log_index_i] : '0;

  // Packet result or answer
  always_comb begin
    event_o            = '0;
    event_o.tag        = op3_q.tag;
    event_o.packet_end = op3_q.packet_end;
    if (result) begin
      event_o.kind             = EVENT_RESULT;
      event_o.status           = STATUS_OK;
      event_o.result.fail      = window_failed;
      event_o.result.fail_bits = window_bits;
      event_o.result.pattern   = patterns_q;
    end else if (op3_q.error) begin
      event_o.kind   = EVENT_COMPL;
      event_o.status = STATUS_ERROR;
    end
  end

  assign event_valid_o = valid3_q && (result || op3_q.packet_end);
  assign in_flight_o   = 2'(valid1_q) + 2'(valid2_q) + 2'(valid3_q);
  assign drained_o     = !valid1_q && !valid2_q && !valid3_q;
  assign patterns_o    = patterns_q;
  assign fails_o       = fails_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT(ScanLogCountInRange_A, log_count_q <= (LogSlotWidth + 1)'(LogEntries))
  `HW_ASSERT(ScanFailsBelowPatterns_A, fails_q <= patterns_q)
  `HW_ASSERT(ScanStartOnEmpty_A, run_start_i |-> drained_o)
  `HW_ASSERT(ScanMarkerNoCompare_A, valid3_q && op3_q.error |-> !op3_q.compare)
  `HW_ASSERT_KNOWN(ScanEventValidKnown_A, event_valid_o)

endmodule
