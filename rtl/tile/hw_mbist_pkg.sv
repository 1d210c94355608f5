// ============================================================================
// hw_mbist_pkg.sv  MBIST internal types and built-in programs
// ============================================================================

package hw_mbist_pkg;

  import hw_pkg::*;

  localparam int unsigned ProgramElements = 16;
  localparam int unsigned ElementIndexWidth = $clog2(ProgramElements);
  localparam int unsigned ElementWidth = 16;
  localparam int unsigned ElementValidBit = ElementWidth - 1;
  localparam int unsigned MaxOps = 4;
  localparam int unsigned OpIndexWidth = $clog2(MaxOps);
  localparam int unsigned MaxLatency = 4;
  localparam int unsigned MaxRowBits = 10;
  localparam int unsigned LogSlotWidth = $clog2(MbistFailReports);
  localparam int unsigned HeartbeatWidth = $clog2(HeartbeatPeriod);
  localparam int unsigned HoldCycles = 4;

  // A command that waits this many heartbeats for the repair cache ends with BUSY.
  localparam int unsigned WaitBeats = 64;
  localparam int unsigned WaitBeatWidth = $clog2(WaitBeats);

  localparam logic [SramDataWidth-1:0] OddBits = 32'hAAAA_AAAA;

  // 16 elements of 4 reads at 8,192 words stay below 2^20.
  localparam int unsigned FailTotalWidth = 20;

  typedef logic [ProgramElements-1:0][ElementWidth-1:0] march_program_t;

  typedef enum logic [1:0] {
    OP_R0 = 2'd0,
    OP_R1 = 2'd1,
    OP_W0 = 2'd2,
    OP_W1 = 2'd3
  } march_op_e;

  typedef enum logic [1:0] {
    BG_SOLID   = 2'd0,
    BG_CHECKER = 2'd1,
    BG_ROW     = 2'd2,
    BG_COLUMN  = 2'd3
  } march_bg_e;

  // Operation k at ops[k]
  typedef struct packed {
    logic                    valid;
    logic                    down;
    logic [OpIndexWidth-1:0] ops_m1;
    logic [MaxOps-1:0][1:0]  ops;
    march_bg_e               bg;
    logic [1:0]              zero;
  } march_element_t;

  // Read in flight
  typedef struct packed {
    logic                     read;
    logic [RowWidth-1:0]      row;
    logic [ColWidth-1:0]      col;
    logic [SramDataWidth-1:0] expected;
  } mbist_probe_t;

  typedef enum logic [2:0] {
    MBIST_IDLE   = 3'd0,
    MBIST_RUN    = 3'd1,
    MBIST_HOLD   = 3'd2,
    MBIST_REPORT = 3'd3,
    MBIST_SETTLE = 3'd4
  } mbist_state_e;

  // ==========================================================================
  // Built-in programs
  // ==========================================================================

  function automatic march_element_t element(logic down, int unsigned count, march_op_e op0,
                                             march_op_e op1, march_bg_e bg);
    march_element_t entry;
    entry        = '0;
    entry.valid  = 1'b1;
    entry.down   = down;
    entry.ops_m1 = OpIndexWidth'(count - 1);
    entry.ops[0] = op0;
    entry.ops[1] = op1;
    entry.bg     = bg;
    return entry;
  endfunction

  function automatic march_element_t march_c_minus(logic [ElementIndexWidth-1:0] index);
    unique case (index)
      4'd0:    return element(1'b0, 1, OP_W0, OP_R0, BG_SOLID);
      4'd1:    return element(1'b0, 2, OP_R0, OP_W1, BG_SOLID);
      4'd2:    return element(1'b0, 2, OP_R1, OP_W0, BG_SOLID);
      4'd3:    return element(1'b1, 2, OP_R0, OP_W1, BG_SOLID);
      4'd4:    return element(1'b1, 2, OP_R1, OP_W0, BG_SOLID);
      4'd5:    return element(1'b0, 1, OP_R0, OP_R0, BG_SOLID);
      default: return '0;
    endcase
  endfunction

  function automatic march_element_t checkerboard(logic [ElementIndexWidth-1:0] index);
    unique case (index)
      4'd0:    return element(1'b0, 1, OP_W0, OP_R0, BG_CHECKER);
      4'd1:    return element(1'b0, 1, OP_R0, OP_R0, BG_CHECKER);
      4'd2:    return element(1'b0, 1, OP_W1, OP_R0, BG_CHECKER);
      4'd3:    return element(1'b0, 1, OP_R1, OP_R0, BG_CHECKER);
      default: return '0;
    endcase
  endfunction

  // Data background per word
  function automatic logic [SramDataWidth-1:0] background(march_bg_e bg, logic row0, logic col0);
    unique case (bg)
      BG_CHECKER: return OddBits ^ {SramDataWidth{row0 ^ col0}};
      BG_ROW:     return {SramDataWidth{row0}};
      BG_COLUMN:  return OddBits ^ {SramDataWidth{col0}};
      default:    return '0;
    endcase
  endfunction

endpackage
