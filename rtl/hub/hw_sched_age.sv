// ============================================================================
// hw_sched_age.sv  Age matrix: oldest member of a set
// ============================================================================

module hw_sched_age #(
    parameter int unsigned Num = 4
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    // Members and joiners
    input  logic [Num-1:0] member_i,
    input  logic [Num-1:0] enter_i,
    // Candidate subset
    input  logic [Num-1:0] candidate_i,
    output logic [Num-1:0] oldest_o
);

  `include "hw_assert.svh"

  // older_q[i][j] is set when i joined before j. Members that join together are
  // ordered by index, lowest first. Rows and columns of non-members are left as
  // they are and never read.
  logic [Num-1:0][Num-1:0] older_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Num; i++) begin
        for (int unsigned j = 0; j < Num; j++) begin
          if (enter_i[j]) begin
            older_q[i][j] <= member_i[i] || (enter_i[i] && (i < j));
          end else if (enter_i[i]) begin
            older_q[i][j] <= 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < Num; j++) begin
      logic blocked;
      blocked = 1'b0;
      for (int unsigned i = 0; i < Num; i++) begin
        blocked = blocked | (candidate_i[i] && older_q[i][j]);
      end
      oldest_o[j] = candidate_i[j] && !blocked;
    end
  end

  // Strict order
  for (genvar i = 0; i < Num; i++) begin : gen_assert_row
    `HW_ASSERT(AgeNotOlderThanSelf_A, member_i[i] |-> !older_q[i][i])
    for (genvar j = i + 1; j < Num; j++) begin : gen_assert_column
      `HW_ASSERT(AgeTotalOrder_A, member_i[i] && member_i[j] |-> older_q[i][j] != older_q[j][i])
    end
  end

  `HW_ASSERT(AgeEnterNew_A, (enter_i & member_i) == '0)
  `HW_ASSERT(AgeCandidatesMembers_A, (candidate_i & ~member_i) == '0)
  `HW_ASSERT(AgeOneOldest_A, (candidate_i != '0) == $onehot(oldest_o))

endmodule
