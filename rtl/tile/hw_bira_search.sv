// ============================================================================
// hw_bira_search.sv  Exhaustive row-or-column search over the fail list
// ============================================================================

module hw_bira_search
  import hw_pkg::*;
  import hw_bira_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,
    input  logic                               start_i,
    input  logic         [BiraFailEntries-1:0] list_valid_i,
    input  bira_cell_t   [BiraFailEntries-1:0] list_i,
    input  bira_spares_t                       spares_i,
    input  logic         [      SpareBits-1:0] used_i,
    input  logic                               unrepairable_i,
    input  logic         [      SramWidth-1:0] sram_i,
    output logic                               done_o,
    output bira_result_t                       result_o
);

  `include "hw_assert.svh"

  localparam int unsigned Entries = BiraFailEntries;
  localparam int unsigned StepWidth = SlotWidth + 1;

  // Spares left for search
  logic [  SparesPerKind-1:0] rows_free;
  logic [  SparesPerKind-1:0] cols_free;
  logic [SpareCountWidth-1:0] rows_left;
  logic [SpareCountWidth-1:0] cols_left;

  assign rows_free = ~(used_i[SparesPerKind-1:0] | spares_i.row_en);
  assign cols_free = ~(used_i[SpareBits-1:SparesPerKind] | spares_i.col_en);
  assign rows_left = SpareCountWidth'($countones(rows_free));
  assign cols_left = SpareCountWidth'($countones(cols_free));

  // ==========================================================================
  // Fetch stage, one list slot a cycle
  // ==========================================================================

  logic fetch_q;
  logic [StepWidth-1:0] step_q;
  logic cell_valid_q;
  logic cell_last_q;
  bira_cell_t cell_q;
  logic select_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q      <= 1'b0;
      step_q       <= '0;
      cell_valid_q <= 1'b0;
      cell_last_q  <= 1'b0;
      cell_q       <= '0;
    end else if (clear_i) begin
      fetch_q      <= 1'b0;
      step_q       <= '0;
      cell_valid_q <= 1'b0;
      cell_last_q  <= 1'b0;
    end else if (start_i) begin
      fetch_q      <= 1'b1;
      step_q       <= '0;
      cell_valid_q <= 1'b0;
      cell_last_q  <= 1'b0;
    end else begin
      cell_valid_q <= fetch_q && list_valid_i[step_q[SlotWidth-1:0]];
      cell_last_q  <= fetch_q && (step_q == StepWidth'(Entries - 1));
      cell_q       <= list_i[step_q[SlotWidth-1:0]];
      if (fetch_q) begin
        step_q <= step_q + 1'b1;
        if (step_q == StepWidth'(Entries - 1)) begin
          fetch_q <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Sequence lanes
  // ==========================================================================

  // Lane s takes a column for its k-th uncovered fail when bit k of s is set.
  logic [SpareCountWidth-1:0] lane_rows_q[Lanes];
  logic [SpareCountWidth-1:0] lane_rows_d[Lanes];
  logic [SpareCountWidth-1:0] lane_cols_q[Lanes];
  logic [SpareCountWidth-1:0] lane_cols_d[Lanes];
  logic [SparesPerKind-1:0][RowWidth-1:0] lane_row_q[Lanes];
  logic [SparesPerKind-1:0][RowWidth-1:0] lane_row_d[Lanes];
  logic [SparesPerKind-1:0][PhysColWidth-1:0] lane_col_q[Lanes];
  logic [SparesPerKind-1:0][PhysColWidth-1:0] lane_col_d[Lanes];
  logic [Lanes-1:0] lane_fail_q, lane_fail_d;

  always_comb begin
    for (int s = 0; s < Lanes; s++) begin
      logic                        hit;
      logic [ChoiceCountWidth-1:0] taken;
      logic [       LaneWidth-1:0] sequence_bits;
      logic                        take_col;

      lane_rows_d[s] = lane_rows_q[s];
      lane_cols_d[s] = lane_cols_q[s];
      lane_row_d[s] = lane_row_q[s];
      lane_col_d[s] = lane_col_q[s];
      lane_fail_d[s] = lane_fail_q[s];

      hit = 1'b0;
      for (int k = 0; k < SparesPerKind; k++) begin
        if ((lane_rows_q[s] > SpareCountWidth'(k)) && (lane_row_q[s][k] == cell_q.row)) begin
          hit = 1'b1;
        end
        if ((lane_cols_q[s] > SpareCountWidth'(k)) && (lane_col_q[s][k] == cell_q.phys)) begin
          hit = 1'b1;
        end
      end

      taken         = ChoiceCountWidth'(lane_rows_q[s]) + ChoiceCountWidth'(lane_cols_q[s]);
      sequence_bits = LaneWidth'(s);
      take_col      = 1'b0;
      if (taken < ChoiceCountWidth'(Choices)) begin
        take_col = sequence_bits[taken[ChoiceCountWidth-2:0]];
      end

      // Lane out of spares
      if (cell_valid_q && !hit && !lane_fail_q[s]) begin
        if (!take_col) begin
          if (lane_rows_q[s] < rows_left) begin
            lane_row_d[s][lane_rows_q[s][SpareIndexWidth-1:0]] = cell_q.row;
            lane_rows_d[s]                                     = lane_rows_q[s] + 1'b1;
          end else begin
            lane_fail_d[s] = 1'b1;
          end
        end else begin
          if (lane_cols_q[s] < cols_left) begin
            lane_col_d[s][lane_cols_q[s][SpareIndexWidth-1:0]] = cell_q.phys;
            lane_cols_d[s]                                     = lane_cols_q[s] + 1'b1;
          end else begin
            lane_fail_d[s] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Lanes; s++) begin
        lane_rows_q[s] <= '0;
        lane_cols_q[s] <= '0;
        lane_row_q[s]  <= '0;
        lane_col_q[s]  <= '0;
      end
      lane_fail_q <= '0;
      select_q    <= 1'b0;
    end else if (clear_i || start_i) begin
      for (int s = 0; s < Lanes; s++) begin
        lane_rows_q[s] <= '0;
        lane_cols_q[s] <= '0;
      end
      lane_fail_q <= '0;
      select_q    <= 1'b0;
    end else begin
      for (int s = 0; s < Lanes; s++) begin
        lane_rows_q[s] <= lane_rows_d[s];
        lane_cols_q[s] <= lane_cols_d[s];
        lane_row_q[s]  <= lane_row_d[s];
        lane_col_q[s]  <= lane_col_d[s];
      end
      lane_fail_q <= lane_fail_d;
      select_q    <= cell_last_q;
    end
  end

  // ==========================================================================
  // Winner and result
  // ==========================================================================

  logic         [LaneWidth-1:0] winner;
  logic                         found;
  bira_result_t                 result_d;
  bira_result_t                 result_q;
  logic                         done_q;

  always_comb begin
    winner = '0;
    found  = 1'b0;
    for (int s = Lanes - 1; s >= 0; s--) begin
      if (!lane_fail_q[s]) begin
        winner = LaneWidth'(s);
        found  = 1'b1;
      end
    end
  end

  // Search spares take the free indices left by the must-repair phase, in the
  // order the lane took them.
  always_comb begin
    result_d              = '0;
    result_d.sram         = sram_i;
    result_d.unrepairable = unrepairable_i || !found;
    result_d.row_en       = spares_i.row_en;
    result_d.row          = spares_i.row;
    result_d.col_en       = spares_i.col_en;
    result_d.col          = spares_i.col;

    if (lane_rows_q[winner] != '0) begin
      if (rows_free[0]) begin
        result_d.row_en[0] = 1'b1;
        result_d.row[0]    = lane_row_q[winner][0];
        if (lane_rows_q[winner] == SpareCountWidth'(SparesPerKind)) begin
          result_d.row_en[1] = 1'b1;
          result_d.row[1]    = lane_row_q[winner][1];
        end
      end else begin
        result_d.row_en[1] = 1'b1;
        result_d.row[1]    = lane_row_q[winner][0];
      end
    end
    if (lane_cols_q[winner] != '0) begin
      if (cols_free[0]) begin
        result_d.col_en[0] = 1'b1;
        result_d.col[0]    = lane_col_q[winner][0];
        if (lane_cols_q[winner] == SpareCountWidth'(SparesPerKind)) begin
          result_d.col_en[1] = 1'b1;
          result_d.col[1]    = lane_col_q[winner][1];
        end
      end else begin
        result_d.col_en[1] = 1'b1;
        result_d.col[1]    = lane_col_q[winner][0];
      end
    end

    // Unrepairable carries no spare, so the LRC never requests one.
    if (result_d.unrepairable) begin
      result_d.row_en = '0;
      result_d.row    = '0;
      result_d.col_en = '0;
      result_d.col    = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
      done_q   <= 1'b0;
    end else if (clear_i || start_i) begin
      done_q <= 1'b0;
    end else begin
      done_q <= select_q;
      if (select_q) begin
        result_q <= result_d;
      end
    end
  end

  assign done_o   = done_q;
  assign result_o = result_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic searching;
  assign searching = (fetch_q || cell_valid_q) && !clear_i;

  `HW_ASSERT(BiraSearchListStable_A, searching |=> $stable({list_valid_i, list_i, spares_i}))
  `HW_ASSERT(BiraSearchStartIdle_A, start_i |-> !fetch_q && !cell_valid_q && !select_q)
  `HW_ASSERT(BiraSearchRowBudget_A, select_q |-> lane_rows_q[winner] <= rows_left)
  `HW_ASSERT(BiraSearchColBudget_A, select_q |-> lane_cols_q[winner] <= cols_left)
  `HW_ASSERT(BiraSearchLaneZero_A, select_q && !unrepairable_i && (list_valid_i == '0) |-> found)

endmodule
