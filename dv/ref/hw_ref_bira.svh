// ============================================================================
// hw_ref_bira.svh  Exhaustive repair solver and result check
// ============================================================================

// ==========================================================================
// Cells, covers and verdicts
// ==========================================================================

localparam int unsigned BiraPhysCols = 1 << PhysColWidth;

// A failing cell, keyed as row * 256 + physical column
typedef int unsigned bira_cell_key_t;

function automatic bira_cell_key_t bira_key(int unsigned row, int unsigned phys);
  return row * BiraPhysCols + phys;
endfunction

function automatic int unsigned bira_key_row(bira_cell_key_t key);
  return key / BiraPhysCols;
endfunction

function automatic int unsigned bira_key_phys(bira_cell_key_t key);
  return key % BiraPhysCols;
endfunction

// Lines chosen by the solver
typedef struct {
  int unsigned rows[$];
  int unsigned cols[$];
} bira_cover_t;

typedef enum int unsigned {
  BIRA_NO_FAIL_OK,     // no fail, and the result says so
  BIRA_REPAIRED,       // a valid repair
  BIRA_AGREED,         // unrepairable, and the solver agrees
  BIRA_MISS_ALLOWED,   // unrepairable where a repair exists, allowed by the fail-list rule
  BIRA_MISS,           // unrepairable where a repair exists, not allowed by the specification
  BIRA_WRONG           // the result is wrong
} bira_verdict_e;

// How the online phase may be read; the result may miss a repair only if
// one of these readings overflows the fail list
typedef enum int unsigned {
  BIRA_READ_ROW_FIRST,   // current free spares, row check before the column checks
  BIRA_READ_STATIC,      // free spares as at the start of the run
  BIRA_READ_COL_FIRST,   // current free spares, column checks before the row check
  BIRA_READ_PER_CELL     // each failing bit of a word on its own, lowest bit first
} bira_reading_e;

localparam int unsigned BiraReadings = 4;

// ==========================================================================
// Fail map of one run
// ==========================================================================

