// ============================================================================
// hw_pdma_slots.sv  Staging slot states and per-cluster packet lists
// ============================================================================

module hw_pdma_slots
  import hw_pkg::*;
  import hw_pdma_pkg::*;
#(
    parameter int unsigned Clusters = 4
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Allocate lowest free slot
    input  logic                                           alloc_i,
    input  logic [  ClusterWidth-1:0]                      alloc_cluster_i,
    output logic                                           free_any_o,
    output logic [     SlotWidth-1:0]                      alloc_slot_o,
    // Slot written
    input  logic                                           complete_i,
    input  logic [     SlotWidth-1:0]                      complete_slot_i,
    // Take oldest ready slot
    input  logic                                           take_i,
    input  logic [  ClusterWidth-1:0]                      take_cluster_i,
    output logic [     SlotWidth-1:0]                      take_slot_o,
    // Taken slot read
    input  logic                                           release_i,
    input  logic [     SlotWidth-1:0]                      release_slot_i,
    // Discard per cluster
    input  logic [      Clusters-1:0]                      discard_i,
    // Refill levels
    input  logic [      Clusters-1:0][    WeightWidth-1:0] weight_i,
    output logic [      Clusters-1:0]                      below_target_o,
    output logic [      Clusters-1:0]                      below_cap_o,
    output logic [      Clusters-1:0][RefillNeedWidth-1:0] need_o,
    output logic [      Clusters-1:0]                      ready_o,
    output logic [  StagingSlots-1:0]                      discarded_o,
    output logic [SlotCountWidth-1:0]                      used_o
);

  `include "hw_assert.svh"

  localparam int unsigned ClusterIndexWidth = (Clusters > 1) ? $clog2(Clusters) : 1;
  localparam int unsigned WeightAtCap = RefillCap / RefillTarget;

  slot_state_e [StagingSlots-1:0] state_q, state_d;
  slot_state_e [StagingSlots-1:0] state_kept;
  logic [StagingSlots-1:0][ClusterWidth-1:0] owner_q;
  logic [StagingSlots-1:0][SlotWidth-1:0] next_q;
  logic [StagingSlots-1:0] discarded_q, discarded_d;
  logic [StagingSlots-1:0] free;
  logic [StagingSlots-1:0] free_first;
  logic [StagingSlots-1:0] free_kept;
  logic [StagingSlots-1:0] owner_discarding;
  logic free_any_q;

  logic [Clusters-1:0][SlotWidth-1:0] list_head_q;
  logic [Clusters-1:0][SlotWidth-1:0] list_tail_q;
  logic [Clusters-1:0][SlotCountWidth-1:0] list_count_q;
  logic [Clusters-1:0][SlotCountWidth-1:0] ready_count_q;

  logic join_q;
  logic [ClusterWidth-1:0] join_cluster_q;
  logic [SlotWidth-1:0] join_slot_q;

  logic [ClusterIndexWidth-1:0] alloc_index;
  logic [ClusterIndexWidth-1:0] join_index;
  logic [ClusterIndexWidth-1:0] take_index;
  logic [ClusterWidth-1:0] complete_owner;
  logic complete_kept;
  logic [SlotCountWidth-1:0] used;
  logic [SlotCountWidth-1:0] used_q;

  // ==========================================================================
  // Free slot
  // ==========================================================================

  always_comb begin
    for (int unsigned s = 0; s < StagingSlots; s++) begin
      free[s] = (state_q[s] == SLOT_FREE);
    end
  end

  assign free_first = free & (~free + 1'b1);

  // Registered from the next state so that the read side's request choice starts
  // from a flop. The late allocation only selects between the two results.
  always_comb begin
    for (int unsigned s = 0; s < StagingSlots; s++) begin
      free_kept[s] = (state_kept[s] == SLOT_FREE);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_any_q <= 1'b1;
    end else if (alloc_i) begin
      free_any_q <= ((free_kept & ~free_first) != '0);
    end else begin
      free_any_q <= (free_kept != '0);
    end
  end

  assign free_any_o = free_any_q;

  always_comb begin
    alloc_slot_o = '0;
    for (int unsigned s = 0; s < StagingSlots; s++) begin
      if (free_first[s]) begin
        alloc_slot_o = SlotWidth'(s);
      end
    end
  end

  // ==========================================================================
  // Slot states
  // ==========================================================================

  // Several clusters can discard in one cycle, one at its end event and another
  // at an error.
  always_comb begin
    for (int unsigned s = 0; s < StagingSlots; s++) begin
      owner_discarding[s] = discard_i[ClusterIndexWidth'(owner_q[s])];
    end
  end

  assign complete_owner = owner_q[complete_slot_i];
  assign complete_kept  = complete_i && !discarded_q[complete_slot_i] &&
                          !owner_discarding[complete_slot_i];

  // The four events of a cycle never meet on one slot: an allocation takes a free
  // slot, a completion a reading one, a take a ready one and a release a taken one.
  always_comb begin
    state_kept  = state_q;
    discarded_d = discarded_q;
    for (int unsigned s = 0; s < StagingSlots; s++) begin
      if (owner_discarding[s]) begin
        if (state_q[s] == SLOT_READY) begin
          state_kept[s] = SLOT_FREE;
        end
        if (state_q[s] == SLOT_READING) begin
          discarded_d[s] = 1'b1;
        end
      end
      if (complete_i && (complete_slot_i == SlotWidth'(s))) begin
        state_kept[s]  = complete_kept ? SLOT_READY : SLOT_FREE;
        discarded_d[s] = 1'b0;
      end
      if (take_i && (take_slot_o == SlotWidth'(s))) begin
        state_kept[s] = SLOT_TAKEN;
      end
      if (release_i && (release_slot_i == SlotWidth'(s))) begin
        state_kept[s] = SLOT_FREE;
      end
    end

    // Allocation last
    state_d = state_kept;
    for (int unsigned s = 0; s < StagingSlots; s++) begin
      if (alloc_i && free_first[s]) begin
        state_d[s]     = SLOT_READING;
        discarded_d[s] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= '{default: SLOT_FREE};
      discarded_q <= '0;
      owner_q     <= '0;
      next_q      <= '0;
    end else begin
      state_q     <= state_d;
      discarded_q <= discarded_d;
      // The owner of a free slot is never read, so every free slot takes the
      // chosen cluster and an allocation needs no write enable.
      for (int unsigned s = 0; s < StagingSlots; s++) begin
        if (free[s]) begin
          owner_q[s] <= alloc_cluster_i;
        end
      end
      if (join_q && (list_count_q[join_index] != '0)) begin
        next_q[list_tail_q[join_index]] <= join_slot_q;
      end
    end
  end

  assign discarded_o = discarded_q;

  // ==========================================================================
  // Packet lists
  // ==========================================================================

  // A slot joins its list in the cycle after its allocation so that the read
  // choice does not reach the list pointers. Allocations are at least two
  // cycles apart because the AR register holds one read, so the lists are
  // current again at the next allocation.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      join_q         <= 1'b0;
      join_cluster_q <= '0;
      join_slot_q    <= '0;
    end else begin
      join_q <= alloc_i;
      if (alloc_i) begin
        join_cluster_q <= alloc_cluster_i;
        join_slot_q    <= alloc_slot_o;
      end
    end
  end

  // Lists in read order
  assign alloc_index = ClusterIndexWidth'(alloc_cluster_i);
  assign join_index  = ClusterIndexWidth'(join_cluster_q);
  assign take_index  = ClusterIndexWidth'(take_cluster_i);
  assign take_slot_o = list_head_q[take_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_head_q   <= '0;
      list_tail_q   <= '0;
      list_count_q  <= '0;
      ready_count_q <= '0;
    end else begin
      for (int unsigned c = 0; c < Clusters; c++) begin
        logic join_here;
        logic take_here;
        logic complete_here;
        join_here     = join_q && (join_cluster_q == ClusterWidth'(c));
        take_here     = take_i && (take_cluster_i == ClusterWidth'(c));
        complete_here = complete_kept && (complete_owner == ClusterWidth'(c));

        if (discard_i[c]) begin
          list_count_q[c]  <= '0;
          ready_count_q[c] <= '0;
        end else begin
          list_count_q[c]  <= list_count_q[c] + SlotCountWidth'(join_here) -
                              SlotCountWidth'(take_here);
          ready_count_q[c] <= ready_count_q[c] + SlotCountWidth'(complete_here) -
                              SlotCountWidth'(take_here);
        end

        // New head of empty list
        if (take_here) begin
          if (list_count_q[c] == SlotCountWidth'(1)) begin
            list_head_q[c] <= join_slot_q;
          end else begin
            list_head_q[c] <= next_q[list_head_q[c]];
          end
        end else if (join_here && (list_count_q[c] == '0)) begin
          list_head_q[c] <= join_slot_q;
        end
        if (join_here) begin
          list_tail_q[c] <= join_slot_q;
        end
      end
    end
  end

  // Refill levels
  always_comb begin
    for (int unsigned c = 0; c < Clusters; c++) begin
      below_target_o[c] = (list_count_q[c] < SlotCountWidth'(RefillTarget));
      below_cap_o[c]    = (list_count_q[c] < SlotCountWidth'(RefillCap));
      ready_o[c]        = (ready_count_q[c] != '0);
    end
  end

  // ==========================================================================
  // Refill need
  // ==========================================================================

  logic [Clusters-1:0][WeightWidth-1:0] weight_q;
  logic [Clusters-1:0][SlotCountWidth-1:0] weight_target;
  logic [Clusters-1:0][SlotCountWidth-1:0] listed_soon;
  logic [Clusters-1:0][RefillNeedWidth-1:0] need_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_q <= '0;
    end else begin
      weight_q <= weight_i;
    end
  end

  // The count takes in the slot allocated in this cycle and the one joining,
  // so that the need registered now already holds every allocation made.
  // Allocations are two cycles apart, so at most one of them adds.
  always_comb begin
    for (int unsigned c = 0; c < Clusters; c++) begin
      if (32'(weight_q[c]) >= WeightAtCap) begin
        weight_target[c] = SlotCountWidth'(RefillCap);
      end else begin
        weight_target[c] = SlotCountWidth'(weight_q[c]) * SlotCountWidth'(RefillTarget);
      end
      listed_soon[c] = list_count_q[c] +
                       SlotCountWidth'(join_q && (join_cluster_q == ClusterWidth'(c))) +
                       SlotCountWidth'(alloc_i && (alloc_cluster_i == ClusterWidth'(c)));
    end
  end

  // Need is the target plus the room below the cap, and zero at the cap
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_q <= '0;
    end else begin
      for (int unsigned c = 0; c < Clusters; c++) begin
        if (discard_i[c] || (listed_soon[c] >= SlotCountWidth'(RefillCap))) begin
          need_q[c] <= '0;
        end else begin
          need_q[c] <= RefillNeedWidth'(weight_target[c]) + RefillNeedWidth'(RefillCap) -
                       RefillNeedWidth'(listed_soon[c]);
        end
      end
    end
  end

  assign need_o = need_q;

  // ==========================================================================
  // Slots in use
  // ==========================================================================

  always_comb begin
    used = '0;
    for (int unsigned s = 0; s < StagingSlots; s++) begin
      used = used + SlotCountWidth'(!free[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else begin
      used_q <= used;
    end
  end

  assign used_o = used_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [SlotCountWidth-1:0] taken_count;
  logic [SlotCountWidth-1:0] orphan_count;
  logic [SlotCountWidth-1:0] listed_total;

  // Exactly one slot state
  always_comb begin
    taken_count  = '0;
    orphan_count = '0;
    listed_total = '0;
    for (int unsigned s = 0; s < StagingSlots; s++) begin
      if (state_q[s] == SLOT_TAKEN) begin
        taken_count = taken_count + 1'b1;
      end
      if (state_q[s] == SLOT_READING && discarded_q[s]) begin
        orphan_count = orphan_count + 1'b1;
      end
    end
    for (int unsigned c = 0; c < Clusters; c++) begin
      listed_total = listed_total + list_count_q[c];
    end
  end

  `HW_ASSERT(SlotsConserved_A,
             used == listed_total + SlotCountWidth'(join_q) + taken_count + orphan_count)
  `HW_ASSERT(SlotsAllocApart_A, alloc_i |-> !join_q)
  `HW_ASSERT(SlotsJoinReading_A,
             join_q |-> (state_q[join_slot_q] == SLOT_READING) && !discarded_q[join_slot_q])
  `HW_ASSERT(SlotsAllocFree_A, alloc_i |-> free_any_o && (free != '0))
  `HW_ASSERT(SlotsFreeAnyExact_A, free_any_o == (free != '0))
  `HW_ASSERT(SlotsCompleteReading_A, complete_i |-> state_q[complete_slot_i] == SLOT_READING)
  logic take_ok;

  assign take_ok = (state_q[take_slot_o] == SLOT_READY) && (owner_q[take_slot_o] == take_cluster_i)
                   && (ready_count_q[take_index] != '0);

  `HW_ASSERT(SlotsTakeReady_A, take_i |-> take_ok)
  `HW_ASSERT(SlotsReleaseTaken_A, release_i |-> state_q[release_slot_i] == SLOT_TAKEN)
  `HW_ASSERT(SlotsNoAllocAtDiscard_A, alloc_i |-> !discard_i[alloc_index])
  `HW_ASSERT(SlotsNoTakeAtDiscard_A, take_i |-> !discard_i[take_index])

  for (genvar c = 0; c < Clusters; c++) begin : gen_list_checks
    `HW_ASSERT(SlotsReadyInList_A, ready_count_q[c] <= list_count_q[c])
    `HW_ASSERT(SlotsListWithinCap_A, list_count_q[c] <= SlotCountWidth'(RefillCap))
    `HW_ASSERT(SlotsNeedAtCap_A,
               (list_count_q[c] == SlotCountWidth'(RefillCap)) |=> (need_q[c] == '0))
  end

endmodule
