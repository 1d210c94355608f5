// ============================================================================
// hw_sched_pace.sv  SCAN slot timer, slip and held slot counts
// ============================================================================

module hw_sched_pace
  import hw_pkg::*;
  import hw_sched_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Slot length and write
    input  logic [SlotWidth-1:0] length_i,
    input  logic                 clear_i,
    // SCAN head offer
    input  logic                 offer_i,
    input  logic                 handed_i,
    // Held slot placed
    input  logic                 held_i,
    // First cycle of slot
    output logic                 first_o,
    output logic                 near_job_o,
    output logic                 near_host_o,
    output slot_status_t         status_o,
    output logic [SlipWidth-1:0] held_count_o
);

  `include "hw_assert.svh"

  localparam logic [SlipWidth-1:0] SlipMax = '1;

  logic [SlotWidth-1:0] count_q;
  logic [SlotWidth-1:0] length_q;
  logic waiting_q;
  logic [SlipWidth-1:0] slips_q;
  logic [SlipWidth-1:0] slips_kept;
  logic [SlipWidth-1:0] held_q;
  logic [SlipWidth-1:0] held_kept;
  logic hold;
  logic slip;
  logic [SlotWidth:0] until_start;

  // ==========================================================================
  // Slot count
  // ==========================================================================

  // A head that the NI does not take holds the count at the first cycle, so the
  // slot starts when the head is handed over and the grid moves with it.
  assign first_o = (count_q == '0);
  assign hold    = first_o && offer_i && !handed_i;
  assign slip    = first_o && handed_i && waiting_q;

  // Next slot start
  assign until_start = {1'b0, length_q} - {1'b0, count_q};
  assign near_job_o  = !first_o && (until_start <= (SlotWidth + 1)'(HeldLeadJob));
  assign near_host_o = !first_o && (until_start <= (SlotWidth + 1)'(HeldLeadHost));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      length_q  <= SlotWidth'(SlotReset);
      waiting_q <= 1'b0;
    end else if (first_o) begin
      waiting_q <= hold;
      if (!hold) begin
        count_q  <= SlotWidth'(1);
        length_q <= length_i;
      end
    end else if (count_q == length_q - 1'b1) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + 1'b1;
    end
  end

  // ==========================================================================
  // Slip count
  // ==========================================================================

  // Slip counted after clear
  assign slips_kept = clear_i ? '0 : slips_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slips_q <= '0;
    end else if (slip && (slips_kept != SlipMax)) begin
      slips_q <= slips_kept + 1'b1;
    end else begin
      slips_q <= slips_kept;
    end
  end

  // ==========================================================================
  // Held slot count
  // ==========================================================================

  assign held_kept = clear_i ? '0 : held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (held_i && (held_kept != SlipMax)) begin
      held_q <= held_kept + 1'b1;
    end else begin
      held_q <= held_kept;
    end
  end

  assign held_count_o = held_q;

  always_comb begin
    status_o        = '0;
    status_o.slips  = slips_q;
    status_o.length = length_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT(PaceLengthLegal_A, length_q >= SlotWidth'(SlotMin))
  `HW_ASSERT(PaceCountInSlot_A, count_q < length_q)
  `HW_ASSERT(PaceOfferInFirst_A, offer_i |-> first_o)
  `HW_ASSERT(PaceHandedOffered_A, handed_i |-> offer_i)
  `HW_ASSERT(PaceWaitKeepsOffer_A, waiting_q |-> offer_i)
  // Count held at reset release
  `HW_ASSERT(PaceStartStep_A, first_o && !hold |=> count_q == SlotWidth'(1) || !$past(rst_ni))
  `HW_ASSERT(PaceCountStep_A,
             !first_o && (count_q != length_q - 1'b1) |=> count_q == $past(count_q) + 1'b1)
  `HW_ASSERT(PaceSlotEnds_A, !first_o && (count_q == length_q - 1'b1) |=> first_o)
  `HW_ASSERT(PaceLengthStable_A, !first_o |=> $stable(length_q))
  `HW_ASSERT(PaceHostNearInJob_A, near_host_o |-> near_job_o)
  `HW_ASSERT(PaceNearBeforeStart_A, !first_o && !near_host_o |=> !first_o)
  `HW_ASSERT(PaceNearUntilStart_A, near_job_o |=> near_job_o || first_o)
  `HW_ASSERT(PaceSlipSaturates_A, slips_q == SlipMax && !clear_i |=> slips_q == SlipMax)
  `HW_ASSERT(PaceSlipOnlyLate_A, !slip && !clear_i |=> $stable(slips_q))
  `HW_ASSERT(PaceHeldSaturates_A, held_q == SlipMax && !clear_i |=> held_q == SlipMax)
  `HW_ASSERT(PaceHeldOnlyPlaced_A, !held_i && !clear_i |=> $stable(held_q))

endmodule
