// ============================================================================
// hw_lrc_table.sv  Local repair cache entry table
// ============================================================================

module hw_lrc_table
  import hw_pkg::*;
  import hw_reg_pkg::*;
  import hw_lrc_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Lowest free entry
    output logic                                   free_valid_o,
    output logic             [EntryIndexWidth-1:0] free_index_o,
    // Entry writes
    input  logic                                   fill_i,
    input  lrc_entry_t                             fill_entry_i,
    input  logic                                   update_i,
    input  logic             [EntryIndexWidth-1:0] update_index_i,
    input  lrc_entry_state_e                       update_state_i,
    // Lowest soft queued entry
    output logic                                   queued_valid_o,
    output logic             [EntryIndexWidth-1:0] queued_index_o,
    output repair_t                                queued_repair_o,
    // Table contents
    output lrc_entry_t       [     LrcEntries-1:0] entries_o,
    output logic             [EntryCountWidth-1:0] used_o,
    // Spare lookup for BIRA
    input  logic             [      SramWidth-1:0] lookup_sram_i,
    output logic             [       NumSlots-1:0] lookup_used_o
);

  `include "hw_assert.svh"

  // ==========================================================================
  // Storage
  // ==========================================================================

  lrc_entry_t [LrcEntries-1:0] entries_q;
  logic [EntryCountWidth-1:0] used_q, used_d;
  logic freeing;

  assign freeing = update_i && (update_state_i == ENTRY_FREE) &&
                   (entries_q[update_index_i].state != ENTRY_FREE);

  always_comb begin
    used_d = used_q;
    if (fill_i && free_valid_o) begin
      used_d = used_d + 1'b1;
    end
    if (freeing) begin
      used_d = used_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q <= '0;
      used_q    <= '0;
    end else begin
      used_q <= used_d;
      if (fill_i && free_valid_o) begin
        entries_q[free_index_o] <= fill_entry_i;
      end
      // Freed entries read zero
      if (update_i && (update_state_i == ENTRY_FREE)) begin
        entries_q[update_index_i] <= '0;
      end else if (update_i) begin
        entries_q[update_index_i].state <= update_state_i;
      end
    end
  end

  assign entries_o = entries_q;
  assign used_o    = used_q;

  // ==========================================================================
  // Lowest free entry
  // ==========================================================================

  always_comb begin
    free_valid_o = 1'b0;
    free_index_o = '0;
    for (int i = LrcEntries - 1; i >= 0; i--) begin
      if (entries_q[i].state == ENTRY_FREE) begin
        free_valid_o = 1'b1;
        free_index_o = EntryIndexWidth'(i);
      end
    end
  end

  // ==========================================================================
  // Lowest soft queued entry
  // ==========================================================================

  // Registered to keep the encoder off the request path. The lag is safe
  // because an entry leaves soft queued only by being requested, and the next
  // request waits for that answer.
  logic                       queued_valid_q;
  logic                       queued_valid_d;
  logic [EntryIndexWidth-1:0] queued_index_q;
  logic [EntryIndexWidth-1:0] queued_index_d;

  always_comb begin
    queued_valid_d = 1'b0;
    queued_index_d = '0;
    for (int i = LrcEntries - 1; i >= 0; i--) begin
      if (entries_q[i].state == ENTRY_SOFT_QUEUED) begin
        queued_valid_d = 1'b1;
        queued_index_d = EntryIndexWidth'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_valid_q <= 1'b0;
      queued_index_q <= '0;
    end else begin
      queued_valid_q <= queued_valid_d;
      queued_index_q <= queued_index_d;
    end
  end

  // Soft repairs read live
  assign queued_valid_o  = queued_valid_q;
  assign queued_index_o  = queued_index_q;
  assign queued_repair_o = entries_q[queued_index_q].repair;

  // ==========================================================================
  // Spare lookup
  // ==========================================================================

  // Reserved and soft entries count as taken, so an analysis never picks a
  // spare that a request in flight may still be granted.
  always_comb begin
    lookup_used_o = '0;
    for (int i = 0; i < LrcEntries; i++) begin
      if ((entries_q[i].state != ENTRY_FREE) && (entries_q[i].repair.sram == lookup_sram_i)) begin
        lookup_used_o[{entries_q[i].repair.kind, entries_q[i].repair.spare}] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [EntryCountWidth-1:0] used_count;

  always_comb begin
    used_count = '0;
    for (int i = 0; i < LrcEntries; i++) begin
      used_count = used_count + EntryCountWidth'(entries_q[i].state != ENTRY_FREE);
    end
  end

  `HW_ASSERT(LrcTableFillFree_A, fill_i |-> free_valid_o)
  `HW_ASSERT(LrcTableOneWrite_A, fill_i && update_i |-> free_index_o != update_index_i)
  `HW_ASSERT(LrcTableUsedBound_A, used_q <= EntryCountWidth'(LrcEntries))
  `HW_ASSERT(LrcTableUsedCount_A, used_q == used_count)
  `HW_ASSERT(
      LrcTableUpdateTaken_A,
      update_i |-> entries_q[update_index_i].state inside {ENTRY_RESERVED, ENTRY_SOFT_QUEUED, ENTRY_SOFT_REQUESTED})
  `HW_ASSERT(
      LrcTableUpdateOrder_A,
      update_i |-> (entries_q[update_index_i].state == ENTRY_SOFT_QUEUED) == (update_state_i == ENTRY_SOFT_REQUESTED))
  `HW_ASSERT(
      LrcTableSoftKeeps_A,
      update_i && (entries_q[update_index_i].state != ENTRY_RESERVED) |-> update_state_i inside {ENTRY_SOFT_REQUESTED, ENTRY_GRANTED, ENTRY_SOFT_REFUSED})
  `HW_ASSERT(
      LrcTableQueuedState_A,
      queued_valid_o |-> entries_q[queued_index_o].state inside {ENTRY_SOFT_QUEUED, ENTRY_SOFT_REQUESTED})
  `HW_ASSERT(LrcTableFillState_A, fill_i |-> fill_entry_i.state != ENTRY_FREE)

  // Applied entries stay fixed
  logic [LrcEntries-1:0] applied;

  for (genvar i = 0; i < LrcEntries; i++) begin : gen_applied
    assign applied[i] = entry_applied(entries_q[i].state);
    `HW_ASSERT(LrcTableAppliedKeeps_A, applied[i] |=> applied[i] && $stable(entries_q[i].repair))
  end

endmodule
