// ============================================================================
// hw_sched_room_fv.sv  Answer room claims against job packet counts
// ============================================================================

module hw_sched_room_fv
  import hw_pkg::*;
  import hw_sched_pkg::*;
#(
    localparam int unsigned Clusters  = 2,
    localparam int unsigned FreeWidth = JqCountWidth + 2
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic [    Clusters-1:0]                  open_i,
    input logic [    Clusters-1:0]                  offer_i,
    input logic [    Clusters-1:0][WeightWidth-1:0] weight_i,
    input logic [    Clusters-1:0][  NeedWidth-1:0] need_i,
    input logic [    Clusters-1:0]                  allowed_i,
    input logic [    Clusters-1:0]                  claim_i,
    input logic [    Clusters-1:0]                  take_i,
    input logic [    Clusters-1:0]                  small_i,
    input logic [    Clusters-1:0][  NeedWidth-1:0] count_i,
    input logic [JqCountWidth-1:0]                  release_i
);

  `include "hw_fv_reset.svh"

  logic [Clusters-1:0] room;
  logic [Clusters-1:0] setup_q;
  logic [Clusters-1:0] small_q;
  logic [NeedWidth-1:0] count_q[Clusters];
  logic [Clusters-1:0] took_q;
  logic [Clusters-1:0] took_before_q;
  logic [1:0] serves_q;
  logic [FreeWidth-1:0] free_q;
  logic [FreeWidth-1:0] free_next;
  logic [JqCountWidth-1:0] take_need;
  logic [Clusters-1:0] owed_q;
  logic [2:0] owed_age_q[Clusters];
  logic [Clusters-1:0] decided;
  logic [Clusters-1:0] written;
  claim_t written_claim;

  hw_sched_room #(
      .Clusters(Clusters)
  ) u_room (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .free_i   (free_q[JqCountWidth-1:0]),
      .open_i   (open_i),
      .offer_i  (offer_i),
      .weight_i (weight_i),
      .need_i   (need_i),
      .allowed_i(allowed_i),
      .setup_i  (setup_q),
      .claim_i  (claim_i),
      .take_i   (take_i),
      .room_o   (room)
  );

  // ==========================================================================
  // Job packets as the DMA offers them
  // ==========================================================================

  // A job opens with a SCAN_SETUP of count 1. Its data packets then give 0 or
  // 1 each (L of 8 or more), or one count of 2 to 8 each (L below 8).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q <= '1;
      small_q <= '0;
      took_q <= '0;
      took_before_q <= '0;
      for (int unsigned c = 0; c < Clusters; c++) begin
        count_q[c] <= NeedWidth'(8);
      end
    end else begin
      took_q <= take_i;
      took_before_q <= took_q;
      for (int unsigned c = 0; c < Clusters; c++) begin
        if (!open_i[c]) begin
          setup_q[c] <= 1'b1;
          small_q[c] <= small_i[c];
          count_q[c] <= count_i[c];
        end else if (took_q[c]) begin
          setup_q[c] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (!f_first && rst_ni) begin
      for (int unsigned c = 0; c < Clusters; c++) begin
        assume (count_i[c] >= NeedWidth'(2) && count_i[c] <= NeedWidth'(8));
        if (offer_i[c] && setup_q[c]) begin
          assume (need_i[c] == NeedWidth'(1));
        end
        if (offer_i[c] && !setup_q[c]) begin
          assume (small_q[c] ? (need_i[c] <= NeedWidth'(1)) : (need_i[c] == count_q[c]));
        end
        if (take_i[c] || claim_i[c]) begin
          assume (open_i[c] && offer_i[c]);
        end
        if (take_i[c]) begin
          assume (room[c]);
        end
        if (claim_i[c]) begin
          assume (!room[c] && allowed_i[c]);
        end
        if (took_q[c]) begin
          assume (!take_i[c] && !claim_i[c]);
        end
      end
      assume (({take_i, claim_i} & ({take_i, claim_i} - 1'b1)) == '0);
      assume (!(serves_q == 2'b11 && (take_i != '0 || claim_i != '0)));
      assume (free_next <= FreeWidth'(JobAnswerEntries));
    end
  end

  // The offer holds its packet until the cycle after its take
  always_ff @(posedge clk_i) begin
    if (!f_first && rst_ni && $past(rst_ni) && !$past(f_first)) begin
      for (int unsigned c = 0; c < Clusters; c++) begin
        if ($past(open_i[c]) && open_i[c] && $past(offer_i[c]) && !took_before_q[c]) begin
          assume (offer_i[c] && need_i[c] == $past(need_i[c]));
        end
        assume (weight_i[c] == $past(weight_i[c]));
      end
    end
  end

  // ==========================================================================
  // Free answer entries
  // ==========================================================================

  always_comb begin
    take_need = '0;
    for (int unsigned c = 0; c < Clusters; c++) begin
      if (take_i[c]) begin
        take_need = JqCountWidth'(need_i[c]);
      end
    end
  end

  assign free_next = free_q - FreeWidth'(take_need) + FreeWidth'(release_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q   <= FreeWidth'(JobAnswerEntries);
      serves_q <= '0;
    end else begin
      free_q   <= free_next;
      serves_q <= {serves_q[0], (take_i != '0) || (claim_i != '0)};
    end
  end

  // ==========================================================================
  // Claims decided and written to the queue
  // ==========================================================================

  assign written_claim = u_room.u_claims.in_data_i;

  always_comb begin
    for (int unsigned c = 0; c < Clusters; c++) begin
      decided[c] = open_i[c] && ((claim_i[c] && (u_room.held[c] <
                   (ClaimCountWidth + 1)'(u_room.limit[c]))) || u_room.renew[c]);
      written[c] = u_room.u_claims.in_valid_i && u_room.u_claims.in_ready_o &&
                   (written_claim.cluster == ClusterWidth'(c));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      for (int unsigned c = 0; c < Clusters; c++) begin
        owed_age_q[c] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < Clusters; c++) begin
        if (!open_i[c] || written[c]) begin
          owed_q[c]     <= 1'b0;
          owed_age_q[c] <= '0;
        end else if (decided[c] && !owed_q[c]) begin
          owed_q[c]     <= 1'b1;
          owed_age_q[c] <= '0;
        end else if (owed_q[c] && u_room.u_claims.in_ready_o && owed_age_q[c] != '1) begin
          owed_age_q[c] <= owed_age_q[c] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (!f_first && rst_ni) begin
      for (int unsigned c = 0; c < Clusters; c++) begin
        // A granted claim covers the packet its cluster offers
        if (u_room.ready_q[c] != '0 && open_i[c] && offer_i[c]) begin
          assert (u_room.grant_q[c] >= JqCountWidth'(need_i[c]));
        end
        assert ((u_room.ready_q[c] == '0) == (u_room.grant_q[c] == '0));

        // Every claim decided joins the queue
        assert (owed_age_q[c] < 3'(Clusters + 1));

        // No claim for a packet beyond its allowance
        if (decided[c]) begin
          assert (allowed_i[c]);
        end
      end
    end
  end

endmodule
