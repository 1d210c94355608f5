// ============================================================================
// hw_sched_room.sv  Claims on job event answer room
// ============================================================================

module hw_sched_room
  import hw_pkg::*;
  import hw_sched_pkg::*;
#(
    parameter int unsigned Clusters = 4,
    parameter int unsigned Depth    = Clusters * ClaimLimit
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic [JqCountWidth-1:0]                  free_i,
    input  logic [    Clusters-1:0]                  open_i,
    input  logic [    Clusters-1:0]                  offer_i,
    input  logic [    Clusters-1:0][WeightWidth-1:0] weight_i,
    input  logic [    Clusters-1:0][  NeedWidth-1:0] need_i,
    input  logic [    Clusters-1:0]                  allowed_i,
    input  logic [    Clusters-1:0]                  setup_i,
    input  logic [    Clusters-1:0]                  claim_i,
    input  logic [    Clusters-1:0]                  take_i,
    output logic [    Clusters-1:0]                  room_o
);

  `include "hw_assert.svh"

  localparam int unsigned FifoCountWidth = $clog2(Depth + 1);
  localparam int unsigned StandingWidth = $clog2(Depth * MaxAnswers + JobAnswerEntries + 1);

  // Claims waiting to join the queue
  logic [Clusters-1:0] want_q;
  logic [Clusters-1:0] want_d;
  logic [NeedWidth-1:0] want_need_q[Clusters];
  logic [NeedWidth-1:0] want_need_d[Clusters];
  logic [Clusters-1:0] want_pick;
  logic [Clusters-1:0] claim_new;

  // Claim queue
  logic push;
  claim_t push_claim;
  logic push_ready;
  logic head_valid;
  claim_t head;
  logic head_stale;
  logic head_open;
  logic head_offer;
  logic pop;
  logic grant_pop;
  logic [FifoCountWidth-1:0] fifo_count;

  // Claims of each class
  logic [ClaimCountWidth-1:0] pending_q[Clusters];
  logic [ClaimCountWidth-1:0] pending_d[Clusters];
  logic [ClaimCountWidth-1:0] ready_q[Clusters];
  logic [ClaimCountWidth-1:0] ready_d[Clusters];
  logic [FifoCountWidth-1:0] stale_q[Clusters];
  logic [FifoCountWidth-1:0] stale_d[Clusters];
  logic [JqCountWidth-1:0] grant_q[Clusters];
  logic [JqCountWidth-1:0] grant_d[Clusters];
  logic [ClaimCountWidth-1:0] limit[Clusters];
  logic [Clusters-1:0] claimant;
  logic [Clusters-1:0] used;
  logic [Clusters-1:0] renew;
  logic [Clusters-1:0] head_here;
  logic [Clusters-1:0] used_q;
  logic [Clusters-1:0] used_setup_q;
  logic [NeedWidth-1:0] used_need_q;
  logic [ClaimCountWidth:0] held[Clusters];

  // Totals
  logic [JqCountWidth-1:0] granted_q, granted_d;
  logic [StandingWidth-1:0] standing_q, standing_d;
  logic [ JqCountWidth-1:0] head_room;
  logic [StandingWidth-1:0] spare;
  logic [ JqCountWidth-1:0] used_need;
  logic [ JqCountWidth-1:0] cleared;
  logic [ JqCountWidth-1:0] push_need;

  // ==========================================================================
  // Room of each class
  // ==========================================================================

  // Room beyond the grants and the claims still queued
  assign spare = (StandingWidth'(free_i) > standing_q) ? StandingWidth'(free_i) - standing_q : '0;

  // A claim waiting to join the queue makes its cluster a claimant, so that
  // the packet it was made for cannot leave on the spare room and leave the
  // claim to a packet of another count.
  always_comb begin
    for (int unsigned c = 0; c < Clusters; c++) begin
      claimant[c] = want_q[c] || (pending_q[c] != '0) || (ready_q[c] != '0);
      room_o[c]   = !used_q[c] && (claimant[c] ? (grant_q[c] >= JqCountWidth'(need_i[c])) :
                                                 (StandingWidth'(need_i[c]) <= spare));
      used[c] = take_i[c] && claimant[c] && (need_i[c] != '0);
      limit[c]    = setup_i[c] ? ClaimCountWidth'(1) :
                    (weight_i[c] > WeightWidth'(ClaimLimit)) ? ClaimCountWidth'(ClaimLimit) :
                                                               ClaimCountWidth'(weight_i[c]);
    end
  end

  // A used grant is booked a cycle after its take, because the take ends the
  // round robin's path. Until then the class shows no room, and the spare and
  // head room only read low, since the packet's reservation has already left
  // the free count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q       <= '0;
      used_setup_q <= '0;
      used_need_q  <= '0;
    end else begin
      used_q       <= used;
      used_setup_q <= used & setup_i;
      used_need_q  <= '0;
      for (int unsigned c = 0; c < Clusters; c++) begin
        if (used[c]) begin
          used_need_q <= need_i[c];
        end
      end
    end
  end

  // ==========================================================================
  // Claim queue
  // ==========================================================================

  // A class that uses a grant while the room is short claims again at once,
  // so that the wait for its next turn does not count against it. It does so
  // only while its allowance still covers the count, which allowed_i shows
  // because the DMA's offer still holds the packet taken. Each class keeps
  // its claim in a register of its own until the queue takes it, so claims
  // made in one cycle are all kept. The decision sits at the end of the
  // packet offer's path from the DMA, so the queue is written from these
  // registers.
  always_comb begin
    for (int unsigned c = 0; c < Clusters; c++) begin
      held[c] = (ClaimCountWidth + 1)'(pending_q[c]) + (ClaimCountWidth + 1)'(ready_q[c]) +
                (ClaimCountWidth + 1)'(want_q[c]);
      claim_new[c] = claim_i[c] && (held[c] < (ClaimCountWidth + 1)'(limit[c]));
      renew[c] = used_q[c] && !used_setup_q[c] && allowed_i[c] &&
                 (StandingWidth'(used_need_q) > spare) &&
                 (held[c] <= (ClaimCountWidth + 1)'(limit[c]));
    end
  end

  // Lowest waiting class joins first
  always_comb begin
    want_pick  = '0;
    push       = 1'b0;
    push_claim = '0;
    for (int unsigned c = 0; c < Clusters; c++) begin
      if (want_q[c] && !push) begin
        want_pick[c]       = 1'b1;
        push               = 1'b1;
        push_claim.cluster = ClusterWidth'(c);
        push_claim.need    = want_need_q[c];
      end
    end
  end

  // Claim register of each class, cleared when its job ends
  always_comb begin
    for (int unsigned c = 0; c < Clusters; c++) begin
      want_d[c]      = want_q[c] && !(want_pick[c] && push_ready);
      want_need_d[c] = want_need_q[c];
      if (!want_d[c] && claim_new[c]) begin
        want_d[c]      = 1'b1;
        want_need_d[c] = need_i[c];
      end else if (!want_d[c] && renew[c]) begin
        want_d[c]      = 1'b1;
        want_need_d[c] = used_need_q;
      end
      if (!open_i[c]) begin
        want_d[c] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      want_q <= '0;
      for (int unsigned c = 0; c < Clusters; c++) begin
        want_need_q[c] <= '0;
      end
    end else begin
      want_q      <= want_d;
      want_need_q <= want_need_d;
    end
  end

  hw_fifo #(
      .Width($bits(claim_t)),
      .Depth(Depth)
  ) u_claims (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (push_ready),
      .in_data_i  (push_claim),
      .out_valid_o(head_valid),
      .out_ready_i(pop),
      .out_data_o (head),
      .count_o    (fifo_count)
  );

  // Claims of a class whose job has ended stay queued as stale entries and
  // leave when they reach the head, since the queue cannot drop from its
  // middle.
  always_comb begin
    head_stale = 1'b0;
    head_open  = 1'b0;
    head_offer = 1'b0;
    for (int unsigned c = 0; c < Clusters; c++) begin
      head_here[c] = head_valid && (head.cluster == ClusterWidth'(c));
      if (head_here[c]) begin
        head_stale = (stale_q[c] != '0);
        head_open  = open_i[c];
        head_offer = offer_i[c];
      end
    end
  end

  assign head_room = (free_i > granted_q) ? free_i - granted_q : '0;
  // A claim whose class has no packet offered when it reaches the head is
  // dropped. Entries kept for a class that cannot send would let the grants
  // take every free entry while the staging slots all hold packets without
  // room, and nothing would move again.
  assign grant_pop = head_valid && !head_stale && head_open && head_offer &&
                     (head_room >= JqCountWidth'(head.need));
  assign pop = head_valid && (head_stale || !head_open || !head_offer || grant_pop);

  // ==========================================================================
  // Class and total updates
  // ==========================================================================

  always_comb begin
    used_need = '0;
    cleared   = '0;
    push_need = push && push_ready ? JqCountWidth'(push_claim.need) : '0;
    for (int unsigned c = 0; c < Clusters; c++) begin
      logic push_here;
      logic pop_stale;
      logic pop_live;
      logic pop_grant;
      push_here = want_pick[c] && push_ready;
      pop_stale = pop && head_here[c] && (stale_q[c] != '0);
      pop_live = pop && head_here[c] && (stale_q[c] == '0);
      pop_grant = grant_pop && head_here[c];

      pending_d[c] = pending_q[c] - ClaimCountWidth'(pop_live) + ClaimCountWidth'(push_here);
      ready_d[c] = ready_q[c] + ClaimCountWidth'(pop_grant) - ClaimCountWidth'(used_q[c]);
      stale_d[c] = stale_q[c] - FifoCountWidth'(pop_stale);
      grant_d[c]   = grant_q[c] + (pop_grant ? JqCountWidth'(head.need) : '0) -
                     (used_q[c] ? JqCountWidth'(used_need_q) : '0);
      if (used_q[c] && open_i[c]) begin
        used_need = JqCountWidth'(used_need_q);
      end

      // Ended job gives everything back, also a claim that joins the queue
      if (!open_i[c]) begin
        stale_d[c]   = stale_q[c] - FifoCountWidth'(pop_stale) +
                       FifoCountWidth'(pending_q[c]) - FifoCountWidth'(pop_live) +
                       FifoCountWidth'(push_here);
        pending_d[c] = '0;
        ready_d[c] = '0;
        grant_d[c] = '0;
        cleared = cleared + grant_q[c];
      end
    end
  end

  // A granted claim moves its entries from the queued claims to the grants,
  // so the standing total changes only by claims made, dropped or used.
  assign granted_d = granted_q + (grant_pop ? JqCountWidth'(head.need) : '0) - used_need - cleared;
  assign standing_d = standing_q + StandingWidth'(push_need) -
                      ((pop && !grant_pop) ? StandingWidth'(head.need) : '0) -
                      StandingWidth'(used_need) - StandingWidth'(cleared);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q  <= '0;
      standing_q <= '0;
      for (int unsigned c = 0; c < Clusters; c++) begin
        pending_q[c] <= '0;
        ready_q[c]   <= '0;
        stale_q[c]   <= '0;
        grant_q[c]   <= '0;
      end
    end else begin
      granted_q  <= granted_d;
      standing_q <= standing_d;
      pending_q  <= pending_d;
      ready_q    <= ready_d;
      stale_q    <= stale_d;
      grant_q    <= grant_d;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [StandingWidth-1:0] grant_sum;
  logic [StandingWidth-1:0] queued_sum;

  always_comb begin
    grant_sum  = '0;
    queued_sum = '0;
    for (int unsigned c = 0; c < Clusters; c++) begin
      grant_sum  = grant_sum + StandingWidth'(grant_q[c]);
      queued_sum = queued_sum + StandingWidth'(pending_q[c]) + StandingWidth'(stale_q[c]);
    end
  end

  `HW_ASSERT(RoomOneClaim_A, $onehot0(claim_i))
  `HW_ASSERT(RoomOneTake_A, $onehot0(take_i))
  `HW_ASSERT(RoomGrantsFit_A, granted_q <= free_i + JqCountWidth'(used_need_q))
  `HW_ASSERT(RoomGrantSum_A, StandingWidth'(granted_q) == grant_sum)
  `HW_ASSERT(RoomStandingCovers_A, standing_q >= StandingWidth'(granted_q))
  `HW_ASSERT(RoomQueueCount_A, StandingWidth'(fifo_count) == queued_sum)
  `HW_ASSERT(RoomClaimNeedsRoom_A, push |-> push_claim.need != '0)
  `HW_ASSERT(RoomTakeCovered_A, (take_i & ~room_o) == '0)
  `HW_ASSERT(RoomClaimAllowed_A, (claim_i & ~allowed_i) == '0)

  for (genvar c = 0; c < Clusters; c++) begin : gen_assert
    `HW_ASSERT(RoomClaimLimit_A, pending_q[c] + ready_q[c] <= ClaimCountWidth'(ClaimLimit))
    `HW_ASSERT(RoomReadyHasGrant_A, (ready_q[c] == '0) == (grant_q[c] == '0))
    `HW_ASSERT(RoomUsedReady_A, used[c] |-> ready_q[c] != '0)
    `HW_ASSERT(RoomBookedReady_A, used_q[c] |-> ready_q[c] != '0 || !$past(open_i[c]))
    `HW_ASSERT(RoomClosedEmpty_A, !open_i[c] |=> !claimant[c])
    `HW_ASSERT(RoomClaimKept_A, (claim_new[c] || renew[c]) && open_i[c] |=> want_q[c])
    `HW_ASSERT(
        RoomGrantCoversOffer_A,
        (ready_q[c] != '0) && open_i[c] && offer_i[c] |-> grant_q[c] >= JqCountWidth'(need_i[c]))
  end

endmodule
