// ============================================================================
// hw_sram_pkg.sv  SRAM cell array with defects and spares
// ============================================================================

package hw_sram_pkg;

  import hw_pkg::*;
  import hw_ref_pkg::*;

  // Cells of one SRAM behind its wrapper. The cluster model owns the test bus,
  // the read pipeline and the repair chain, and sets the active repair word.
  class hw_sram_cells;

    int unsigned                      index;
    int unsigned                      max_defects;
    repair_word_t                     repair;
    sram_defect_t                     defects     [           $];
    int unsigned                      reads;
    int unsigned                      writes;

    // Main array, spare rows and spare columns. A main word takes a random
    // value at its first use after power-up, so that a large build does not
    // fill every array at each power-up.
    logic         [SramDataWidth-1:0] main_q      [SramMaxWords];
    int unsigned                      main_epoch  [SramMaxWords];
    int unsigned                      epoch;
    logic         [SramDataWidth-1:0] spare_row_q [   SpareRows] [SramMaxCols];
    logic                             spare_col_q [   SpareCols] [SramMaxRows];

    function new(int unsigned index, int unsigned max_defects);
      this.index       = index;
      this.max_defects = max_defects;
      repair           = '0;
      reads            = 0;
      writes           = 0;
      epoch            = 0;
      power_loss();
    endfunction

    // ========================================================================
    // Power and defects
    // ========================================================================

    // Contents are random after power-up
    function void power_loss();
      epoch++;
      foreach (spare_row_q[s, c]) spare_row_q[s][c] = $urandom;
      foreach (spare_col_q[s, r]) spare_col_q[s][r] = 1'($urandom);
      settle_defect_cells();
    endfunction

    function bit add_defect(sram_defect_t defect);
      if (defects.size() >= max_defects) return 1'b0;
      defects.push_back(defect);
      settle_defect_cells();
      return 1'b1;
    endfunction

    function void clear_defects();
      defects.delete();
    endfunction

    // A cell named by a defect is set to 0 when the defect list changes and
    // at power-up, so that transition and coupling faults start from a known
    // value
    function void settle_defect_cells();
      int unsigned address;
      foreach (defects[i]) begin
        address = defects[i].row * SramMaxCols + defects[i].col;
        touch(address);
        main_q[address][defects[i].bit_index] = 1'b0;
        if (defects[i].kind == DEFECT_CF) begin
          address = defects[i].aggr_row * SramMaxCols + defects[i].aggr_col;
          touch(address);
          main_q[address][defects[i].aggr_bit] = 1'b0;
        end
      end
    endfunction

    // ========================================================================
    // Cell access
    // ========================================================================

    function void touch(int unsigned address);
      if (main_epoch[address] != epoch) begin
        main_q[address]     = $urandom;
        main_epoch[address] = epoch;
      end
    endfunction

    function int spare_row_of(int unsigned row);
      if (repair.row0_en && repair.row0 == RowWidth'(row)) return 0;
      if (repair.row1_en && repair.row1 == RowWidth'(row)) return 1;
      return -1;
    endfunction

    // Bits of word column col that a spare column serves
    function logic [SramDataWidth-1:0] spare_col_mask(int unsigned col, int spare);
      logic                    enable;
      logic [PhysColWidth-1:0] phys;
      enable = (spare == 0) ? repair.col0_en : repair.col1_en;
      phys   = (spare == 0) ? repair.col0 : repair.col1;
      if (!enable || phys[ColWidth-1:0] != ColWidth'(col)) return '0;
      return SramDataWidth'(1) << phys[PhysColWidth-1:ColWidth];
    endfunction

    function bit defect_at(int i, int unsigned row, int unsigned col);
      return defects[i].row == RowWidth'(row) && defects[i].col == ColWidth'(col);
    endfunction

    // Main-array word as the cells show it, stuck-at defects included. The
    // list is walked backwards so that the first stuck-at of a cell wins.
    function logic [SramDataWidth-1:0] main_word(int unsigned row, int unsigned col);
      logic        [SramDataWidth-1:0] word;
      int unsigned                     address;
      address = row * SramMaxCols + col;
      touch(address);
      word = main_q[address];
      for (int i = defects.size() - 1; i >= 0; i--) begin
        if (defect_at(i, row, col)) begin
          if (defects[i].kind == DEFECT_SA0) word[defects[i].bit_index] = 1'b0;
          if (defects[i].kind == DEFECT_SA1) word[defects[i].bit_index] = 1'b1;
        end
      end
      return word;
    endfunction

    // A spare row serves the whole word; otherwise spare columns serve single bits
    function logic [SramDataWidth-1:0] read_word(int unsigned row, int unsigned col);
      logic [SramDataWidth-1:0] word;
      int                       spare;
      reads++;
      spare = spare_row_of(row);
      if (spare >= 0) return spare_row_q[spare][col];
      word = main_word(row, col);
      for (int s = 0; s < SpareCols; s++) begin
        if (spare_col_mask(col, s) != '0) begin
          word = (word & ~spare_col_mask(col, s)) |
              ({SramDataWidth{spare_col_q[s][row]}} & spare_col_mask(col, s));
        end
      end
      return word;
    endfunction

    // Transition faults block the write of a cell. A coupling fault acts after
    // the whole word is written, and only for aggressors in the main array.
    function void write_word(int unsigned row, int unsigned col, logic [SramDataWidth-1:0] data);
      logic        [SramDataWidth-1:0] shown_old;
      logic        [SramDataWidth-1:0] shown_new;
      logic        [SramDataWidth-1:0] stored;
      logic        [SramDataWidth-1:0] in_main;
      int                              spare;
      int unsigned                     address;

      writes++;
      address = row * SramMaxCols + col;
      spare   = spare_row_of(row);
      if (spare >= 0) begin
        spare_row_q[spare][col] = data;
        return;
      end

      in_main = '1;
      for (int s = 0; s < SpareCols; s++) begin
        if (spare_col_mask(col, s) != '0) begin
          spare_col_q[s][row] = |(data & spare_col_mask(col, s));
          in_main &= ~spare_col_mask(col, s);
        end
      end

      shown_old       = main_word(row, col);
      stored          = main_q[address];
      main_q[address] = (stored & ~in_main) | (data & in_main);
      foreach (defects[i]) begin
        int unsigned b;
        if (!defect_at(i, row, col)) continue;
        b = defects[i].bit_index;
        if (defects[i].kind == DEFECT_NO_RISE && !stored[b]) main_q[address][b] = 1'b0;
        if (defects[i].kind == DEFECT_NO_FALL && stored[b]) main_q[address][b] = 1'b1;
      end
      shown_new = main_word(row, col);

      foreach (defects[i]) begin
        logic        fire;
        int unsigned victim;
        int unsigned aggressor_bit;
        if (defects[i].kind != DEFECT_CF) continue;
        if (defects[i].aggr_row != RowWidth'(row) || defects[i].aggr_col != ColWidth'(col)) begin
          continue;
        end
        aggressor_bit = defects[i].aggr_bit;
        if (!in_main[aggressor_bit]) continue;
        unique case (defects[i].trigger)
          CF_ON_RISE: fire = !shown_old[aggressor_bit] && shown_new[aggressor_bit];
          CF_ON_FALL: fire = shown_old[aggressor_bit] && !shown_new[aggressor_bit];
          CF_ON_FLIP: fire = shown_old[aggressor_bit] != shown_new[aggressor_bit];
          default:    fire = 1'b1;
        endcase
        if (!fire) continue;
        victim = defects[i].row * SramMaxCols + defects[i].col;
        touch(victim);
        unique case (defects[i].effect)
          CF_INVERT: main_q[victim][defects[i].bit_index] = !main_q[victim][defects[i].bit_index];
          CF_FORCE0: main_q[victim][defects[i].bit_index] = 1'b0;
          default:   main_q[victim][defects[i].bit_index] = 1'b1;
        endcase
      end
    endfunction

    // ========================================================================
    // Testbench access
    // ========================================================================

    function logic [SramDataWidth-1:0] peek(int unsigned row, int unsigned col);
      logic [SramDataWidth-1:0] word;
      word = read_word(row, col);
      reads--;
      return word;
    endfunction

    function void poke(int unsigned row, int unsigned col, logic [SramDataWidth-1:0] data);
      touch(row * SramMaxCols + col);
      main_q[row*SramMaxCols+col] = data;
    endfunction

  endclass

endpackage
