// ============================================================================
// hw_ref_march.svh  March expectation over a behavioural SRAM
// ============================================================================

// ==========================================================================
// SRAM defects
// ==========================================================================

typedef enum logic [2:0] {
  DEFECT_NONE    = 3'd0,
  DEFECT_SA0     = 3'd1,
  DEFECT_SA1     = 3'd2,
  DEFECT_NO_RISE = 3'd3,
  DEFECT_NO_FALL = 3'd4,
  DEFECT_CF      = 3'd5
} sram_defect_kind_e;

// Aggressor event that fires a coupling fault
typedef enum logic [1:0] {
  CF_ON_RISE  = 2'd0,
  CF_ON_FALL  = 2'd1,
  CF_ON_FLIP  = 2'd2,
  CF_ON_WRITE = 2'd3
} cf_trigger_e;

// Effect on the victim
typedef enum logic [1:0] {
  CF_INVERT = 2'd0,
  CF_FORCE0 = 2'd1,
  CF_FORCE1 = 2'd2
} cf_effect_e;

// One defective main-array cell; the aggressor fields are used by DEFECT_CF only
typedef struct packed {
  sram_defect_kind_e    kind;
  logic [RowWidth-1:0]  row;
  logic [ColWidth-1:0]  col;
  logic [BitWidth-1:0]  bit_index;
  logic [RowWidth-1:0]  aggr_row;
  logic [ColWidth-1:0]  aggr_col;
  logic [BitWidth-1:0]  aggr_bit;
  cf_trigger_e          trigger;
  cf_effect_e           effect;
} sram_defect_t;

localparam int unsigned SramMaxRows  = 1024;
localparam int unsigned SramMaxCols  = 8;
localparam int unsigned SramMaxWords = SramMaxRows * SramMaxCols;
localparam int unsigned SpareRows    = 2;
localparam int unsigned SpareCols    = 2;
localparam int unsigned MarchElements = 16;

function automatic sram_defect_t make_cell_defect(sram_defect_kind_e kind, int unsigned row,
                                                  int unsigned col, int unsigned bit_index);
  sram_defect_t defect;
  defect           = '0;
  defect.kind      = kind;
  defect.row       = RowWidth'(row);
  defect.col       = ColWidth'(col);
  defect.bit_index = BitWidth'(bit_index);
  return defect;
endfunction

function automatic sram_defect_t make_coupling(int unsigned aggr_row, int unsigned aggr_col,
                                               int unsigned aggr_bit, int unsigned row,
                                               int unsigned col, int unsigned bit_index,
                                               cf_trigger_e trigger, cf_effect_e effect);
  sram_defect_t defect;
  defect          = make_cell_defect(DEFECT_CF, row, col, bit_index);
  defect.aggr_row = RowWidth'(aggr_row);
  defect.aggr_col = ColWidth'(aggr_col);
  defect.aggr_bit = BitWidth'(aggr_bit);
  defect.trigger  = trigger;
  defect.effect   = effect;
  return defect;
endfunction

// ==========================================================================
// March programs
// ==========================================================================

typedef struct packed {
  logic       valid;
  logic       down;
  logic [1:0] ops_m1;
  logic [7:0] ops;
  logic [1:0] bg;
  logic [1:0] zero;
} march_element_t;

typedef enum logic [1:0] {
  MARCH_OP_R0 = 2'd0,
  MARCH_OP_R1 = 2'd1,
  MARCH_OP_W0 = 2'd2,
  MARCH_OP_W1 = 2'd3
} march_op_e;

typedef enum logic [1:0] {
  BG_SOLID   = 2'd0,
  BG_CHECKER = 2'd1,
  BG_ROW     = 2'd2,
  BG_COLUMN  = 2'd3
} march_bg_e;

function automatic march_element_t march_element(bit down, march_bg_e bg,
                                                 march_op_e op0, march_op_e op1 = MARCH_OP_R0,
                                                 march_op_e op2 = MARCH_OP_R0,
                                                 march_op_e op3 = MARCH_OP_R0,
                                                 int unsigned count = 1);
  march_element_t element;
  element        = '0;
  element.valid  = 1'b1;
  element.down   = down;
  element.ops_m1 = 2'(count - 1);
  element.ops    = {op3, op2, op1, op0};
  element.bg     = bg;
  return element;
