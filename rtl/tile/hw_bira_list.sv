// ============================================================================
// hw_bira_list.sv  Must-repair front end and fail list
// ============================================================================

module hw_bira_list
  import hw_pkg::*;
  import hw_bira_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,
    input  logic                               collect_i,
    input  logic         [      SpareBits-1:0] used_i,
    input  logic                               fail_valid_i,
    input  fail_word_t                         fail_i,
    output logic         [BiraFailEntries-1:0] list_valid_o,
    output bira_cell_t   [BiraFailEntries-1:0] list_o,
    output bira_spares_t                       spares_o,
    output logic                               unrepairable_o
);

  `include "hw_assert.svh"

  localparam int unsigned Entries = BiraFailEntries;

  logic [Entries-1:0] valid_q, valid_d;
  bira_cell_t [Entries-1:0] entry_q, entry_d;
  logic [Entries-1:0] just_q, just_d;
  bira_spares_t spares_q, spares_d;
  logic unrepairable_q, unrepairable_d;

  logic [SramDataWidth-1:0] entry_bits[Entries];

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      entry_bits[e] = SramDataWidth'(1) << entry_q[e].phys[PhysColWidth-1:ColWidth];
    end
  end

  // ==========================================================================
  // Compare stage
  // ==========================================================================

  logic [      Entries-1:0] row_match;
  logic [      Entries-1:0] col_match;
  logic [SramDataWidth-1:0] listed_bits;
  logic [SramDataWidth-1:0] covered_bits;
  logic                     row_covered;
  logic [SramDataWidth-1:0] fresh;

  logic                     word_valid_q;
  logic [     RowWidth-1:0] word_row_q;
  logic [     ColWidth-1:0] word_col_q;
  logic [SramDataWidth-1:0] fresh_q;
  logic [      Entries-1:0] row_match_q;
  logic [      Entries-1:0] col_match_q;
  logic                     same_row_q;
  logic                     same_col_q;

  always_comb begin
    listed_bits  = '0;
    covered_bits = '0;
    row_covered  = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      row_match[e] = (entry_q[e].row == fail_i.row);
      col_match[e] = (entry_q[e].phys[ColWidth-1:0] == fail_i.col);
      if (valid_q[e] && row_match[e] && col_match[e]) begin
        listed_bits = listed_bits | entry_bits[e];
      end
    end
    for (int k = 0; k < SparesPerKind; k++) begin
      if (spares_q.row_en[k] && (spares_q.row[k] == fail_i.row)) begin
        row_covered = 1'b1;
      end
      if (spares_q.col_en[k] && (spares_q.col[k][ColWidth-1:0] == fail_i.col)) begin
        covered_bits = covered_bits |
            (SramDataWidth'(1) << spares_q.col[k][PhysColWidth-1:ColWidth]);
      end
    end
    fresh = row_covered ? '0 : (fail_i.bits & ~listed_bits & ~covered_bits);
  end

  // The word ahead is still being applied, so its row and column are compared
  // here and its effect is folded in by the update stage.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_row_q   <= '0;
      word_col_q   <= '0;
      fresh_q      <= '0;
      row_match_q  <= '0;
      col_match_q  <= '0;
      same_row_q   <= 1'b0;
      same_col_q   <= 1'b0;
    end else if (clear_i) begin
      word_valid_q <= 1'b0;
    end else begin
      word_valid_q <= fail_valid_i && collect_i;
      if (fail_valid_i && collect_i) begin
        word_row_q  <= fail_i.row;
        word_col_q  <= fail_i.col;
        fresh_q     <= fresh;
        row_match_q <= row_match;
        col_match_q <= col_match;
        same_row_q  <= (fail_i.row == word_row_q);
        same_col_q  <= (fail_i.col == word_col_q);
      end
    end
  end

  // ==========================================================================
  // Update stage
  // ==========================================================================

  // Last applied word
  logic last_row_q, last_row_d;
  logic [SramDataWidth-1:0] last_fresh_q, last_fresh_d;
  logic [SramDataWidth-1:0] last_col_q, last_col_d;

  logic [SramDataWidth-1:0] fresh_now;
  logic [      Entries-1:0] row_hit;
  logic [      Entries-1:0] col_hit;
  logic [SramDataWidth-1:0] col_one;
  logic [SramDataWidth-1:0] col_two;
  logic                     row_one;
  logic                     row_two;
  logic [              2:0] fresh_count;

  always_comb begin
    fresh_now = fresh_q;
    if (same_col_q) begin
      fresh_now = fresh_now & ~(same_row_q ? last_fresh_q : last_col_q);
    end
    if ((same_row_q && last_row_q) || !word_valid_q || unrepairable_q) begin
      fresh_now = '0;
    end
  end

  // Slots just written
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      row_hit[e] = valid_q[e] && (just_q[e] ? same_row_q : row_match_q[e]);
      col_hit[e] = valid_q[e] && (just_q[e] ? same_col_q : col_match_q[e]);
    end
  end

  // Listed fails on row
  always_comb begin
    row_one = |row_hit;
    row_two = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      for (int j = i + 1; j < Entries; j++) begin
        row_two = row_two | (row_hit[i] && row_hit[j]);
      end
    end
  end

  // Listed fails per column
  logic [SramDataWidth-1:0] pair_one[Entries/2];
  logic [SramDataWidth-1:0] pair_two[Entries/2];
  logic [SramDataWidth-1:0] quad_one[Entries/4];
  logic [SramDataWidth-1:0] quad_two[Entries/4];

  always_comb begin
    for (int p = 0; p < Entries / 2; p++) begin
      logic [SramDataWidth-1:0] low;
      logic [SramDataWidth-1:0] high;
      low         = col_hit[2*p] ? entry_bits[2*p] : '0;
      high        = col_hit[2*p+1] ? entry_bits[2*p+1] : '0;
      pair_one[p] = low | high;
      pair_two[p] = low & high;
    end
    for (int q = 0; q < Entries / 4; q++) begin
      quad_one[q] = pair_one[2*q] | pair_one[2*q+1];
      quad_two[q] = pair_two[2*q] | pair_two[2*q+1] | (pair_one[2*q] & pair_one[2*q+1]);
    end
    col_one = quad_one[0] | quad_one[1];
    col_two = quad_two[0] | quad_two[1] | (quad_one[0] & quad_one[1]);
  end

  // ==========================================================================
  // Must-repair decisions
  // ==========================================================================

  logic [SparesPerKind-1:0] row_used;
  logic [SparesPerKind-1:0] col_used;
  logic [SparesPerKind-1:0] row_taken;
  logic [SparesPerKind-1:0] col_taken;
  logic                     rows_none;
  logic                     rows_two;
  logic                     cols_none;
  logic                     cols_two;
  logic                     row_must;
  logic [SramDataWidth-1:0] col_need;
  logic [SramDataWidth-1:0] insert_bits;
  logic [SramDataWidth-1:0] col_first;
  logic [SramDataWidth-1:0] col_second;
  logic [SramDataWidth-1:0] insert_first;
  logic [SramDataWidth-1:0] insert_second;
  logic [              2:0] insert_count;
  logic [      Entries-1:0] slot_first;
  logic [      Entries-1:0] slot_second;
  logic                     slot_one;
  logic                     slot_two;
  logic                     overflow;
  logic [      Entries-1:0] col_drop;

  assign row_used = used_i[SparesPerKind-1:0];
  assign col_used = used_i[SpareBits-1:SparesPerKind];
  assign row_taken = row_used | spares_q.row_en;
  assign col_taken = col_used | spares_q.col_en;
  assign rows_none = &row_taken;
  assign rows_two = ~|row_taken;
  assign cols_none = &col_taken;
  assign cols_two = ~|col_taken;

  assign fresh_count = count_flags(fresh_now);

  // Row needs too many columns
  always_comb begin
    if (cols_none) begin
      row_must = fresh_count[0];
    end else if (!cols_two) begin
      row_must = fresh_count[1] || (fresh_count[0] && row_one);
    end else begin
      row_must = fresh_count[2] || (fresh_count[1] && row_one) || (fresh_count[0] && row_two);
    end
  end

  // Column reaches rows left
  always_comb begin
    if (rows_none) begin
      col_need = fresh_now;
    end else if (!rows_two) begin
      col_need = fresh_now & col_one;
    end else begin
      col_need = fresh_now & col_two;
    end
  end

  assign insert_bits   = fresh_now & ~col_need;
  assign insert_count  = count_flags(insert_bits);
  assign col_first     = lowest_bit(col_need);
  assign col_second    = second_bit(col_need);
  assign insert_first  = lowest_bit(insert_bits);
  assign insert_second = second_bit(insert_bits);

  // Slots freed by this word's column spares are left for the next word. This
  // never turns a repairable map away.
  always_comb begin
    logic seen;
    logic seen_two;
    seen        = 1'b0;
    seen_two    = 1'b0;
    slot_first  = '0;
    slot_second = '0;
    for (int e = 0; e < Entries; e++) begin
      if (!valid_q[e]) begin
        slot_first[e]  = !seen;
        slot_second[e] = seen && !seen_two;
        seen_two       = seen_two | seen;
        seen           = 1'b1;
      end
    end
    slot_one = seen;
    slot_two = seen_two;
  end

  assign overflow = (insert_count[0] && !slot_one) || (insert_count[1] && !slot_two);

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      col_drop[e] = col_hit[e] && ((entry_bits[e] & col_need) != '0);
    end
  end

  // ==========================================================================
  // List and spare update
  // ==========================================================================

  always_comb begin
    valid_d        = valid_q;
    entry_d        = entry_q;
    spares_d       = spares_q;
    unrepairable_d = unrepairable_q;
    just_d         = '0;
    last_row_d     = 1'b0;
    last_fresh_d   = '0;
    last_col_d     = '0;

    if (fresh_count[0]) begin
      if (row_must) begin
        if (rows_none) begin
          unrepairable_d = 1'b1;
        end else begin
          last_row_d = 1'b1;
          valid_d    = valid_q & ~row_hit;
          if (!row_taken[0]) begin
            spares_d.row_en[0] = 1'b1;
            spares_d.row[0]    = word_row_q;
          end else begin
            spares_d.row_en[1] = 1'b1;
            spares_d.row[1]    = word_row_q;
          end
        end
      end else if (overflow) begin
        unrepairable_d = 1'b1;
      end else begin
        last_fresh_d = fresh_now;
        last_col_d   = col_need;

        // Column spares, lowest first
        if (col_need != '0) begin
          if (!col_taken[0]) begin
            spares_d.col_en[0] = 1'b1;
            spares_d.col[0]    = {bit_index(col_first), word_col_q};
            if (col_second != '0) begin
              spares_d.col_en[1] = 1'b1;
              spares_d.col[1]    = {bit_index(col_second), word_col_q};
            end
          end else begin
            spares_d.col_en[1] = 1'b1;
            spares_d.col[1]    = {bit_index(col_first), word_col_q};
          end
        end
        valid_d = valid_q & ~col_drop;

        // New fails into free slots
        for (int e = 0; e < Entries; e++) begin
          if (slot_first[e] && insert_count[0]) begin
            valid_d[e]      = 1'b1;
            just_d[e]       = 1'b1;
            entry_d[e].row  = word_row_q;
            entry_d[e].phys = {bit_index(insert_first), word_col_q};
          end
          if (slot_second[e] && insert_count[1]) begin
            valid_d[e]      = 1'b1;
            just_d[e]       = 1'b1;
            entry_d[e].row  = word_row_q;
            entry_d[e].phys = {bit_index(insert_second), word_col_q};
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q        <= '0;
      entry_q        <= '0;
      just_q         <= '0;
      spares_q       <= '0;
      unrepairable_q <= 1'b0;
      last_row_q     <= 1'b0;
      last_fresh_q   <= '0;
      last_col_q     <= '0;
    end else if (clear_i) begin
      valid_q        <= '0;
      just_q         <= '0;
      spares_q       <= '0;
      unrepairable_q <= 1'b0;
      last_row_q     <= 1'b0;
      last_fresh_q   <= '0;
      last_col_q     <= '0;
    end else begin
      valid_q        <= valid_d;
      entry_q        <= entry_d;
      just_q         <= just_d;
      spares_q       <= spares_d;
      unrepairable_q <= unrepairable_d;
      last_row_q     <= last_row_d;
      last_fresh_q   <= last_fresh_d;
      last_col_q     <= last_col_d;
    end
  end

  logic unused_fields;
  assign unused_fields  = ^{fail_i.sram, insert_count[2]};

  assign list_valid_o   = valid_q;
  assign list_o         = entry_q;
  assign spares_o       = spares_q;
  assign unrepairable_o = unrepairable_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  function automatic logic cell_covered(bira_spares_t spares, bira_cell_t fail_cell);
    logic hit;
    hit = 1'b0;
    for (int k = 0; k < SparesPerKind; k++) begin
      hit = hit || (spares.row_en[k] && (spares.row[k] == fail_cell.row));
      hit = hit || (spares.col_en[k] && (spares.col[k] == fail_cell.phys));
    end
    return hit;
  endfunction

  function automatic logic list_clean(logic [Entries-1:0] valid, bira_cell_t [Entries-1:0] cells,
                                      bira_spares_t spares);
    logic clean;
    clean = 1'b1;
    for (int i = 0; i < Entries; i++) begin
      if (valid[i]) begin
        clean = clean && !cell_covered(spares, cells[i]);
        for (int j = i + 1; j < Entries; j++) begin
          clean = clean && !(valid[j] && (cells[j] == cells[i]));
        end
      end
    end
    return clean;
  endfunction

  `HW_ASSERT(BiraListInsertFree_A, (just_d & valid_q) == '0)
  `HW_ASSERT(BiraListBound_A, $countones(just_d) <= $countones(~valid_q))
  `HW_ASSERT(BiraListCellsPerWord_A, fresh_count[0] && !row_must |-> !fresh_count[2])
  `HW_ASSERT(BiraListClean_A, list_clean(valid_q, entry_q, spares_q))
  `HW_ASSERT(BiraListSparesFree_A,
             ((spares_q.row_en & row_used) | (spares_q.col_en & col_used)) == '0)
  `HW_ASSERT(BiraListFrozen_A, unrepairable_q && !clear_i |=> $stable(valid_q) && $stable(spares_q))
  `HW_ASSERT_KNOWN(BiraListValidKnown_A, valid_q)

endmodule
