// ============================================================================
// hw_sram_model.sv  Test-bus SRAM with defects and repair registers
// ============================================================================

module hw_sram_model
  import hw_pkg::*;
  import hw_ref_pkg::*;
#(
    parameter int unsigned Index      = 0,
    parameter int unsigned MaxDefects = 16
) (
    input  logic                     clk_i,
    input  logic                     pwr_i,
    input  logic [3:0]               row_bits_i,
    input  logic [1:0]               col_bits_i,
    input  logic [2:0]               latency_i,
    input  sram_defect_t             defects_i      [MaxDefects],
    input  int unsigned              defect_epoch_i,
    input  sram_req_t                sram_req_i,
    output logic [SramDataWidth-1:0] rdata_o,
    output logic                     rvalid_o,
    input  logic                     repair_shift_i,
    input  logic                     repair_data_i,
    input  logic                     repair_update_i,
    output logic                     repair_data_o,
    output repair_word_t             repair_active_o
);

  localparam int unsigned MaxLatency = 4;

  // Main array, spare rows and spare columns
  logic [SramDataWidth-1:0] main_q[SramMaxWords];
  logic [SramDataWidth-1:0] spare_row_q[SpareRows][SramMaxCols];
  logic                     spare_col_q[SpareCols][SramMaxRows];

  repair_word_t repair_shift_q;
  repair_word_t repair_active_q;

  logic [SramDataWidth-1:0] read_pipe_q[1:MaxLatency];
  logic                     valid_pipe_q[1:MaxLatency];

  int unsigned reads;
  int unsigned writes;

  // ==========================================================================
  // Cell access
  // ==========================================================================

  function automatic int spare_row_of(int unsigned row);
    if (repair_active_q.row0_en && repair_active_q.row0 == RowWidth'(row)) return 0;
    if (repair_active_q.row1_en && repair_active_q.row1 == RowWidth'(row)) return 1;
    return -1;
  endfunction

  // Bits of word column col that a spare column serves
  function automatic logic [SramDataWidth-1:0] spare_col_mask(int unsigned col, int spare);
    logic                    enable;
    logic [PhysColWidth-1:0] phys;
    enable = (spare == 0) ? repair_active_q.col0_en : repair_active_q.col1_en;
    phys   = (spare == 0) ? repair_active_q.col0 : repair_active_q.col1;
    if (!enable || phys[ColWidth-1:0] != ColWidth'(col)) return '0;
    return SramDataWidth'(1) << phys[PhysColWidth-1:ColWidth];
  endfunction

  function automatic bit defect_at(int i, int unsigned row, int unsigned col);
    return defects_i[i].row == RowWidth'(row) && defects_i[i].col == ColWidth'(col);
  endfunction

  // Main-array word as the cells show it, stuck-at defects included. The
  // list is walked backwards so that the first stuck-at of a cell wins.
  function automatic logic [SramDataWidth-1:0] main_word(int unsigned row, int unsigned col);
    logic [SramDataWidth-1:0] word;
    word = main_q[row*SramMaxCols+col];
    for (int i = MaxDefects - 1; i >= 0; i--) begin
      if (defect_at(i, row, col)) begin
        if (defects_i[i].kind == DEFECT_SA0) word[defects_i[i].bit_index] = 1'b0;
        if (defects_i[i].kind == DEFECT_SA1) word[defects_i[i].bit_index] = 1'b1;
      end
    end
    return word;
  endfunction

  // A spare row serves the whole word; otherwise spare columns serve single bits
  function automatic logic [SramDataWidth-1:0] read_word(int unsigned row, int unsigned col);
    logic [SramDataWidth-1:0] word;
    int spare;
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
  task automatic write_word(int unsigned row, int unsigned col, logic [SramDataWidth-1:0] data);
    logic [SramDataWidth-1:0] shown_old;
    logic [SramDataWidth-1:0] shown_new;
    logic [SramDataWidth-1:0] stored;
    logic [SramDataWidth-1:0] in_main;
    int spare;
    int unsigned address;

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

    shown_old = main_word(row, col);
    stored    = main_q[address];
    main_q[address] = (stored & ~in_main) | (data & in_main);
    for (int i = 0; i < MaxDefects; i++) begin
      int unsigned b;
      if (!defect_at(i, row, col)) continue;
      b = defects_i[i].bit_index;
      if (defects_i[i].kind == DEFECT_NO_RISE && !stored[b]) main_q[address][b] = 1'b0;
      if (defects_i[i].kind == DEFECT_NO_FALL && stored[b]) main_q[address][b] = 1'b1;
    end
    shown_new = main_word(row, col);

    for (int i = 0; i < MaxDefects; i++) begin
      logic fire;
      int unsigned victim;
      int unsigned aggressor_bit;
      if (defects_i[i].kind != DEFECT_CF) continue;
      if (defects_i[i].aggr_row != RowWidth'(row) || defects_i[i].aggr_col != ColWidth'(col)) begin
        continue;
      end
      aggressor_bit = defects_i[i].aggr_bit;
      if (!in_main[aggressor_bit]) continue;
      unique case (defects_i[i].trigger)
        CF_ON_RISE: fire = !shown_old[aggressor_bit] && shown_new[aggressor_bit];
        CF_ON_FALL: fire = shown_old[aggressor_bit] && !shown_new[aggressor_bit];
        CF_ON_FLIP: fire = shown_old[aggressor_bit] != shown_new[aggressor_bit];
        default:    fire = 1'b1;
      endcase
      if (!fire) continue;
      victim = defects_i[i].row * SramMaxCols + defects_i[i].col;
      unique case (defects_i[i].effect)
        CF_INVERT: main_q[victim][defects_i[i].bit_index] = !main_q[victim][defects_i[i].bit_index];
        CF_FORCE0: main_q[victim][defects_i[i].bit_index] = 1'b0;
        default:   main_q[victim][defects_i[i].bit_index] = 1'b1;
      endcase
    end
  endtask

  // ==========================================================================
  // Power
  // ==========================================================================

  // A cell named by a defect is set to 0 when the defect list changes and at
  // power-up, so that transition and coupling faults start from a known value
  task automatic settle_defect_cells();
    for (int i = 0; i < MaxDefects; i++) begin
      if (defects_i[i].kind == DEFECT_NONE) continue;
      main_q[defects_i[i].row*SramMaxCols+defects_i[i].col][defects_i[i].bit_index] = 1'b0;
      if (defects_i[i].kind == DEFECT_CF) begin
        main_q[defects_i[i].aggr_row*SramMaxCols+defects_i[i].aggr_col][defects_i[i].aggr_bit] =
            1'b0;
      end
    end
  endtask

  // Contents are random after power-up; the repair registers clear at the next edge
  task automatic drop_state();
    foreach (main_q[i]) main_q[i] = $urandom;
    foreach (spare_row_q[s, c]) spare_row_q[s][c] = $urandom;
    foreach (spare_col_q[s, r]) spare_col_q[s][r] = 1'($urandom);
    settle_defect_cells();
  endtask

  initial begin
    drop_state();
    repair_shift_q  = '0;
    repair_active_q = '0;
    foreach (valid_pipe_q[i]) valid_pipe_q[i] = 1'b0;
  end

  always @(negedge pwr_i) drop_state();

  always @(defect_epoch_i) settle_defect_cells();

  // ==========================================================================
  // Test bus
  // ==========================================================================

  logic selected;
  assign selected = pwr_i && sram_req_i.req && sram_req_i.sram == SramWidth'(Index);

  always @(posedge clk_i) begin
    logic [SramDataWidth-1:0] data;
    logic                     valid;
    data  = $urandom;
    valid = 1'b0;
    if (selected) begin
      if (32'(sram_req_i.row) >= (32'd1 << row_bits_i) ||
          32'(sram_req_i.col) >= (32'd1 << col_bits_i)) begin
        $error("sram %0d: access to row %0d col %0d outside %0d x %0d", Index, sram_req_i.row,
               sram_req_i.col, 1 << row_bits_i, 1 << col_bits_i);
      end
      if (sram_req_i.write) begin
        write_word(sram_req_i.row, sram_req_i.col, sram_req_i.wdata);
        writes++;
      end else begin
        data  = read_word(sram_req_i.row, sram_req_i.col);
        valid = 1'b1;
        reads++;
      end
    end
    for (int i = MaxLatency; i > 1; i--) begin
      read_pipe_q[i]  <= read_pipe_q[i-1];
      valid_pipe_q[i] <= valid_pipe_q[i-1];
    end
    read_pipe_q[1]  <= data;
    valid_pipe_q[1] <= valid && pwr_i;
  end

  always_comb begin
    int latency;
    latency = (latency_i < 1) ? 1 : (latency_i > MaxLatency) ? MaxLatency : int'(latency_i);
    rdata_o  = pwr_i ? read_pipe_q[latency] : '0;
    rvalid_o = pwr_i && valid_pipe_q[latency];
  end

  // ==========================================================================
  // Repair registers
  // ==========================================================================

  always @(posedge clk_i) begin
    if (!pwr_i) begin
      repair_shift_q  <= '0;
      repair_active_q <= '0;
    end else begin
      if (repair_shift_i) begin
        repair_shift_q <= {repair_shift_q[RepairWordWidth-2:0], repair_data_i};
      end
      if (repair_update_i) begin
        repair_active_q <= repair_shift_q;
      end
    end
  end

  assign repair_data_o   = pwr_i ? repair_shift_q[RepairWordWidth-1] : 1'b0;
  assign repair_active_o = repair_active_q;

  // ==========================================================================
  // Testbench access
  // ==========================================================================

  function automatic logic [SramDataWidth-1:0] peek(int unsigned row, int unsigned col);
    return read_word(row, col);
  endfunction

  task automatic poke(int unsigned row, int unsigned col, logic [SramDataWidth-1:0] data);
    main_q[row*SramMaxCols+col] = data;
  endtask

  task automatic reset_counts();
    reads  = 0;
    writes = 0;
  endtask

endmodule
