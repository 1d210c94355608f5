// ============================================================================
// hw_lrc_chain.sv  Repair chain loader of the local repair cache
// ============================================================================

module hw_lrc_chain
  import hw_pkg::*;
  import hw_reg_pkg::*;
  import hw_lrc_pkg::*;
#(
    parameter int unsigned Srams = SmallSrams
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  lrc_entry_t  [     LrcEntries-1:0] entries_i,
    input  logic                              pwr_ok_i,
    // Held during MBIST runs
    input  logic                              hold_i,
    // Load requests
    input  logic                              load_req_i,
    input  logic                              reload_i,
    output logic                              reload_ok_o,
    output logic                              reload_aborted_o,
    // Cluster repair chain
    output repair_req_t                       repair_req_o,
    input  logic                              repair_data_i,
    // Load status
    output logic                              loaded_o,
    output logic                              busy_o,
    output logic        [ChainCountWidth-1:0] loads_o,
    output logic        [ChainCountWidth-1:0] ones_o
);

  `include "hw_assert.svh"

  localparam int unsigned LoadBits = Srams * RepairWordWidth;
  localparam int unsigned LoadBitsWidth = $clog2(LoadBits + 1);
  localparam int unsigned FillWidth = $clog2(ChainFillCycles);
  localparam logic [ChainBitWidth-1:0] LastBit = ChainBitWidth'(RepairWordWidth - 1);
  localparam logic [SramWidth-1:0] FirstSram = SramWidth'(Srams - 1);

  // ==========================================================================
  // Load control
  // ==========================================================================

  lrc_chain_state_e state_q, state_d;
  logic pwr_ok_q;
  logic rise;
  logic start;
  logic abort;
  logic complete;
  logic running;
  logic pending_q;
  logic loaded_q;
  logic [FillWidth-1:0] fill_q;
  logic [SramWidth-1:0] build_index_q;
  logic [ChainBitWidth-1:0] bit_q;
  logic [LoadBitsWidth-1:0] shifts_q;
  logic last_shift;
  logic word_end;
  logic shift_q;
  logic update_q;
  repair_word_t chain_word_q;
  repair_word_t next_word_q;

  // Power that is good in the first cycle after reset counts as a rise.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pwr_ok_q <= 1'b0;
    end else begin
      pwr_ok_q <= pwr_ok_i;
    end
  end

  assign rise       = pwr_ok_i && !pwr_ok_q;
  assign running    = (state_q != CHAIN_IDLE);
  assign start      = !running && (pending_q || rise) && pwr_ok_i && !hold_i;
  assign abort      = running && !pwr_ok_i;
  assign complete   = (state_q == CHAIN_UPDATE) && pwr_ok_i;
  assign word_end   = (bit_q == LastBit);
  assign last_shift = (shifts_q == LoadBitsWidth'(LoadBits - 1));

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      CHAIN_IDLE: begin
        if (start) begin
          state_d = CHAIN_FILL;
        end
      end
      CHAIN_FILL: begin
        if (fill_q == FillWidth'(ChainFillCycles - 1)) begin
          state_d = CHAIN_SHIFT;
        end
      end
      CHAIN_SHIFT: begin
        if (last_shift) begin
          state_d = CHAIN_UPDATE;
        end
      end
      CHAIN_UPDATE: state_d = CHAIN_IDLE;
      default:      state_d = CHAIN_IDLE;
    endcase
    if (abort) begin
      state_d = CHAIN_IDLE;
    end
  end

  // A request during a load, and an aborted load, leave a load pending. A rise
  // always finds the loader idle and starts at once unless a run holds the
  // chain. An entry written in a start cycle may miss the first word, so the
  // other requests of that cycle stay pending.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= CHAIN_IDLE;
      pending_q <= 1'b0;
      loaded_q  <= 1'b0;
    end else begin
      state_q   <= state_d;
      pending_q <= (pending_q && !start) || (rise && !start) || load_req_i || reload_i || abort;
      // The wrappers lose their repair registers with power, so after a rise
      // the old load must not show as loaded before the new load is pending.
      if (complete) begin
        loaded_q <= 1'b1;
      end else if (!pwr_ok_i) begin
        loaded_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Word build
  // ==========================================================================

  // Three stages per word: entry match on the SRAM index, lowest match per
  // spare, then the address select. Only applied entries match, and their
  // repairs never change, so the later stages may read the live table.
  logic [LrcEntries-1:0] match_q;
  logic [NumSlots-1:0][LrcEntries-1:0] first_q;
  logic [NumSlots-1:0][LrcEntries-1:0] slot_hit;
  logic [NumSlots-1:0] slot_en;
  logic [NumSlots-1:0][RowWidth-1:0] slot_address;
  repair_word_t built_word;

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < LrcEntries; e++) begin
      match_q[e] <= entry_applied(entries_i[e].state) &&
          (entries_i[e].repair.sram == build_index_q);
    end
  end

  always_comb begin
    for (int k = 0; k < NumSlots; k++) begin
      for (int e = 0; e < LrcEntries; e++) begin
        slot_hit[k][e] = match_q[e] &&
                         ({entries_i[e].repair.kind, entries_i[e].repair.spare} == SlotWidth'(k));
      end
    end
  end

  // Two entries for one spare cannot come from a correct allocator. The lower
  // entry wins so that the word stays defined.
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NumSlots; k++) begin
      first_q[k] <= slot_hit[k] & (~slot_hit[k] + 1'b1);
    end
  end

  always_comb begin
    for (int k = 0; k < NumSlots; k++) begin
      slot_en[k]      = (first_q[k] != '0);
      slot_address[k] = '0;
      for (int e = 0; e < LrcEntries; e++) begin
        if (first_q[k][e]) begin
          slot_address[k] = slot_address[k] | entries_i[e].repair.address;
        end
      end
    end
  end

  always_comb begin
    built_word         = '0;
    built_word.row0_en = slot_en[0];
    built_word.row0    = slot_address[0];
    built_word.row1_en = slot_en[1];
    built_word.row1    = slot_address[1];
    built_word.col0_en = slot_en[2];
    built_word.col0    = slot_address[2][PhysColWidth-1:0];
    built_word.col1_en = slot_en[3];
    built_word.col1    = slot_address[3][PhysColWidth-1:0];
  end

  always_ff @(posedge clk_i) begin
    next_word_q <= built_word;
  end

  // ==========================================================================
  // Shift
  // ==========================================================================

  // Last SRAM first, MSB first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q        <= '0;
      build_index_q <= FirstSram;
      bit_q         <= '0;
      shifts_q      <= '0;
      shift_q       <= 1'b0;
      update_q      <= 1'b0;
      chain_word_q  <= '0;
    end else begin
      update_q <= 1'b0;
      unique case (state_q)
        CHAIN_IDLE: begin
          fill_q   <= '0;
          bit_q    <= '0;
          shifts_q <= '0;
        end
        CHAIN_FILL: begin
          fill_q <= fill_q + 1'b1;
          if (state_d == CHAIN_SHIFT) begin
            shift_q       <= 1'b1;
            chain_word_q  <= next_word_q;
            build_index_q <= build_index_q - 1'b1;
          end
        end
        CHAIN_SHIFT: begin
          shifts_q     <= shifts_q + 1'b1;
          bit_q        <= word_end ? '0 : bit_q + 1'b1;
          chain_word_q <= {chain_word_q[RepairWordWidth-2:0], 1'b0};
          if (last_shift) begin
            shift_q       <= 1'b0;
            update_q      <= 1'b1;
            build_index_q <= FirstSram;
          end else if (word_end) begin
            chain_word_q  <= next_word_q;
            build_index_q <= build_index_q - 1'b1;
          end
        end
        default: ;
      endcase
      if (abort) begin
        shift_q       <= 1'b0;
        update_q      <= 1'b0;
        build_index_q <= FirstSram;
      end
    end
  end

  // Outputs drop in the cycle power falls, ahead of the abort.
  assign repair_req_o.shift  = shift_q && pwr_ok_i;
  assign repair_req_o.data   = chain_word_q[RepairWordWidth-1] && shift_q && pwr_ok_i;
  assign repair_req_o.update = update_q && pwr_ok_i;

  // ==========================================================================
  // Counts and RELOAD outcome
  // ==========================================================================

  logic [ChainCountWidth-1:0] loads_q;
  logic [ChainCountWidth-1:0] ones_q;
  logic [ChainCountWidth-1:0] ones_last_q;
  logic reload_wait_q;
  logic reload_started_q;
  logic reload_ok_q;
  logic reload_aborted_q;

  // Previous chain contents return
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loads_q     <= '0;
      ones_q      <= '0;
      ones_last_q <= '0;
    end else begin
      if (start) begin
        ones_q <= '0;
      end else if (repair_req_o.shift && repair_data_i) begin
        ones_q <= ones_q + 1'b1;
      end
      if (complete) begin
        ones_last_q <= ones_q;
        if (loads_q != '1) begin
          loads_q <= loads_q + 1'b1;
        end
      end
    end
  end

  // Answer RELOAD at next start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reload_wait_q    <= 1'b0;
      reload_started_q <= 1'b0;
      reload_ok_q      <= 1'b0;
      reload_aborted_q <= 1'b0;
    end else begin
      reload_ok_q      <= 1'b0;
      reload_aborted_q <= 1'b0;
      if (reload_i) begin
        reload_wait_q    <= pwr_ok_i;
        reload_started_q <= 1'b0;
        reload_aborted_q <= !pwr_ok_i;
      end else if (reload_wait_q) begin
        if (!pwr_ok_i) begin
          reload_wait_q    <= 1'b0;
          reload_aborted_q <= 1'b1;
        end else if (complete && reload_started_q) begin
          reload_wait_q <= 1'b0;
          reload_ok_q   <= 1'b1;
        end else if (start) begin
          reload_started_q <= 1'b1;
        end
      end
    end
  end

  assign reload_ok_o      = reload_ok_q;
  assign reload_aborted_o = reload_aborted_q;

  assign loaded_o         = loaded_q && !pending_q && !running && pwr_ok_i;
  assign busy_o           = pending_q || running;
  assign loads_o          = loads_q;
  assign ones_o           = ones_last_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT(LrcChainNoShiftOff_A, !pwr_ok_i |-> repair_req_o == '0)
  `HW_ASSERT(LrcChainStopOff_A, !pwr_ok_i |=> !shift_q && !update_q)
  `HW_ASSERT(LrcChainFullLoad_A, update_q |-> shifts_q == LoadBitsWidth'(LoadBits))
  `HW_ASSERT(LrcChainShiftState_A, shift_q |-> state_q == CHAIN_SHIFT)
  `HW_ASSERT(LrcChainUpdateState_A, update_q |-> state_q == CHAIN_UPDATE)
  `HW_ASSERT(LrcChainWordEnd_A,
             state_q == CHAIN_SHIFT && last_shift |-> word_end && build_index_q == '1)
  `HW_ASSERT(LrcChainIdleIndex_A, state_q == CHAIN_IDLE |-> build_index_q == FirstSram)
  `HW_ASSERT(LrcChainOneAction_A, !(repair_req_o.shift && repair_req_o.update))
  `HW_ASSERT(LrcChainReloadOutcome_A, !(reload_ok_o && reload_aborted_o))
  `HW_ASSERT(LrcChainRiseNotLoaded_A, rise |-> !loaded_o)
  `HW_ASSERT(LrcChainRiseStarts_A, rise && !hold_i |-> start)
  `HW_ASSERT(LrcChainHeld_A, hold_i |-> !start)
  `HW_ASSERT(LrcChainRiseHeld_A, rise && hold_i |=> pending_q)
  `HW_ASSERT_KNOWN(LrcChainShiftKnown_A, repair_req_o.shift)
  `HW_ASSERT_KNOWN(LrcChainUpdateKnown_A, repair_req_o.update)

endmodule
