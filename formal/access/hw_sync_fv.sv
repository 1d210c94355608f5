// ============================================================================
// hw_sync_fv.sv  Synchronizer model with a free metastable cycle
// ============================================================================

module hw_sync #(
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  logic [Width-1:0] meta_q;
  logic [Width-1:0] sync_q;

  // Free in every cycle, bounded by the assumption below
  (* anyseq *)logic [Width-1:0] resolve;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= ResetValue;
      sync_q <= ResetValue;
    end else begin
      meta_q <= resolve;
      sync_q <= meta_q;
    end
  end

  assign q_o = sync_q;

`ifdef FORMAL
  // ==========================================================================
  // Metastable cycle
  // ==========================================================================

  // Low from a reset to the first edge after it, while the first stage holds
  // its reset value
  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

`ifndef FORMAL_MULTICLOCK
  // A bit that changes within one cycle of the sampling edge may be taken
  // early or late, but it never goes back once taken. Otherwise the first
  // stage takes the input.
  logic [Width-1:0] d_1_q;
  logic [Width-1:0] d_2_q;
  logic [Width-1:0] meta_1_q;

  always_ff @(posedge clk_i) begin
    d_1_q    <= d_i;
    d_2_q    <= d_1_q;
    meta_1_q <= meta_q;
  end

  always_comb begin
    for (int i = 0; i < Width; i++) begin
      if (settled_q) begin
        assume ((meta_q[i] == d_1_q[i]) ||
                ((d_2_q[i] != d_1_q[i]) && (meta_q[i] == meta_1_q[i])) ||
                ((d_1_q[i] != d_i[i]) && (meta_q[i] == d_i[i])));
      end
    end
  end
`else
  // With proof steps finer than the clock, a bit may resolve either way only
  // when it changes in the low phase before the sampling edge or in the high
  // phase after it. The falling edges bound those phases, so the rule is
  // checked in the low phase that follows the sample.
  logic [Width-1:0] d_fall_q;
  logic [Width-1:0] d_fall_1_q;
  logic [Width-1:0] d_rise_q;

  always_ff @(negedge clk_i) begin
    d_fall_q <= d_i;
  end

  always_ff @(posedge clk_i) begin
    d_rise_q   <= d_i;
    d_fall_1_q <= d_fall_q;
  end

  always_comb begin
    for (int i = 0; i < Width; i++) begin
      if (settled_q && !clk_i && (d_fall_1_q[i] == d_rise_q[i]) &&
          (d_fall_q[i] == d_rise_q[i])) begin
        assume (meta_q[i] == d_rise_q[i]);
      end
    end
  end
`endif
`endif

endmodule
