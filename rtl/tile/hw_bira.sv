// ============================================================================
// hw_bira.sv  Built-in redundancy analyser of a cluster tile
// ============================================================================

module hw_bira
  import hw_pkg::*;
  import hw_bira_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_i,
    input  logic         [SramWidth-1:0] sram_i,
    input  logic                         fail_valid_i,
    input  fail_word_t                   fail_i,
    input  logic                         end_i,
    input  logic                         usable_i,
    input  logic                         pwr_ok_i,
    input  logic                         fence_i,
    input  logic         [SpareBits-1:0] spare_used_i,
    output logic         [SramWidth-1:0] sram_o,
    input  logic                         lrc_busy_i,
    output logic                         result_valid_o,
    input  logic                         result_ready_i,
    output bira_result_t                 result_o,
    output logic                         discard_o,
    output logic                         busy_o
);

  `include "hw_assert.svh"

  // ==========================================================================
  // Run control
  // ==========================================================================

  bira_state_e state_q, state_d;
  logic [HoldWidth-1:0] hold_q, hold_d;
  logic spoiled_q, spoiled_d;
  logic valid_q, valid_d;
  logic discard_q, discard_d;
  logic [SramWidth-1:0] sram_q;
  logic [SpareBits-1:0] used_q;
  logic sample_q;
  logic end_q;
  logic usable_q;

  logic bad;
  logic withdraw;
  logic taken;
  logic conflict;
  logic clear;
  logic search_start;
  logic search_done;
  bira_result_t result;

  assign bad      = fence_i || !pwr_ok_i;
  assign withdraw = start_i || bad;
  assign taken    = valid_q && !withdraw && result_ready_i;
  assign conflict = ((spare_used_i & {result.col_en, result.row_en}) != '0);

  always_comb begin
    state_d      = state_q;
    hold_d       = hold_q;
    spoiled_d    = 1'b0;
    discard_d    = 1'b0;
    clear        = 1'b0;
    search_start = 1'b0;

    unique case (state_q)
      BIRA_IDLE: begin
      end

      BIRA_COLLECT: begin
        if (bad || spoiled_q || (end_q && !usable_q)) begin
          state_d   = BIRA_IDLE;
          discard_d = 1'b1;
        end else if (end_q) begin
          state_d      = BIRA_SEARCH;
          search_start = 1'b1;
        end
      end

      // The cycle of done counts as the first hold cycle.
      BIRA_SEARCH: begin
        if (bad) begin
          state_d   = BIRA_IDLE;
          discard_d = 1'b1;
        end else if (search_done) begin
          state_d = BIRA_HOLD;
          hold_d  = HoldWidth'(1);
        end
      end

      BIRA_HOLD, BIRA_WAIT: begin
        if (bad) begin
          state_d   = BIRA_IDLE;
          discard_d = 1'b1;
        end else if ((state_q == BIRA_HOLD) && (hold_q != HoldWidth'(HoldCycles - 1))) begin
          hold_d = hold_q + 1'b1;
        end else if (lrc_busy_i) begin
          state_d = BIRA_WAIT;
        end else if (conflict) begin
          state_d   = BIRA_IDLE;
          discard_d = 1'b1;
        end else begin
          state_d = BIRA_OFFER;
        end
      end

      // Power and fence hold the offer back in their own cycle, so a result is
      // never handed over while power is low.
      BIRA_OFFER: begin
        if (taken) begin
          state_d = BIRA_IDLE;
        end else if (bad) begin
          state_d   = BIRA_IDLE;
          discard_d = 1'b1;
        end
      end

      default: state_d = BIRA_IDLE;
    endcase

    // New run discards analysis
    if (start_i) begin
      if ((state_q != BIRA_IDLE) && !taken) begin
        discard_d = 1'b1;
      end
      state_d   = BIRA_COLLECT;
      spoiled_d = bad;
      clear     = 1'b1;
    end

    valid_d = (state_d == BIRA_OFFER);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= BIRA_IDLE;
      hold_q    <= '0;
      spoiled_q <= 1'b0;
      valid_q   <= 1'b0;
      discard_q <= 1'b0;
      sram_q    <= '0;
      used_q    <= '0;
      sample_q  <= 1'b0;
      end_q     <= 1'b0;
      usable_q  <= 1'b0;
    end else begin
      state_q   <= state_d;
      hold_q    <= hold_d;
      spoiled_q <= spoiled_d;
      valid_q   <= valid_d;
      discard_q <= discard_d;
      sample_q  <= start_i;
      end_q     <= end_i && !start_i;
      usable_q  <= usable_i;
      if (start_i) begin
        sram_q <= sram_i;
      end

      // Spares sampled a cycle late because the LRC looks them up from sram_o.
      if (sample_q) begin
        used_q <= spare_used_i;
      end
    end
  end

  // ==========================================================================
  // Must-repair front end, fail list and search
  // ==========================================================================

  logic                               collecting;
  logic         [BiraFailEntries-1:0] list_valid;
  bira_cell_t   [BiraFailEntries-1:0] list;
  bira_spares_t                       spares;
  logic                               unrepairable;

  assign collecting = (state_q == BIRA_COLLECT);

  hw_bira_list u_list (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .collect_i     (collecting),
      .used_i        (used_q),
      .fail_valid_i  (fail_valid_i),
      .fail_i        (fail_i),
      .list_valid_o  (list_valid),
      .list_o        (list),
      .spares_o      (spares),
      .unrepairable_o(unrepairable)
  );

  hw_bira_search u_search (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .start_i       (search_start),
      .list_valid_i  (list_valid),
      .list_i        (list),
      .spares_i      (spares),
      .used_i        (used_q),
      .unrepairable_i(unrepairable),
      .sram_i        (sram_q),
      .done_o        (search_done),
      .result_o      (result)
  );

  assign sram_o         = sram_q;
  assign result_valid_o = valid_q && !withdraw;
  assign result_o       = result;
  assign discard_o      = discard_q;
  assign busy_o         = (state_q != BIRA_IDLE);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  function automatic logic covers_list(bira_spares_t result_value,
                                       logic [BiraFailEntries-1:0] valid,
                                       bira_cell_t [BiraFailEntries-1:0] cells);
    logic all;
    all = 1'b1;
    for (int e = 0; e < BiraFailEntries; e++) begin
      logic hit;
      hit = 1'b0;
      for (int k = 0; k < SparesPerKind; k++) begin
        hit = hit || (result_value.row_en[k] && (result_value.row[k] == cells[e].row));
        hit = hit || (result_value.col_en[k] && (result_value.col[k] == cells[e].phys));
      end
      all = all && (!valid[e] || hit);
    end
    return all;
  endfunction

  bira_spares_t result_spares;
  logic         list_covered;
  logic         offered;
  logic         no_spare;

  assign result_spares = '{
          row_en: result_o.row_en,
          row: result_o.row,
          col_en: result_o.col_en,
          col: result_o.col
      };
  assign list_covered = covers_list(result_spares, list_valid, list);
  assign offered = result_valid_o && !result_ready_i;
  assign no_spare = (result_o.row_en == '0) && (result_o.col_en == '0);

  `HW_ASSERT(BiraResultHeld_A, offered |=> withdraw || (result_valid_o && $stable(result_o)))
  `HW_ASSERT(BiraResultWithdrawn_A, valid_q && withdraw |=> discard_o)
  `HW_ASSERT(BiraResultCovers_A, result_valid_o && !result_o.unrepairable |-> list_covered)
  `HW_ASSERT(BiraResultFree_A,
             result_valid_o |-> ({result_o.col_en, result_o.row_en} & used_q) == '0)
  `HW_ASSERT(BiraResultEmptyUnrepairable_A, result_valid_o && result_o.unrepairable |-> no_spare)
  `HW_ASSERT(BiraResultSram_A, result_valid_o |-> result_o.sram == sram_o)
  `HW_ASSERT(BiraFailNotStart_A, fail_valid_i |-> !start_i)
  `HW_ASSERT(BiraDiscardNotValid_A, discard_o |-> !result_valid_o)
  `HW_ASSERT_KNOWN(BiraValidKnown_A, result_valid_o)
  `HW_ASSERT_KNOWN(BiraDiscardKnown_A, discard_o)
  `HW_ASSERT_KNOWN(BiraBusyKnown_A, busy_o)

  `HW_COVER(BiraOfferTaken_C, result_valid_o && result_ready_i)
  `HW_COVER(BiraOfferWithdrawn_C, valid_q && withdraw)
  `HW_COVER(BiraWaitBusy_C, (state_q == BIRA_WAIT) && lrc_busy_i)
  `HW_COVER(BiraConflict_C, (state_q == BIRA_WAIT) && !lrc_busy_i && conflict)

endmodule
