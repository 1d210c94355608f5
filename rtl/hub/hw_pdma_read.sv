// ============================================================================
// hw_pdma_read.sv  AXI reads: issue, tracking and descriptor check
// ============================================================================

module hw_pdma_read
  import hw_pkg::*;
  import hw_pdma_pkg::*;
#(
    parameter int unsigned Clusters = 4
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    // AXI read channels
    output axi_ax_t                                                 ar_o,
    output logic                                                    ar_valid_o,
    input  logic                                                    ar_ready_i,
    input  axi_r_t                                                  r_i,
    input  logic                                                    r_valid_i,
    output logic                                                    r_ready_o,
    // Ring requests
    input  logic          [      Clusters-1:0]                      fetch_req_i,
    input  logic          [      Clusters-1:0][  DescBaseWidth-1:0] desc_addr_i,
    output logic          [      Clusters-1:0]                      fetch_grant_o,
    input  logic          [      Clusters-1:0]                      read_req_i,
    input  logic          [      Clusters-1:0][     BlockWidth-1:0] read_block_i,
    output logic          [      Clusters-1:0]                      read_grant_o,
    // Staging slot state
    input  logic          [      Clusters-1:0]                      below_target_i,
    input  logic          [      Clusters-1:0]                      below_cap_i,
    input  logic          [      Clusters-1:0][RefillNeedWidth-1:0] need_i,
    input  logic                                                    free_any_i,
    input  logic          [     SlotWidth-1:0]                      alloc_slot_i,
    output logic                                                    alloc_o,
    output logic          [  ClusterWidth-1:0]                      alloc_cluster_o,
    input  logic          [  StagingSlots-1:0]                      discarded_i,
    // Checked descriptor
    output logic                                                    desc_valid_o,
    output logic          [  ClusterWidth-1:0]                      desc_cluster_o,
    output desc_verdict_e                                           desc_verdict_o,
    output job_desc_t                                               desc_o,
    // Data beats to staging
    output logic                                                    beat_valid_o,
    output logic          [  AxiDataWidth-1:0]                      beat_data_o,
    output logic          [     SlotWidth-1:0]                      beat_slot_o,
    output logic          [BeatIndexWidth-1:0]                      beat_index_o,
    // Data read errors
    output logic          [      Clusters-1:0]                      data_error_o,
    // Read counts
    output logic          [ReadCountWidth-1:0]                      outstanding_o,
    output logic                                                    error_resp_o
);

  `include "hw_assert.svh"

  localparam int unsigned ClusterIndexWidth = (Clusters > 1) ? $clog2(Clusters) : 1;
  localparam int unsigned TreeLevels = (Clusters > 1) ? $clog2(Clusters) : 1;
  localparam int unsigned TreeLeaves = 1 << TreeLevels;
  localparam int unsigned TrackCountWidth = $clog2(MaxReadsOutstanding + 1);
  localparam int unsigned LengthLsb = SliceLsb;
  localparam int unsigned ProductWidth = AxiAddrWidth - SliceLsb;
  localparam int unsigned LengthSplit = ChainLengthWidth / 2;
  localparam int unsigned LowWidth = PatternWidth + LengthSplit;
  localparam int unsigned HighWidth = PatternWidth + ChainLengthWidth - LengthSplit;
  localparam int unsigned SumWidth = PatternWidth + 1;

  // Request choice
  logic [Clusters-1:0] urgent;
  logic [Clusters-1:0] urgent_grant;
  logic [ClusterIndexWidth-1:0] urgent_index;
  logic urgent_valid;
  logic [Clusters-1:0][RefillNeedWidth-1:0] spare_need;
  logic [TreeLevels:0][TreeLeaves-1:0][RefillNeedWidth-1:0] tree_need;
  logic [TreeLevels:0][TreeLeaves-1:0][ClusterIndexWidth-1:0] tree_index;
  logic spare_choice_valid;
  logic [ClusterIndexWidth-1:0] spare_choice;
  logic spare_valid_q;
  logic [ClusterIndexWidth-1:0] spare_index_q;
  logic spare_valid;
  logic [Clusters-1:0] arb_grant;
  logic [ClusterIndexWidth-1:0] arb_index;
  logic arb_valid;
  logic load;
  logic load_desc;
  logic [ClusterWidth-1:0] grant_cluster;

  // AR register and tracker
  axi_ax_t ar_q;
  logic ar_valid_q;
  logic run_q;
  logic track_in_ready;
  logic track_out_valid;
  read_track_t track_in;
  read_track_t track;
  logic [TrackCountWidth-1:0] track_count;
  logic [ReadCountWidth-1:0] outstanding_q;

  // R beats
  logic beat;
  logic beat_last;
  logic beat_error;
  logic [BeatIndexWidth-1:0] beat_q;

  // Descriptor buffer and check
  logic desc_valid_q;
  logic [ClusterWidth-1:0] desc_cluster_q;
  logic [AxiDataWidth-1:0] desc_word_q;
  logic desc_error_q;
  logic check_valid_q;
  logic [ClusterWidth-1:0] check_cluster_q;
  logic check_error_q;
  pdma_desc_t check_desc_q;
  logic [LowWidth-1:0] check_low_q;
  logic [HighWidth-1:0] check_high_q;
  logic [SumWidth-1:0] check_sum_q;
  logic check_formed_q;
  logic verdict_valid_q;
  logic [ClusterWidth-1:0] verdict_cluster_q;
  logic verdict_error_q;
  logic verdict_formed_q;
  pdma_desc_t verdict_desc_q;
  logic [ProductWidth-1:0] product_q;
  logic [PacketCountWidth-1:0] packets_q;

  // ==========================================================================
  // Request choice
  // ==========================================================================

  // Descriptor fetches and the data reads of clusters below their refill target
  // go first, by round robin. A cluster never asks for a fetch and a data read
  // together, because data is read only for an admitted job.
  always_comb begin
    for (int unsigned c = 0; c < Clusters; c++) begin
      urgent[c] = fetch_req_i[c] || (read_req_i[c] && below_target_i[c] && free_any_i);
    end
  end

  // Other free slots go to the cluster of largest need. The choice is
  // registered to keep the comparison tree off the AR load, and is checked
  // again against the requests of the load cycle.
  always_comb begin
    for (int unsigned c = 0; c < Clusters; c++) begin
      spare_need[c] = read_req_i[c] ? need_i[c] : '0;
    end
  end

  // Comparison tree, ties to the lower index
  always_comb begin
    tree_need  = '0;
    tree_index = '0;
    for (int unsigned c = 0; c < Clusters; c++) begin
      tree_need[0][c]  = spare_need[c];
      tree_index[0][c] = ClusterIndexWidth'(c);
    end
    for (int unsigned l = 0; l < TreeLevels; l++) begin
      for (int unsigned n = 0; n < (TreeLeaves >> (l + 1)); n++) begin
        if (tree_need[l][2*n+1] > tree_need[l][2*n]) begin
          tree_need[l+1][n]  = tree_need[l][2*n+1];
          tree_index[l+1][n] = tree_index[l][2*n+1];
        end else begin
          tree_need[l+1][n]  = tree_need[l][2*n];
          tree_index[l+1][n] = tree_index[l][2*n];
        end
      end
    end
  end

  assign spare_choice_valid = (tree_need[TreeLevels][0] != '0);
  assign spare_choice       = tree_index[TreeLevels][0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spare_valid_q <= 1'b0;
      spare_index_q <= '0;
    end else begin
      spare_valid_q <= spare_choice_valid;
      spare_index_q <= spare_choice;
    end
  end

  assign spare_valid = spare_valid_q && read_req_i[spare_index_q] &&
                       below_cap_i[spare_index_q] && free_any_i;

  // An AR is loaded only while the register is empty. A data read holds the R
  // channel for four cycles, so one AR every other cycle is enough.
  assign load = run_q && !ar_valid_q && track_in_ready && arb_valid;

  hw_rr_arb #(
      .Num(Clusters)
  ) u_urgent_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (urgent),
      .advance_i(load && urgent_valid),
      .grant_o  (urgent_grant),
      .index_o  (urgent_index),
      .valid_o  (urgent_valid)
  );

  assign arb_valid = urgent_valid || spare_valid;

  always_comb begin
    if (urgent_valid) begin
      arb_grant = urgent_grant;
      arb_index = urgent_index;
    end else begin
      arb_grant = '0;
      arb_grant[spare_index_q] = 1'b1;
      arb_index = spare_index_q;
    end
  end

  assign grant_cluster   = ClusterWidth'(arb_index);
  assign load_desc       = ((arb_grant & fetch_req_i) != '0);
  assign fetch_grant_o   = load ? (arb_grant & fetch_req_i) : '0;
  assign read_grant_o    = load ? (arb_grant & ~fetch_req_i) : '0;
  assign alloc_o         = load && !load_desc;
  assign alloc_cluster_o = grant_cluster;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_q       <= '0;
      ar_valid_q <= 1'b0;
      run_q      <= 1'b0;
    end else begin
      run_q <= 1'b1;
      if (ar_valid_q && ar_ready_i) begin
        ar_valid_q <= 1'b0;
      end
      if (load) begin
        ar_valid_q <= 1'b1;
        ar_q       <= '0;
        ar_q.size  <= AxiSizeBeat;
        ar_q.burst <= AxiBurstIncr;
        ar_q.cache <= AxiCacheModifiable;
        if (load_desc) begin
          ar_q.addr <= {desc_addr_i[arb_index], DescLsb'(0)};
          ar_q.len  <= AxiLenDesc;
        end else begin
          ar_q.addr <= {read_block_i[arb_index], BlockLsb'(0)};
          ar_q.len  <= AxiLenData;
        end
      end
    end
  end

  assign ar_o             = ar_q;
  assign ar_valid_o       = ar_valid_q;

  // ==========================================================================
  // Reads in flight
  // ==========================================================================

  assign track_in.desc    = load_desc;
  assign track_in.cluster = grant_cluster;
  assign track_in.slot    = alloc_slot_i;

  // Entries are taken when the AR is loaded, so the register and the reads in
  // flight never pass 16 together.
  hw_fifo #(
      .Width($bits(read_track_t)),
      .Depth(MaxReadsOutstanding)
  ) u_track (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (load),
      .in_ready_o (track_in_ready),
      .in_data_i  (track_in),
      .out_valid_o(track_out_valid),
      .out_ready_i(beat && beat_last),
      .out_data_o (track),
      .count_o    (track_count)
  );

  // AR to last R beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + ReadCountWidth'(ar_valid_q && ar_ready_i) -
                       ReadCountWidth'(beat && beat_last);
    end
  end

  assign outstanding_o = outstanding_q;

  // ==========================================================================
  // R beats
  // ==========================================================================

  // Every beat has its place reserved, a slot or the descriptor buffer, so R is
  // never held off.
  assign r_ready_o     = run_q;
  assign beat          = r_valid_i && r_ready_o;
  assign beat_last     = track.desc || (beat_q == BeatIndexWidth'(DataBeats - 1));
  assign beat_error    = axi_error(r_i.resp);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (beat) begin
      beat_q <= beat_last ? '0 : beat_q + 1'b1;
    end
  end

  assign beat_valid_o = beat && !track.desc;
  assign beat_data_o  = r_i.data;
  assign beat_slot_o  = track.slot;
  assign beat_index_o = beat_q;
  assign error_resp_o = beat && beat_error;

  // Drop reads of ended jobs
  always_comb begin
    data_error_o = '0;
    if (beat && !track.desc && beat_error && !discarded_i[track.slot]) begin
      data_error_o[ClusterIndexWidth'(track.cluster)] = 1'b1;
    end
  end

  // ==========================================================================
  // Descriptor check
  // ==========================================================================

  pdma_desc_t held_desc;
  logic [AxiAddrWidth:0] end_addr;

  assign held_desc = pdma_desc_t'(desc_word_q);
  assign end_addr  = {1'b0, held_desc.addr} + {1'b0, held_desc.length};

  // Single-beat descriptor read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_valid_q   <= 1'b0;
      desc_cluster_q <= '0;
      desc_word_q    <= '0;
      desc_error_q   <= 1'b0;
    end else begin
      desc_valid_q <= beat && track.desc;
      if (beat && track.desc) begin
        desc_cluster_q <= track.cluster;
        desc_word_q    <= r_i.data;
        desc_error_q   <= beat_error;
      end
    end
  end

  // Counts, end address, zeros
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q   <= 1'b0;
      check_cluster_q <= '0;
      check_error_q   <= 1'b0;
      check_desc_q    <= '0;
      check_low_q     <= '0;
      check_high_q    <= '0;
      check_sum_q     <= '0;
      check_formed_q  <= 1'b0;
    end else begin
      check_valid_q <= desc_valid_q;
      if (desc_valid_q) begin
        check_cluster_q <= desc_cluster_q;
        check_error_q <= desc_error_q;
        check_desc_q <= held_desc;
        check_low_q <= LowWidth'(held_desc.setup.patterns) *
                       LowWidth'(held_desc.setup.length_m1[LengthSplit-1:0]);
        check_high_q <= HighWidth'(held_desc.setup.patterns) *
                        HighWidth'(held_desc.setup.length_m1[ChainLengthWidth-1:LengthSplit]);
        check_sum_q <= SumWidth'(held_desc.setup.patterns) +
                       SumWidth'(held_desc.setup.length_m1) + 1'b1;
        check_formed_q   <= (held_desc.addr[BlockLsb-1:0] == '0) &&
                            !(end_addr[AxiAddrWidth] && (end_addr[AxiAddrWidth-1:0] != '0)) &&
                            (held_desc.setup.patterns != '0) && (held_desc.setup.zero == '0) &&
                            (held_desc.ctrl.zero_low == '0) && (held_desc.ctrl.zero_high == '0) &&
                            (held_desc.ctrl.cost != '0);
      end
    end
  end

  // Slices (N + 1) * L and packets rounded up. The product is summed from the
  // two halves of N * (L - 1) and from N + L, all formed in the stage before,
  // so that the multiply is split over two stages.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_valid_q   <= 1'b0;
      verdict_cluster_q <= '0;
      verdict_error_q   <= 1'b0;
      verdict_formed_q  <= 1'b0;
      verdict_desc_q    <= '0;
      product_q         <= '0;
      packets_q         <= '0;
    end else begin
      verdict_valid_q <= check_valid_q;
      if (check_valid_q) begin
        verdict_cluster_q <= check_cluster_q;
        verdict_error_q <= check_error_q;
        verdict_formed_q <= check_formed_q;
        verdict_desc_q <= check_desc_q;
        product_q <= ProductWidth'(check_low_q) +
                     (ProductWidth'(check_high_q) << LengthSplit) +
                     ProductWidth'(check_sum_q);
        packets_q <= PacketCountWidth'(check_desc_q.length[AxiAddrWidth-1:BlockLsb]) +
                     PacketCountWidth'(check_desc_q.length[BlockLsb-1:0] != '0);
      end
    end
  end

  logic length_ok;
  logic [SliceCountWidth-2:0] tail_slices;

  assign length_ok = ({product_q, SliceLsb'(0)} == verdict_desc_q.length);
  assign tail_slices = verdict_desc_q.length[BlockLsb-1:LengthLsb];

  assign desc_valid_o = verdict_valid_q;
  assign desc_cluster_o = verdict_cluster_q;

  always_comb begin
    if (verdict_error_q) begin
      desc_verdict_o = DESC_AXI_ERROR;
    end else if (!verdict_formed_q || !length_ok) begin
      desc_verdict_o = DESC_MALFORMED;
    end else begin
      desc_verdict_o = DESC_OK;
    end
    desc_o = '0;
    desc_o.block = verdict_desc_q.addr[AxiAddrWidth-1:BlockLsb];
    desc_o.packets = packets_q;
    desc_o.last_slices = (tail_slices == '0) ? SliceCountWidth'(SlicesPerPacket)
                                             : SliceCountWidth'(tail_slices);
    desc_o.setup = verdict_desc_q.setup;
    desc_o.ctrl = verdict_desc_q.ctrl;
  end

  logic unused_desc;
  assign unused_desc = ^{r_i.id, r_i.last};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT_HANDSHAKE(ReadArHandshake_A, ar_valid_o, ar_ready_i, ar_o)
  `HW_ASSERT(ReadOutstandingLimit_A, outstanding_q <= ReadCountWidth'(MaxReadsOutstanding))
  `HW_ASSERT(ReadTrackCoversOutstanding_A, 32'(track_count) == 32'(outstanding_q) + 32'(ar_valid_q))
  `HW_ASSERT(ReadBeatExpected_A, r_valid_i |-> track_out_valid && (outstanding_q != '0))
  `HW_ASSERT(ReadLastFlag_A, beat |-> (r_i.last == beat_last))
  `HW_ASSERT(ReadIdZero_A, beat |-> (r_i.id == '0))
  `HW_ASSERT(ReadOneGrant_A, $onehot0({fetch_grant_o, read_grant_o}))
  `HW_ASSERT(ReadDataNeedsSlot_A, alloc_o |-> free_any_i && below_cap_i[arb_index])
  `HW_ASSERT(ReadUrgentFirst_A, alloc_o && !below_target_i[arb_index] |-> (urgent == '0))
  `HW_ASSERT(ReadSpareRequested_A,
             alloc_o && !urgent_valid |-> read_req_i[arb_index] && spare_valid_q)
  `HW_ASSERT(ReadNothingInReset_A, !run_q |-> !ar_valid_o && !r_ready_o)
  `HW_ASSERT(ReadDescOneBeat_A, beat && track.desc |-> r_i.last)

endmodule
