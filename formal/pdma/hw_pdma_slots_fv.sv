// ============================================================================
// hw_pdma_slots_fv.sv  DMA staging slots with the read side and stage
// ============================================================================

module hw_pdma_slots_fv
  import hw_pkg::*;
  import hw_pdma_pkg::*;
#(
    localparam int unsigned Clusters = 2
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic                                           ar_ready_i,
    input axi_r_t                                         r_i,
    input logic                                           r_valid_i,
    input logic        [    Clusters-1:0]                 fetch_req_i,
    input logic        [    Clusters-1:0][DescBaseWidth-1:0] desc_addr_i,
    input logic        [    Clusters-1:0]                 read_req_i,
    input logic        [    Clusters-1:0][   BlockWidth-1:0] read_block_i,
    input logic        [    Clusters-1:0]                 discard_i,
    input logic        [    Clusters-1:0][  WeightWidth-1:0] weight_i,
    input logic                                           take_valid_i,
    input logic        [ClusterWidth-1:0]                 take_cluster_i,
    input logic        [    Clusters-1:0]                 setup_next_i,
    input stream_pkt_t [    Clusters-1:0]                 next_pkt_i,
    input logic                                           flit_ready_i
);

  `include "hw_assert.svh"

  localparam int unsigned ClusterIndexWidth = $clog2(Clusters);

  axi_ax_t ar;
  logic ar_valid;
  logic r_ready;
  logic [Clusters-1:0] fetch_grant;
  logic [Clusters-1:0] read_grant;
  logic desc_valid;
  logic [ClusterWidth-1:0] desc_cluster;
  desc_verdict_e desc_verdict;
  job_desc_t desc;
  logic [Clusters-1:0] data_error;
  logic [ReadCountWidth-1:0] outstanding;
  logic error_resp;

  logic alloc;
  logic [ClusterWidth-1:0] alloc_cluster;
  logic free_any;
  logic [SlotWidth-1:0] alloc_slot;
  logic [Clusters-1:0] below_target;
  logic [Clusters-1:0] below_cap;
  logic [Clusters-1:0][RefillNeedWidth-1:0] need;
  logic [Clusters-1:0] ready;
  logic [StagingSlots-1:0] discarded;
  logic [SlotCountWidth-1:0] used;

  logic beat_valid;
  logic [AxiDataWidth-1:0] beat_data;
  logic [SlotWidth-1:0] beat_slot;
  logic [BeatIndexWidth-1:0] beat_index;
  logic complete;
  logic [SlotWidth-1:0] complete_slot;
  logic release_slot;
  logic [SlotWidth-1:0] released_slot;
  logic [ClusterIndexWidth-1:0] take_index;
  logic take_data;
  logic [SlotWidth-1:0] take_slot;
  logic flit_valid;
  pkt_flit_t flit;

  // ==========================================================================
  // Read side, slot lists and staging buffer, joined as in hw_pdma
  // ==========================================================================

  hw_pdma_read #(
      .Clusters(Clusters)
  ) u_read (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ar_o           (ar),
      .ar_valid_o     (ar_valid),
      .ar_ready_i     (ar_ready_i),
      .r_i            (r_i),
      .r_valid_i      (r_valid_i),
      .r_ready_o      (r_ready),
      .fetch_req_i    (fetch_req_i),
      .desc_addr_i    (desc_addr_i),
      .fetch_grant_o  (fetch_grant),
      .read_req_i     (read_req_i),
      .read_block_i   (read_block_i),
      .read_grant_o   (read_grant),
      .below_target_i (below_target),
      .below_cap_i    (below_cap),
      .need_i         (need),
      .free_any_i     (free_any),
      .alloc_slot_i   (alloc_slot),
      .alloc_o        (alloc),
      .alloc_cluster_o(alloc_cluster),
      .discarded_i    (discarded),
      .desc_valid_o   (desc_valid),
      .desc_cluster_o (desc_cluster),
      .desc_verdict_o (desc_verdict),
      .desc_o         (desc),
      .beat_valid_o   (beat_valid),
      .beat_data_o    (beat_data),
      .beat_slot_o    (beat_slot),
      .beat_index_o   (beat_index),
      .data_error_o   (data_error),
      .outstanding_o  (outstanding),
      .error_resp_o   (error_resp)
  );

  assign take_index = ClusterIndexWidth'(take_cluster_i);
  assign take_data  = take_valid_i && !setup_next_i[take_index];

  hw_pdma_slots #(
      .Clusters(Clusters)
  ) u_slots (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_i        (alloc),
      .alloc_cluster_i(alloc_cluster),
      .free_any_o     (free_any),
      .alloc_slot_o   (alloc_slot),
      .complete_i     (complete),
      .complete_slot_i(complete_slot),
      .take_i         (take_data),
      .take_cluster_i (take_cluster_i),
      .take_slot_o    (take_slot),
      .release_i      (release_slot),
      .release_slot_i (released_slot),
      .discard_i      (discard_i),
      .weight_i       (weight_i),
      .below_target_o (below_target),
      .below_cap_o    (below_cap),
      .need_o         (need),
      .ready_o        (ready),
      .discarded_o    (discarded),
      .used_o         (used)
  );

  hw_pdma_stage #(
      .Clusters(Clusters)
  ) u_stage (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .beat_valid_i   (beat_valid),
      .beat_data_i    (beat_data),
      .beat_slot_i    (beat_slot),
      .beat_index_i   (beat_index),
      .complete_o     (complete),
      .complete_slot_o(complete_slot),
      .take_valid_i   (take_valid_i),
      .take_cluster_i (take_cluster_i),
      .setup_next_i   (setup_next_i),
      .next_pkt_i     (next_pkt_i),
      .take_slot_i    (take_slot),
      .release_o      (release_slot),
      .release_slot_o (released_slot),
      .flit_valid_o   (flit_valid),
      .flit_ready_i   (flit_ready_i),
      .flit_o         (flit)
  );

  logic unused_outputs;
  assign unused_outputs = ^{ar, fetch_grant, read_grant, desc_valid, desc_cluster, desc_verdict,
                            desc, data_error, error_resp, used, flit_valid, flit};

`ifdef FORMAL
  `include "hw_fv_reset.svh"

  // ==========================================================================
  // Memory
  // ==========================================================================

  `include "hw_pdma_fv_read_port.svh"

  // ==========================================================================
  // Rings and scheduler
  // ==========================================================================

  // A ring that discards is granted no data read and offers no packet in
  // that cycle. A take names a cluster of the build and a data take finds a
  // ready packet. The scheduler takes a packet only while the stage's take
  // queues have room, and the write queue has room for every word (the
  // stage's own assertions check both in simulation).
  always_comb begin
    assume (!(alloc && discard_i[ClusterIndexWidth'(alloc_cluster)]));
    if (take_valid_i) begin
      assume (32'(take_cluster_i) < Clusters);
      assume (!discard_i[take_index]);
      assume (setup_next_i[take_index] || ready[take_index]);
      assume (u_stage.pkt_in_ready);
      assume (!take_data || u_stage.read_in_ready);
    end
    if (u_stage.write_push) begin
      assume (u_stage.write_in_ready);
    end
  end

  // ==========================================================================
  // List positions
  // ==========================================================================

  // Each slot keeps the sequence number that it took on joining its list,
  // and each list the number of its head, so a slot's place in its list is
  // the difference. Lists hold at most 16 slots, and 5 bits tell every
  // place apart. A slot joins its list in the cycle after its allocation.
  localparam int unsigned SeqWidth = 5;

  logic [StagingSlots-1:0][SeqWidth-1:0] f_seq_q;
  logic [Clusters-1:0][SeqWidth-1:0] f_head_seq_q;
  logic [ClusterIndexWidth-1:0] f_join_index;

  assign f_join_index = ClusterIndexWidth'(u_slots.join_cluster_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      f_head_seq_q <= '0;
    end else begin
      for (int unsigned c = 0; c < Clusters; c++) begin
        if (take_data && (take_index == ClusterIndexWidth'(c))) begin
          f_head_seq_q[c] <= f_head_seq_q[c] + 1'b1;
        end
      end
      if (u_slots.join_q) begin
        f_seq_q[u_slots.join_slot_q] <= f_head_seq_q[f_join_index]
            + SeqWidth'(u_slots.list_count_q[f_join_index]);
      end
    end
  end

  // ==========================================================================
  // Slot views
  // ==========================================================================

  localparam int unsigned TrackDepth = MaxReadsOutstanding;
  localparam int unsigned WriteDepth = 3;
  localparam int unsigned TakeDepth = 2;
  localparam int unsigned Pending = WriteDepth + TrackDepth;
  localparam int unsigned TrackPtrWidth = $clog2(TrackDepth);
  localparam int unsigned TrackCountWidth = $clog2(TrackDepth + 1);
  localparam int unsigned AgeWidth = $clog2(Pending);

  slot_state_e [StagingSlots-1:0] f_state;
  logic [StagingSlots-1:0] f_listed;
  logic [StagingSlots-1:0][ClusterIndexWidth-1:0] f_owner;
  logic [StagingSlots-1:0][SeqWidth-1:0] f_place;

  always_comb begin
    for (int unsigned s = 0; s < StagingSlots; s++) begin
      f_state[s]  = u_slots.state_q[s];
      f_listed[s] = (f_state[s] == SLOT_READY)
                    || ((f_state[s] == SLOT_READING) && !u_slots.discarded_q[s]
                        && !(u_slots.join_q && (u_slots.join_slot_q == SlotWidth'(s))));
      f_owner[s]  = ClusterIndexWidth'(u_slots.owner_q[s]);
      f_place[s]  = f_seq_q[s] - f_head_seq_q[f_owner[s]];
    end
  end

  // ==========================================================================
  // Reads whose completion is pending, oldest first
  // ==========================================================================

  // Last words in the write queue come first, then the data reads of the
  // tracker. Age is the distance from the read pointer.
  logic [Pending-1:0] f_pend_valid;
  logic [Pending-1:0][SlotWidth-1:0] f_pend_slot;
  logic [Pending-1:0][AgeWidth-1:0] f_pend_age;
  logic [TakeDepth-1:0] f_take_valid;
  logic [TakeDepth-1:0][SlotWidth-1:0] f_take_slot;

  for (genvar k = 0; k < WriteDepth; k++) begin : gen_write_view
    stage_write_t entry;
    logic [1:0] age;

    assign entry = u_stage.u_write_queue.mem_q[k];
    assign age = (2'(k) >= u_stage.u_write_queue.rd_ptr_q)
                 ? 2'(k) - u_stage.u_write_queue.rd_ptr_q
                 : 2'(k) + 2'(WriteDepth) - u_stage.u_write_queue.rd_ptr_q;
    assign f_pend_valid[k] = (3'(age) < u_stage.u_write_queue.count_q) && entry.last;
    assign f_pend_slot[k] = entry.addr[StageAddrWidth-1:1];
    assign f_pend_age[k] = AgeWidth'(age);
  end

  for (genvar k = 0; k < TrackDepth; k++) begin : gen_track_view
    read_track_t entry;
    logic [TrackPtrWidth-1:0] age;

    assign entry = u_read.u_track.mem_q[k];
    assign age = TrackPtrWidth'(k) - u_read.u_track.rd_ptr_q;
    assign f_pend_valid[WriteDepth+k] = (TrackCountWidth'(age) < u_read.u_track.count_q)
                                        && !entry.desc;
    assign f_pend_slot[WriteDepth+k] = entry.slot;
    assign f_pend_age[WriteDepth+k] = AgeWidth'(WriteDepth) + AgeWidth'(age);
  end

  for (genvar k = 0; k < TakeDepth; k++) begin : gen_take_view
    stream_read_t entry;

    assign entry = u_stage.u_read_queue.mem_q[k];
    assign f_take_valid[k] = ((1'(k) - u_stage.u_read_queue.rd_ptr_q) == 1'b0)
                             ? (u_stage.u_read_queue.count_q != '0)
                             : (u_stage.u_read_queue.count_q == 2'd2);
    assign f_take_slot[k] = entry.slot;
  end

  // Holders of each slot, and the order of the pending reads of listed
  // slots
  logic [StagingSlots-1:0] f_pend_held;
  logic [StagingSlots-1:0] f_take_held;
  logic [Pending-1:0] f_pend_listed;
  logic [Pending-1:0][ClusterIndexWidth-1:0] f_pend_owner;
  logic [Pending-1:0][SeqWidth-1:0] f_pend_place;
  logic [Pending-1:0][Pending-1:0] f_pend_before;

  always_comb begin
    for (int unsigned s = 0; s < StagingSlots; s++) begin
      f_pend_held[s] = 1'b0;
      f_take_held[s] = 1'b0;
      for (int unsigned k = 0; k < Pending; k++) begin
        f_pend_held[s] |= f_pend_valid[k] && (f_pend_slot[k] == SlotWidth'(s));
      end
      for (int unsigned k = 0; k < TakeDepth; k++) begin
        f_take_held[s] |= f_take_valid[k] && (f_take_slot[k] == SlotWidth'(s));
      end
    end

    for (int unsigned k = 0; k < Pending; k++) begin
      f_pend_listed[k] = f_pend_valid[k] && f_listed[f_pend_slot[k]];
      f_pend_owner[k]  = f_owner[f_pend_slot[k]];
      f_pend_place[k]  = f_place[f_pend_slot[k]];
    end

    // Entry j is a pending read of a listed slot of the same cluster as
    // entry k, and older
    for (int unsigned k = 0; k < Pending; k++) begin
      for (int unsigned j = 0; j < Pending; j++) begin
        f_pend_before[k][j] = f_pend_listed[j] && (f_pend_owner[j] == f_pend_owner[k]);
        if ((j < WriteDepth) != (k < WriteDepth)) begin
          f_pend_before[k][j] &= (j < WriteDepth);
        end else begin
          f_pend_before[k][j] &= (f_pend_age[j] < f_pend_age[k]);
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Immediate assertions, so that each step is checked on its own state
  // rather than on the one before the clock edge

  // The assertions of hw_pdma_slots: a slot is allocated only when free, and
  // every completion, take and release finds its slot in the state that it
  // leaves.
  always_comb begin
    if (!f_first) begin
      SlotsAllocFree_P :
      assert (!alloc || (free_any && (f_state[alloc_slot] == SLOT_FREE)));
      SlotsCompleteReading_P :
      assert (!complete || (f_state[complete_slot] == SLOT_READING));
      SlotsTakeReady_P : assert (!take_data || u_slots.take_ok);
      SlotsReleaseTaken_P :
      assert (!release_slot || (f_state[released_slot] == SLOT_TAKEN));
      SlotsAllocApart_P : assert (!alloc || !u_slots.join_q);
      SlotsJoinReading_P :
      assert (!u_slots.join_q || ((f_state[u_slots.join_slot_q] == SLOT_READING)
                                  && !u_slots.discarded_q[u_slots.join_slot_q]));
    end
  end

  // ==========================================================================
  // Lemmas
  // ==========================================================================

  always_comb begin
    if (!f_first) begin
      ReadsCounted_L :
      assert ((CountWidth'(outstanding) == f_reads_q)
              && (6'(u_read.track_count) == 6'(u_read.outstanding_q) + 6'(u_read.ar_valid_q))
              && (u_read.u_track.count_q <= TrackCountWidth'(TrackDepth)));

      // FIFO pointers agree with their counts
      QueuePointers_L :
      assert ((u_read.u_track.wr_ptr_q
               == u_read.u_track.rd_ptr_q + TrackPtrWidth'(u_read.u_track.count_q))
              && (u_stage.u_write_queue.count_q <= 3'(WriteDepth))
              && (u_stage.u_write_queue.rd_ptr_q < 2'(WriteDepth))
              && (3'(u_stage.u_write_queue.wr_ptr_q)
                  == (3'(u_stage.u_write_queue.rd_ptr_q) + u_stage.u_write_queue.count_q)
                     % 3'(WriteDepth))
              && (u_stage.u_read_queue.count_q <= 2'(TakeDepth))
              && (u_stage.u_read_queue.wr_ptr_q
                  == u_stage.u_read_queue.rd_ptr_q + 1'(u_stage.u_read_queue.count_q)));

      SlotsFreeAny_L : assert (free_any == (u_slots.free != '0));
    end
  end

  for (genvar s = 0; s < StagingSlots; s++) begin : gen_slot_lemmas
    logic [SlotWidth-1:0] next;
    logic [SlotCountWidth-1:0] count;
    logic [SlotCountWidth-1:0] ready_count;

    assign next        = u_slots.next_q[s];
    assign count       = u_slots.list_count_q[f_owner[s]];
    assign ready_count = u_slots.ready_count_q[f_owner[s]];

    always_comb begin
      if (!f_first) begin
        // A reading slot has a pending read and a taken one a read of the
        // stage. Only a reading slot carries the discard mark.
        SlotHeld_L :
        assert ((32'(u_slots.owner_q[s]) < Clusters)
                && (!u_slots.discarded_q[s] || (f_state[s] == SLOT_READING))
                && (f_pend_held[s] == (f_state[s] == SLOT_READING))
                && (f_take_held[s] == (f_state[s] == SLOT_TAKEN)));

        // A listed slot lies inside its list, ready ones ahead, and links to
        // the next place of the same list
        SlotPlace_L :
        assert (!f_listed[s]
                || ((32'(f_place[s]) < count)
                    && ((f_state[s] == SLOT_READY) == (32'(f_place[s]) < ready_count))
                    && ((32'(f_place[s]) + 1'b1 >= count)
                        || (f_listed[next] && (f_owner[next] == f_owner[s])
                            && (f_seq_q[next] == f_seq_q[s] + 1'b1)))));
      end
    end

    for (genvar other = s + 1; other < StagingSlots; other++) begin : gen_pair
      always_comb begin
        if (!f_first) begin
          SlotPlaceOnce_L :
          assert (!f_listed[s] || !f_listed[other] || (f_owner[s] != f_owner[other])
                  || (f_seq_q[s] != f_seq_q[other]));
        end
      end
    end
  end

  for (genvar c = 0; c < Clusters; c++) begin : gen_list_lemmas
    logic [SlotWidth-1:0] head;
    logic [SlotWidth-1:0] tail;
    logic [SlotCountWidth-1:0] count;

    assign head  = u_slots.list_head_q[c];
    assign tail  = u_slots.list_tail_q[c];
    assign count = u_slots.list_count_q[c];

    always_comb begin
      if (!f_first) begin
        ListEnds_L :
        assert ((u_slots.ready_count_q[c] <= count)
                && (32'(count) <= RefillCap)
                && ((count == '0)
                    || (f_listed[head] && (f_owner[head] == ClusterIndexWidth'(c))
                        && (f_seq_q[head] == f_head_seq_q[c])
                        && f_listed[tail] && (f_owner[tail] == ClusterIndexWidth'(c))
                        && (32'(f_place[tail]) + 1'b1 == count))));
      end
    end
  end

  // Each pending read is of a reading slot and each read of the stage of a
  // taken one, no slot twice
  for (genvar k = 0; k < Pending; k++) begin : gen_pend_slot_lemmas
    always_comb begin
      if (!f_first) begin
        PendReading_L : assert (!f_pend_valid[k] || (f_state[f_pend_slot[k]] == SLOT_READING));
      end
    end

    for (genvar j = k + 1; j < Pending; j++) begin : gen_pair
      always_comb begin
        if (!f_first) begin
          PendOnce_L :
          assert (!f_pend_valid[k] || !f_pend_valid[j] || (f_pend_slot[k] != f_pend_slot[j]));
        end
      end
    end
  end

  for (genvar k = 0; k < TakeDepth; k++) begin : gen_take_lemmas
    always_comb begin
      if (!f_first) begin
        TakeTaken_L : assert (!f_take_valid[k] || (f_state[f_take_slot[k]] == SLOT_TAKEN));
      end
    end
  end

  always_comb begin
    if (!f_first) begin
      TakeOnce_L :
      assert (!f_take_valid[0] || !f_take_valid[1] || (f_take_slot[0] != f_take_slot[1]));
    end
  end

  // Reads complete in list order: the oldest pending read of a cluster is
  // for the place after its ready slots, and older reads have earlier places
  for (genvar k = 0; k < Pending; k++) begin : gen_pend_lemmas
    for (genvar j = 0; j < Pending; j++) begin : gen_older
      if (j != k) begin : gen_pair
        always_comb begin
          if (!f_first) begin
            PendingInOrder_L :
            assert (!f_pend_listed[k] || !f_pend_before[k][j]
                    || (f_pend_place[j] < f_pend_place[k]));
          end
        end
      end
    end

    always_comb begin
      if (!f_first) begin
        PendingOldest_L :
        assert (!f_pend_listed[k] || (f_pend_before[k] != '0)
                || (32'(f_pend_place[k])
                    == u_slots.ready_count_q[f_pend_owner[k]]));
      end
    end
  end
`endif

endmodule