endfunction

typedef march_element_t march_program_t[MarchElements];

function automatic void march_builtin(march_algo_e algo, output march_program_t elements);
  foreach (elements[i]) elements[i] = '0;
  if (algo == MARCH_C_MINUS) begin
    elements[0] = march_element(1'b0, BG_SOLID, MARCH_OP_W0);
    elements[1] = march_element(1'b0, BG_SOLID, MARCH_OP_R0, MARCH_OP_W1, .count(2));
    elements[2] = march_element(1'b0, BG_SOLID, MARCH_OP_R1, MARCH_OP_W0, .count(2));
    elements[3] = march_element(1'b1, BG_SOLID, MARCH_OP_R0, MARCH_OP_W1, .count(2));
    elements[4] = march_element(1'b1, BG_SOLID, MARCH_OP_R1, MARCH_OP_W0, .count(2));
    elements[5] = march_element(1'b0, BG_SOLID, MARCH_OP_R0);
  end else if (algo == MARCH_CHECKER) begin
    elements[0] = march_element(1'b0, BG_CHECKER, MARCH_OP_W0);
    elements[1] = march_element(1'b0, BG_CHECKER, MARCH_OP_R0);
    elements[2] = march_element(1'b0, BG_CHECKER, MARCH_OP_W1);
    elements[3] = march_element(1'b0, BG_CHECKER, MARCH_OP_R1);
  end
endfunction

// Data 0 of a word under a background; data 1 is its inverse
function automatic logic [SramDataWidth-1:0] march_background(int unsigned bg, int unsigned row,
                                                              int unsigned col);
  logic [SramDataWidth-1:0] word;
  for (int b = 0; b < SramDataWidth; b++) begin
    case (bg)
      BG_SOLID:   word[b] = 1'b0;
      BG_CHECKER: word[b] = 1'(row) ^ 1'(col) ^ 1'(b);
      BG_ROW:     word[b] = 1'(row);
      default:    word[b] = 1'(col) ^ 1'(b);
    endcase
  end
  return word;
endfunction

// ==========================================================================
// Behavioural SRAM and March run
// ==========================================================================

typedef struct {
  fail_word_t fails[$];
  status_e    status;
  int unsigned count;
  int unsigned reads;
  int unsigned ops;
  bit         unknown_read;
} march_result_t;

class hw_ref_march;

  // Geometry and defects
  int unsigned  sram;
  int unsigned  row_bits;
  int unsigned  col_bits;
  sram_defect_t defects[$];
  repair_word_t repair;

  // Cell state, bit-granular, with a known flag per main cell
  bit main_cell[SramMaxRows][SramMaxCols][SramDataWidth];
  bit main_known[SramMaxRows][SramMaxCols][SramDataWidth];
  bit spare_row_cell[SpareRows][SramMaxCols][SramDataWidth];
  bit spare_row_known[SpareRows][SramMaxCols][SramDataWidth];
  bit spare_col_cell[SpareCols][SramMaxRows];
  bit spare_col_known[SpareCols][SramMaxRows];

  function new();
    sram     = 0;
    row_bits = 0;
    col_bits = 0;
    repair   = '0;
  endfunction

  function void configure(int unsigned sram_index, int unsigned rows_log2, int unsigned cols_log2);
    sram     = sram_index;
    row_bits = rows_log2;
    col_bits = cols_log2;
  endfunction

  function void clear_defects();
    defects.delete();
  endfunction

  // Cells named by a defect hold 0 when the defect is planted and after power-up
  function void add_defect(sram_defect_t defect);
    defects.push_back(defect);
    settle_defect_cells();
  endfunction

  function void settle_defect_cells();
    foreach (defects[i]) begin
      main_cell[defects[i].row][defects[i].col][defects[i].bit_index]  = 1'b0;
      main_known[defects[i].row][defects[i].col][defects[i].bit_index] = 1'b1;
      if (defects[i].kind == DEFECT_CF) begin
        main_cell[defects[i].aggr_row][defects[i].aggr_col][defects[i].aggr_bit]  = 1'b0;
        main_known[defects[i].aggr_row][defects[i].aggr_col][defects[i].aggr_bit] = 1'b1;
      end
    end
  endfunction

  function void set_repair(repair_word_t word);
    repair = word;
  endfunction

  function void forget_contents();
    foreach (main_known[r, c, b]) main_known[r][c][b] = 1'b0;
    foreach (spare_row_known[s, c, b]) spare_row_known[s][c][b] = 1'b0;
    foreach (spare_col_known[s, r]) spare_col_known[s][r] = 1'b0;
    settle_defect_cells();
  endfunction

  // Spare row serving a row, or -1
  function int spare_row_of(int unsigned row);
    if (repair.row0_en && repair.row0 == RowWidth'(row)) return 0;
    if (repair.row1_en && repair.row1 == RowWidth'(row)) return 1;
    return -1;
  endfunction

  // Spare column serving a physical column, or -1
  function int spare_col_of(int unsigned col, int unsigned bit_index);
    logic [PhysColWidth-1:0] phys;
    phys = {BitWidth'(bit_index), ColWidth'(col)};
    if (repair.col0_en && repair.col0 == phys) return 0;
    if (repair.col1_en && repair.col1 == phys) return 1;
    return -1;
  endfunction

  function bit is_defect_at(sram_defect_t defect, int unsigned row, int unsigned col,
                            int unsigned bit_index);
    return defect.row == RowWidth'(row) && defect.col == ColWidth'(col) &&
        defect.bit_index == BitWidth'(bit_index);
  endfunction

  // Stuck-at value of a main cell: 0, 1 or -1 when not stuck
  function int stuck_value(int unsigned row, int unsigned col, int unsigned bit_index);
    foreach (defects[i]) begin
      if (is_defect_at(defects[i], row, col, bit_index)) begin
        if (defects[i].kind == DEFECT_SA0) return 0;
        if (defects[i].kind == DEFECT_SA1) return 1;
      end
    end
    return -1;
  endfunction

  function bit main_read(int unsigned row, int unsigned col, int unsigned bit_index,
                         output bit known);
    int stuck;
    stuck = stuck_value(row, col, bit_index);
    if (stuck >= 0) begin
      known = 1'b1;
      return bit'(stuck);
    end
    known = main_known[row][col][bit_index];
    return main_cell[row][col][bit_index];
  endfunction

  function bit read_bit(int unsigned row, int unsigned col, int unsigned bit_index,
                        output bit known);
    int spare;
    spare = spare_row_of(row);
    if (spare >= 0) begin
      known = spare_row_known[spare][col][bit_index];
      return spare_row_cell[spare][col][bit_index];
    end
    spare = spare_col_of(col, bit_index);
    if (spare >= 0) begin
      known = spare_col_known[spare][row];
      return spare_col_cell[spare][row];
    end
    return main_read(row, col, bit_index, known);
  endfunction

  // Write one word, then fire the coupling faults of the main cells it changed
  function void write_word(int unsigned row, int unsigned col, logic [SramDataWidth-1:0] data);
    bit written[SramDataWidth];
    bit old_value[SramDataWidth];
    bit new_value[SramDataWidth];
    bit known;
    bit value;
    int spare;

    for (int b = 0; b < SramDataWidth; b++) begin
      written[b] = 1'b0;
      spare = spare_row_of(row);
      if (spare >= 0) begin
        spare_row_cell[spare][col][b]  = data[b];
        spare_row_known[spare][col][b] = 1'b1;
        continue;
      end
      spare = spare_col_of(col, b);
      if (spare >= 0) begin
        spare_col_cell[spare][row]  = data[b];
        spare_col_known[spare][row] = 1'b1;
        continue;
      end
      written[b] = 1'b1;
      old_value[b]  = main_read(row, col, b, known);
      value      = data[b];
      foreach (defects[i]) begin
        if (!is_defect_at(defects[i], row, col, b)) continue;
        if (defects[i].kind == DEFECT_NO_RISE && !main_cell[row][col][b] && value) value = 1'b0;
        if (defects[i].kind == DEFECT_NO_FALL && main_cell[row][col][b] && !value) value = 1'b1;
      end
      main_cell[row][col][b]  = value;
      main_known[row][col][b] = 1'b1;
      new_value[b] = main_read(row, col, b, known);
    end

    foreach (defects[i]) begin
      bit fire;
      int unsigned ab;
      if (defects[i].kind != DEFECT_CF) continue;
      if (defects[i].aggr_row != RowWidth'(row) || defects[i].aggr_col != ColWidth'(col)) continue;
      ab = defects[i].aggr_bit;
      if (!written[ab]) continue;
      case (defects[i].trigger)
        CF_ON_RISE: fire = !old_value[ab] && new_value[ab];
        CF_ON_FALL: fire = old_value[ab] && !new_value[ab];
        CF_ON_FLIP: fire = old_value[ab] != new_value[ab];
        default:    fire = 1'b1;
      endcase
      if (!fire) continue;
      case (defects[i].effect)
        CF_INVERT:
        main_cell[defects[i].row][defects[i].col][defects[i].bit_index] =
            !main_cell[defects[i].row][defects[i].col][defects[i].bit_index];
        CF_FORCE0: main_cell[defects[i].row][defects[i].col][defects[i].bit_index] = 1'b0;
        default:   main_cell[defects[i].row][defects[i].col][defects[i].bit_index] = 1'b1;
      endcase
    end
  endfunction

  function logic [SramDataWidth-1:0] read_word(int unsigned row, int unsigned col,
                                               output bit known);
    logic [SramDataWidth-1:0] word;
    bit bit_known;
    known = 1'b1;
    for (int b = 0; b < SramDataWidth; b++) begin
      word[b] = read_bit(row, col, b, bit_known);
      known &= bit_known;
    end
    return word;
  endfunction

  function bit program_empty(march_program_t elements);
    return !elements[0][15];
  endfunction

  // Run a program; failing words come back in the order the reads were issued
  function void run(march_algo_e algo, march_program_t user_elements,
                    output march_result_t result);
    march_program_t elements;
    int unsigned    rows;
    int unsigned    cols;
    int unsigned    words;

    result.fails.delete();
    result.count        = 0;
    result.reads        = 0;
    result.ops          = 0;
    result.unknown_read = 1'b0;
    result.status       = STATUS_OK;

    if (algo == MARCH_PROGRAMMED) elements = user_elements;
    else march_builtin(algo, elements);

    if (row_bits > 10 || (row_bits == 0 && col_bits == 0) || algo == 2'd3 ||
        program_empty(elements)) begin
      result.status = STATUS_ERROR;
      return;
    end

    rows  = 1 << row_bits;
    cols  = 1 << col_bits;
    words = rows * cols;

    foreach (elements[e]) begin
      march_element_t element;
      element = elements[e];
      if (!element.valid) break;
      for (int unsigned step = 0; step < words; step++) begin
        int unsigned address;
        int unsigned row;
        int unsigned col;
        logic [SramDataWidth-1:0] zero_data;
        address   = element.down ? words - 1 - step : step;
        row       = address >> col_bits;
        col       = address & (cols - 1);
        zero_data = march_background(element.bg, row, col);
        for (int unsigned k = 0; k <= element.ops_m1; k++) begin
          march_op_e op;
          op = march_op_e'(element.ops[2*k+:2]);
          result.ops++;
          if (op == MARCH_OP_W0) begin
            write_word(row, col, zero_data);
          end else if (op == MARCH_OP_W1) begin
            write_word(row, col, ~zero_data);
          end else begin
            logic [SramDataWidth-1:0] expected;
            logic [SramDataWidth-1:0] seen;
            bit known;
            expected = (op == MARCH_OP_R1) ? ~zero_data : zero_data;
            seen     = read_word(row, col, known);
            result.reads++;
            if (!known) result.unknown_read = 1'b1;
            if (known && seen != expected) begin
              fail_word_t fail;
              fail.sram = SramWidth'(sram);
              fail.row  = RowWidth'(row);
              fail.col  = ColWidth'(col);
              fail.bits = seen ^ expected;
              result.fails.push_back(fail);
              result.count++;
            end
          end
        end
      end
    end
    result.status = (result.count != 0) ? STATUS_FAIL : STATUS_OK;
  endfunction

  // COMPL info field: failing words, saturating
  static function logic [15:0] compl_info(int unsigned count);
    return (count > 65535) ? 16'hFFFF : 16'(count);
  endfunction

endclass
