// ============================================================================
// hw_sched_fv_sum.sv  Sum of eight reservations as a tree of counts
// ============================================================================

// Each node is a count of its own that moves by what its leaves gain and
// give back. An induction step then only adds two terms at a time, where one
// sum over all leaves takes the solvers too long.
module hw_sched_fv_sum #(
    parameter int unsigned Width = 8
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        check_i,
    input  logic [      7:0][Width-1:0] leaf_i,
    input  logic [      7:0][Width-1:0] add_i,
    input  logic [      7:0][Width-1:0] sub_i,
    input  logic [      7:0][Width-1:0] rel_i,
    output logic [Width-1:0]            sum_o,
    output logic [Width-1:0]            rel_o,
    output logic [      1:0][Width-1:0] half_o,
    output logic [      1:0][Width-1:0] half_rel_o
);

  logic [3:0][Width-1:0] add_pair, sub_pair, rel_pair;
  logic [1:0][Width-1:0] add_half, sub_half, rel_half;
  logic [3:0][Width-1:0] pair_q;
  logic [1:0][Width-1:0] half_q;

  // Deltas by node
  for (genvar j = 0; j < 4; j++) begin : gen_pair_delta
    assign add_pair[j] = add_i[2*j] + add_i[2*j+1];
    assign sub_pair[j] = sub_i[2*j] + sub_i[2*j+1];
    assign rel_pair[j] = rel_i[2*j] + rel_i[2*j+1];
  end

  for (genvar j = 0; j < 2; j++) begin : gen_half_delta
    assign add_half[j] = add_pair[2*j] + add_pair[2*j+1];
    assign sub_half[j] = sub_pair[2*j] + sub_pair[2*j+1];
    assign rel_half[j] = rel_pair[2*j] + rel_pair[2*j+1];
  end

  assign rel_o = rel_half[0] + rel_half[1];

  // Node counts
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pair_q <= '0;
      half_q <= '0;
    end else begin
      for (int unsigned j = 0; j < 4; j++) begin
        pair_q[j] <= pair_q[j] + add_pair[j] - sub_pair[j] - rel_pair[j];
      end
      for (int unsigned j = 0; j < 2; j++) begin
        half_q[j] <= half_q[j] + add_half[j] - sub_half[j] - rel_half[j];
      end
    end
  end

  assign sum_o = half_q[0] + half_q[1];
  assign half_o = half_q;
  assign half_rel_o = rel_half;

  for (genvar j = 0; j < 4; j++) begin : gen_pair_lemma
    SumPair_L :
    assert property (@(posedge clk_i) !check_i || pair_q[j] == leaf_i[2*j] + leaf_i[2*j+1]);
  end
  for (genvar j = 0; j < 2; j++) begin : gen_half_lemma
    SumHalf_L :
    assert property (@(posedge clk_i) !check_i || half_q[j] == pair_q[2*j] + pair_q[2*j+1]);
  end

endmodule
