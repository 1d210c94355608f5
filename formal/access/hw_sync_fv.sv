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

  // A bit that changes within one cycle of the sampling edge may be taken
  // early or late, but it never goes back once taken. Otherwise the first
  // stage takes the input.
  logic [Width-1:0] d_1_q;
  logic [Width-1:0] d_2_q;
  logic [Width-1:0] meta_1_q;
  logic             rst_1_q;

  always_ff @(posedge clk_i) begin
    d_1_q    <= d_i;
    d_2_q    <= d_1_q;
    meta_1_q <= meta_q;
    rst_1_q  <= rst_ni;
  end

  always_comb begin
    for (int i = 0; i < Width; i++) begin
      if (rst_ni && rst_1_q) begin
        assume ((meta_q[i] == d_1_q[i]) ||
                ((d_2_q[i] != d_1_q[i]) && (meta_q[i] == meta_1_q[i])) ||
                ((d_1_q[i] != d_i[i]) && (meta_q[i] == d_i[i])));
      end
    end
  end
`endif

endmodule