class hw_ref_bira;

  logic [3:0]     used;
  fail_word_t     words[$];
  bira_cell_key_t cells[$];
  bit             known[bira_cell_key_t];

  function new();
    clear('0);
  endfunction

  function void clear(logic [3:0] spare_used);
    used = spare_used;
    words.delete();
    cells.delete();
    known.delete();
  endfunction

  function void add_word(fail_word_t word);
    words.push_back(word);
    for (int b = 0; b < SramDataWidth; b++) begin
      bira_cell_key_t key;
      if (!word.bits[b]) continue;
      key = bira_key(word.row, {BitWidth'(b), word.col});
      if (known.exists(key)) continue;
      known[key] = 1'b1;
      cells.push_back(key);
    end
  endfunction

  function int unsigned free_rows();
    return 32'(!used[0]) + 32'(!used[1]);
  endfunction

  function int unsigned free_cols();
    return 32'(!used[2]) + 32'(!used[3]);
  endfunction

  // ========================================================================
  // Exact solver
  // ========================================================================

  // Forced lines first: a row with more uncovered cells than the columns
  // left must take a row, and likewise for columns. Afterwards every column
  // holds at most rows-left cells, so at most rows-left * (1 + columns-left)
  // distinct rows remain, and their subsets are enumerated.
  function bit find_repair(output bira_cover_t lines);
    int unsigned rows_left;
    int unsigned cols_left;
    bit          row_taken[int unsigned];
    bit          col_taken[int unsigned];
    bira_cell_key_t rest[$];
    int unsigned rest_rows[$];
    bit          changed;

    lines.rows.delete();
    lines.cols.delete();
    rows_left = free_rows();
    cols_left = free_cols();

    do begin
      int unsigned row_count[int unsigned];
      int unsigned col_count[int unsigned];
      changed = 1'b0;
      foreach (cells[i]) begin
        int unsigned row;
        int unsigned phys;
        row  = bira_key_row(cells[i]);
        phys = bira_key_phys(cells[i]);
        if (row_taken.exists(row) || col_taken.exists(phys)) continue;
        row_count[row] = row_count.exists(row) ? row_count[row] + 1 : 1;
        col_count[phys] = col_count.exists(phys) ? col_count[phys] + 1 : 1;
      end
      foreach (row_count[row]) begin
        if (row_count[row] > cols_left) begin
          if (rows_left == 0) return 1'b0;
          row_taken[row] = 1'b1;
          lines.rows.push_back(row);
          rows_left--;
          changed = 1'b1;
          break;
        end
      end
      if (changed) continue;
      foreach (col_count[phys]) begin
        if (col_count[phys] > rows_left) begin
          if (cols_left == 0) return 1'b0;
          col_taken[phys] = 1'b1;
          lines.cols.push_back(phys);
          cols_left--;
          changed = 1'b1;
          break;
        end
      end
    end while (changed);

    foreach (cells[i]) begin
      int unsigned row;
      row = bira_key_row(cells[i]);
      if (row_taken.exists(row) || col_taken.exists(bira_key_phys(cells[i]))) continue;
      rest.push_back(cells[i]);
      if (!(row inside {rest_rows})) rest_rows.push_back(row);
    end
    if (rest_rows.size() > rows_left * (1 + cols_left)) return 1'b0;

    for (int unsigned subset = 0; subset < (1 << rest_rows.size()); subset++) begin
      int unsigned need_cols[$];
      if ($countones(subset) > rows_left) continue;
      foreach (rest[i]) begin
        int row_index[$];
        int unsigned phys;
        row_index = rest_rows.find_first_index(r) with (r == bira_key_row(rest[i]));
        if (subset[row_index[0]]) continue;
        phys = bira_key_phys(rest[i]);
        if (!(phys inside {need_cols})) need_cols.push_back(phys);
      end
      if (need_cols.size() <= cols_left) begin
        foreach (rest_rows[k]) if (subset[k]) lines.rows.push_back(rest_rows[k]);
        foreach (need_cols[k]) lines.cols.push_back(need_cols[k]);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ========================================================================
  // Online phase of the specification, for the fail-list bound
  // ========================================================================

  // Replays the failing words under one reading of the must-repair rule and
  // returns 1 if the fail list would overflow or a forced line would find
  // no spare. Cells covered by a spare leave the list.
  function bit list_overflows(bira_reading_e reading);
    int unsigned rows_left;
    int unsigned cols_left;
    int unsigned rows_start;
    int unsigned cols_start;
    bit          row_taken[int unsigned];
    bit          col_taken[int unsigned];
    bit          listed[bira_cell_key_t];

    rows_left  = free_rows();
    cols_left  = free_cols();
    rows_start = rows_left;
    cols_start = cols_left;

    foreach (words[w]) begin
      int unsigned groups;
      groups = (reading == BIRA_READ_PER_CELL) ? SramDataWidth : 1;
      for (int g = 0; g < groups; g++) begin
        bira_cell_key_t fresh[$];
        int unsigned    row;
        int unsigned    row_limit;
        int unsigned    col_limit;
        bit             row_forced;

        row = word_row(w);
        for (int b = 0; b < SramDataWidth; b++) begin
          bira_cell_key_t key;
          int unsigned    phys;
          if (!words[w].bits[b]) continue;
          if (reading == BIRA_READ_PER_CELL && b != g) continue;
          phys = {BitWidth'(b), words[w].col};
          key  = bira_key(row, phys);
          if (row_taken.exists(row) || col_taken.exists(phys) || listed.exists(key)) continue;
          fresh.push_back(key);
        end
        if (fresh.size() == 0) continue;

        // Row check, before or after the column checks
        for (int pass = 0; pass < 2; pass++) begin
          bit row_pass;
          row_pass = (reading == BIRA_READ_COL_FIRST) ? (pass == 1) : (pass == 0);
          if (row_pass) begin
            int unsigned count;
            if (fresh.size() == 0) continue;
            col_limit = (reading == BIRA_READ_STATIC) ? cols_start : cols_left;
            count = fresh.size();
            foreach (listed[key]) if (bira_key_row(key) == row) count++;
            if (count > col_limit) begin
              if (rows_left == 0) return 1'b1;
              rows_left--;
              row_taken[row] = 1'b1;
              drop_line(listed, 1'b1, row);
              fresh.delete();
            end
          end else begin
            bira_cell_key_t keep[$];
            foreach (fresh[i]) begin
              int unsigned count;
              int unsigned phys;
              phys = bira_key_phys(fresh[i]);
              if (col_taken.exists(phys)) continue;
              row_limit = (reading == BIRA_READ_STATIC) ? rows_start : rows_left;
              count = 1;
              foreach (listed[key]) if (bira_key_phys(key) == phys) count++;
              if (count > row_limit) begin
                if (cols_left == 0) return 1'b1;
                cols_left--;
                col_taken[phys] = 1'b1;
                drop_line(listed, 1'b0, phys);
              end else begin
                keep.push_back(fresh[i]);
              end
            end
            fresh = keep;
          end
        end

        foreach (fresh[i]) begin
          if (listed.num() >= BiraFailEntries) return 1'b1;
          listed[fresh[i]] = 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Cells of a line leave the list when a spare takes the line
  function void drop_line(ref bit listed[bira_cell_key_t], input bit is_row, int unsigned line);
    bira_cell_key_t gone[$];
    foreach (listed[key]) begin
      if (is_row ? (bira_key_row(key) == line) : (bira_key_phys(key) == line)) gone.push_back(key);
    end
    foreach (gone[i]) listed.delete(gone[i]);
  endfunction

  function int unsigned word_row(int w);
    return words[w].row;
  endfunction

  function bit any_reading_overflows();
    for (int r = 0; r < BiraReadings; r++) begin
      if (list_overflows(bira_reading_e'(r))) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ========================================================================
  // Result check
  // ========================================================================

  // Indices a result may use: the lowest free ones, as many as it takes
  function bit lowest_free(logic [1:0] chosen, logic [1:0] taken);
    logic [1:0] want;
    int unsigned count;
    count = $countones(chosen);
    want  = '0;
    for (int k = 0; k < SparesPerKind; k++) begin
      if (!taken[k] && count > 0) begin
        want[k] = 1'b1;
        count--;
      end
    end
    return chosen == want && count == 0;
  endfunction

  function bira_verdict_e check(bira_result_t result, int unsigned sram, output string reason);
    bira_cover_t lines;
    bit          repairable;
    logic [1:0]  rows_taken;
    logic [1:0]  cols_taken;

    reason     = "";
    rows_taken = used[1:0];
    cols_taken = used[3:2];

    if (result.sram != SramWidth'(sram)) begin
      reason = $sformatf("result names SRAM %0d, the run tested %0d", result.sram, sram);
      return BIRA_WRONG;
    end

    if (cells.size() == 0) begin
      if (result.unrepairable || result.row_en != '0 || result.col_en != '0) begin
        reason = "spares chosen or unrepairable for a run without a fail";
        return BIRA_WRONG;
      end
      return BIRA_NO_FAIL_OK;
    end

    repairable = find_repair(lines);

    if (result.unrepairable) begin
      if (result.row_en != '0 || result.col_en != '0) begin
        reason = "spares chosen in an unrepairable result";
        return BIRA_WRONG;
      end
      if (!repairable) return BIRA_AGREED;
      reason = $sformatf("unrepairable, but rows %p and columns %p repair it", lines.rows,
                         lines.cols);
      return any_reading_overflows() ? BIRA_MISS_ALLOWED : BIRA_MISS;
    end

    if (result.row_en == '0 && result.col_en == '0) begin
      reason = "no spare chosen for a run with fails";
      return BIRA_WRONG;
    end
    if ((result.row_en & rows_taken) != '0 || (result.col_en & cols_taken) != '0) begin
      reason = $sformatf("spare in use chosen: rows %02b columns %02b, taken %04b",
                         result.row_en, result.col_en, used);
      return BIRA_WRONG;
    end
    if (!lowest_free(result.row_en, rows_taken) || !lowest_free(result.col_en, cols_taken)) begin
      reason = $sformatf("not the lowest free spares: rows %02b columns %02b, taken %04b",
                         result.row_en, result.col_en, used);
      return BIRA_WRONG;
    end
    if (result.row_en == 2'b11 && result.row[0] == result.row[1]) begin
      reason = "both spare rows on one row";
      return BIRA_WRONG;
    end
    if (result.col_en == 2'b11 && result.col[0] == result.col[1]) begin
      reason = "both spare columns on one column";
      return BIRA_WRONG;
    end

    foreach (cells[i]) begin
      if (!covered(result, cells[i])) begin
        reason = $sformatf("cell row %0d column %0d (bit %0d col %0d) not covered",
                           bira_key_row(cells[i]), bira_key_phys(cells[i]),
                           bira_key_phys(cells[i]) >> ColWidth,
                           bira_key_phys(cells[i]) % (1 << ColWidth));
        return BIRA_WRONG;
      end
    end

    // A spare is only ever taken for a fail, so each covers one
    for (int k = 0; k < SparesPerKind; k++) begin
      bit row_used;
      bit col_used;
      row_used = 1'b0;
      col_used = 1'b0;
      foreach (cells[i]) begin
        if (bira_key_row(cells[i]) == result.row[k]) row_used = 1'b1;
        if (bira_key_phys(cells[i]) == result.col[k]) col_used = 1'b1;
      end
      if ((result.row_en[k] && !row_used) || (result.col_en[k] && !col_used)) begin
        reason = $sformatf("spare %s %0d covers no fail", result.row_en[k] && !row_used ?
                           "row" : "column", k);
        return BIRA_WRONG;
      end
    end

    if (!repairable) begin
      reason = "solver finds no repair but the result claims one";
      return BIRA_WRONG;
    end
    return BIRA_REPAIRED;
  endfunction

  function bit covered(bira_result_t result, bira_cell_key_t key);
    for (int k = 0; k < SparesPerKind; k++) begin
      if (result.row_en[k] && result.row[k] == RowWidth'(bira_key_row(key))) return 1'b1;
      if (result.col_en[k] && result.col[k] == PhysColWidth'(bira_key_phys(key))) return 1'b1;
    end
    return 1'b0;
  endfunction

  // One line per cell group, for miss reports
  function string describe();
    string text;
    text = $sformatf("spares taken %04b, %0d cells:", used, cells.size());
    foreach (cells[i]) begin
      if (i == 24) begin
        text = {text, $sformatf(" ... (%0d more)", cells.size() - 24)};
        break;
      end
      text = {text, $sformatf(" (%0d,%0d)", bira_key_row(cells[i]), bira_key_phys(cells[i]))};
    end
    return text;
  endfunction

endclass
