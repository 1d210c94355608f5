// ============================================================================
// hw_bira_pkg.sv  Redundancy analyser types and sizes
// ============================================================================

package hw_bira_pkg;

  import hw_pkg::*;

  localparam int unsigned SpareBits = 2 * SparesPerKind;
  localparam int unsigned SlotWidth = $clog2(BiraFailEntries);
  localparam int unsigned BitIndexWidth = $clog2(SramDataWidth);
  localparam int unsigned SpareCountWidth = $clog2(SparesPerKind + 1);
  localparam int unsigned SpareIndexWidth = $clog2(SparesPerKind);

  // One choice bit per spare
  localparam int unsigned Choices = SpareBits;
  localparam int unsigned ChoiceCountWidth = $clog2(Choices + 1);
  localparam int unsigned Lanes = 1 << Choices;
  localparam int unsigned LaneWidth = Choices;

  // Search end to offer
  localparam int unsigned HoldCycles = 3;
  localparam int unsigned HoldWidth = $clog2(HoldCycles);

  // Failing cell
  typedef struct packed {
    logic [RowWidth-1:0]     row;
    logic [PhysColWidth-1:0] phys;
  } bira_cell_t;

  // Must-repair spares by index
  typedef struct packed {
    logic [SparesPerKind-1:0]                   row_en;
    logic [SparesPerKind-1:0][RowWidth-1:0]     row;
    logic [SparesPerKind-1:0]                   col_en;
    logic [SparesPerKind-1:0][PhysColWidth-1:0] col;
  } bira_spares_t;

  typedef enum logic [2:0] {
    BIRA_IDLE    = 3'd0,
    BIRA_COLLECT = 3'd1,
    BIRA_SEARCH  = 3'd2,
    BIRA_HOLD    = 3'd3,
    BIRA_WAIT    = 3'd4,
    BIRA_OFFER   = 3'd5
  } bira_state_e;

  // ==========================================================================
  // Bit-vector helpers
  // ==========================================================================

  // Lowest set bit
  function automatic logic [SramDataWidth-1:0] lowest_bit(logic [SramDataWidth-1:0] value);
    logic [SramDataWidth-1:0] below;
    below = value << 1;
    for (int unsigned s = 1; s < SramDataWidth; s <<= 1) begin
      below = below | (below << s);
    end
    return value & ~below;
  endfunction

  // Second lowest set bit
  function automatic logic [SramDataWidth-1:0] second_bit(logic [SramDataWidth-1:0] value);
    logic [SramDataWidth-1:0] one;
    logic [SramDataWidth-1:0] two;
    one = value;
    two = '0;
    for (int unsigned s = 1; s < SramDataWidth; s <<= 1) begin
      two = two | (two << s) | (one & (one << s));
      one = one | (one << s);
    end
    return value & (one << 1) & ~(two << 1);
  endfunction

  // One, two, three set
  function automatic logic [2:0] count_flags(logic [SramDataWidth-1:0] value);
    logic [SramDataWidth-1:0] one;
    logic [SramDataWidth-1:0] two;
    logic [SramDataWidth-1:0] three;
    one   = value;
    two   = '0;
    three = '0;
    for (int unsigned s = SramDataWidth / 2; s >= 1; s >>= 1) begin
      three = three | (three >> s) | (two & (one >> s)) | (one & (two >> s));
      two   = two | (two >> s) | (one & (one >> s));
      one   = one | (one >> s);
    end
    return {three[0], two[0], one[0]};
  endfunction

  function automatic logic [BitIndexWidth-1:0] bit_index(logic [SramDataWidth-1:0] onehot);
    logic [BitIndexWidth-1:0] index;
    index = '0;
    for (int unsigned b = 0; b < SramDataWidth; b++) begin
      if (onehot[b]) begin
        index = index | BitIndexWidth'(b);
      end
    end
    return index;
  endfunction

endpackage
