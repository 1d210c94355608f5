// ============================================================================
// hw_mbist_cmp.sv  Read latency delay line and word compare
// ============================================================================

module hw_mbist_cmp
  import hw_pkg::*;
  import hw_mbist_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic         [              1:0] latency_m1_i,
    input  logic         [    SramWidth-1:0] sram_i,
    // Read issued this cycle
    input  mbist_probe_t                     probe_i,
    input  logic         [SramDataWidth-1:0] rdata_i,
    output logic                             fail_valid_o,
    output fail_word_t                       fail_o,
    output logic                             busy_o
);

  `include "hw_assert.svh"

  localparam int unsigned GroupWidth = 8;
  localparam int unsigned Groups = SramDataWidth / GroupWidth;

  // ==========================================================================
  // Delay line, one stage a cycle of read latency
  // ==========================================================================

  mbist_probe_t delay_q    [MaxLatency];
  mbist_probe_t due;
  logic         delay_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < MaxLatency; i++) begin
        delay_q[i] <= '0;
      end
    end else begin
      delay_q[0] <= probe_i;
      for (int i = 1; i < MaxLatency; i++) begin
        delay_q[i] <= delay_q[i-1];
      end
    end
  end

  // Read data due now
  assign due = delay_q[latency_m1_i];

  // Spent stages past latency
  always_comb begin
    delay_busy = probe_i.read;
    for (int i = 0; i < MaxLatency; i++) begin
      if (2'(i) <= latency_m1_i) begin
        delay_busy = delay_busy || delay_q[i].read;
      end
    end
  end

  // ==========================================================================
  // Stage 1: sample read data
  // ==========================================================================

  logic                     valid1_q;
  logic [     RowWidth-1:0] row1_q;
  logic [     ColWidth-1:0] col1_q;
  logic [SramDataWidth-1:0] expected1_q;
  logic [SramDataWidth-1:0] rdata1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= due.read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (due.read) begin
      row1_q      <= due.row;
      col1_q      <= due.col;
      expected1_q <= due.expected;
      rdata1_q    <= rdata_i;
    end
  end

  // ==========================================================================
  // Stage 2: difference and group flags
  // ==========================================================================

  logic                     valid2_q;
  logic [     RowWidth-1:0] row2_q;
  logic [     ColWidth-1:0] col2_q;
  logic [SramDataWidth-1:0] diff2_q;
  logic [       Groups-1:0] group2_q;
  logic [SramDataWidth-1:0] diff1;

  assign diff1 = rdata1_q ^ expected1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid1_q) begin
      row2_q  <= row1_q;
      col2_q  <= col1_q;
      diff2_q <= diff1;
      for (int g = 0; g < Groups; g++) begin
        group2_q[g] <= |diff1[g*GroupWidth+:GroupWidth];
      end
    end
  end

  // ==========================================================================
  // Stage 3: failing word
  // ==========================================================================

  logic       fail_valid_q;
  fail_word_t fail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_valid_q <= 1'b0;
    end else begin
      fail_valid_q <= valid2_q && (group2_q != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid2_q) begin
      fail_q.sram <= sram_i;
      fail_q.row  <= row2_q;
      fail_q.col  <= col2_q;
      fail_q.bits <= diff2_q;
    end
  end

  assign fail_valid_o = fail_valid_q;
  assign fail_o       = fail_q;
  assign busy_o       = delay_busy || valid1_q || valid2_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT(MbistFailHasBits_A, fail_valid_o |-> fail_o.bits != '0)
  `HW_ASSERT(MbistGroupsMatch_A, valid2_q |-> ((group2_q != '0) == (diff2_q != '0)))
  `HW_ASSERT(MbistLatencyStable_A, busy_o |=> $stable(latency_m1_i) || !$past(busy_o))
  `HW_ASSERT_KNOWN(MbistFailValidKnown_A, fail_valid_o)

endmodule
