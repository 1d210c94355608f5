// ============================================================================
// hw_fv_reset.svh  Proof harness reset in the first cycle only
// ============================================================================

  logic f_first = 1'b1;

  always_ff @(posedge clk_i) begin
    f_first <= 1'b0;
  end

  always_comb begin
    if (f_first) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end
