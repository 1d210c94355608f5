// ============================================================================
// hw_pdma_stage.sv  Staging RAM, its access schedule and the flit output
// ============================================================================

module hw_pdma_stage
  import hw_pkg::*;
  import hw_pdma_pkg::*;
#(
    parameter int unsigned Clusters = 4
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Pattern data beats
    input  logic                             beat_valid_i,
    input  logic        [  AxiDataWidth-1:0] beat_data_i,
    input  logic        [     SlotWidth-1:0] beat_slot_i,
    input  logic        [BeatIndexWidth-1:0] beat_index_i,
    // Slot written
    output logic                             complete_o,
    output logic        [     SlotWidth-1:0] complete_slot_o,
    // Packet takes
    input  logic                             take_valid_i,
    input  logic        [  ClusterWidth-1:0] take_cluster_i,
    input  logic        [      Clusters-1:0] setup_next_i,
    input  stream_pkt_t [      Clusters-1:0] next_pkt_i,
    input  logic        [     SlotWidth-1:0] take_slot_i,
    // Taken slot read
    output logic                             release_o,
    output logic        [     SlotWidth-1:0] release_slot_o,
    // Flits to scheduler
    output logic                             flit_valid_o,
    input  logic                             flit_ready_i,
    output pkt_flit_t                        flit_o
);

  `include "hw_assert.svh"

  localparam int unsigned QueueCountWidth = 2;
  localparam int unsigned ClusterIndexWidth = (Clusters > 1) ? $clog2(Clusters) : 1;
  localparam int unsigned WordFifoDepth = 2;
  localparam int unsigned WordCountWidth = $clog2(WordFifoDepth + 1);
  localparam int unsigned WriteQueueDepth = 3;
  // One bit wider than needed so that the FIFO's count check is not constant at
  // a depth of three.
  localparam int unsigned WriteQueueCountWidth = 3;

  // Write path
  logic [AxiDataWidth-1:0] low_half_q;
  logic low_half_valid_q;
  logic write_push;
  stage_write_t write_in;
  stage_write_t write_head;
  logic write_in_ready;
  logic write_valid;
  logic write_now;
  logic [WriteQueueCountWidth-1:0] write_count;

  // RAM port
  logic ram_req;
  logic ram_write;
  logic [StageAddrWidth-1:0] ram_addr;
  logic [StageWordWidth-1:0] ram_rdata;

  // Taken packets
  logic [ClusterIndexWidth-1:0] take_index;
  logic take_data;
  stream_pkt_t take_pkt;
  stream_read_t take_read;
  logic pkt_valid;
  logic pkt_pop;
  stream_pkt_t pkt_head;
  logic pkt_in_ready;
  logic read_entry_valid;
  logic read_pop;
  stream_read_t read_entry;
  logic read_in_ready;
  logic [QueueCountWidth-1:0] pkt_count;
  logic [QueueCountWidth-1:0] read_count;

  // Read issue and word FIFO
  logic read_now;
  logic read_word_q;
  logic read_returned_q;
  logic [StageWordWidth-1:0] word_q[WordFifoDepth];
  logic word_rd_ptr_q;
  logic word_wr_ptr_q;
  logic [WordCountWidth-1:0] word_count_q;
  logic [WordCountWidth-1:0] words_held;
  logic word_avail;
  logic [StageWordWidth-1:0] word_src;
  logic word_push;
  logic word_pop;

  // Flit register and position
  logic flit_valid_q;
  pkt_flit_t flit_q;
  logic load;
  logic [SliceCountWidth-1:0] body_left_q;
  logic [LaneWidth-1:0] lane_q;
  logic last_lane;
  logic last_body;

  // ==========================================================================
  // Write path
  // ==========================================================================

  // Beats 0 and 2 wait in the low half, and beats 1 and 3 complete a word.
  // Reads of taken packets have the port first. Three entries hold every word
  // that can wait behind them, so R is never held off.
  assign write_push = beat_valid_i && beat_index_i[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_half_valid_q <= 1'b0;
    end else if (beat_valid_i) begin
      low_half_valid_q <= !beat_index_i[0];
    end
  end

  // Data only, not reset
  always_ff @(posedge clk_i) begin
    if (beat_valid_i && !beat_index_i[0]) begin
      low_half_q <= beat_data_i;
    end
  end

  assign write_in.addr = {beat_slot_i, beat_index_i[BeatIndexWidth-1]};
  assign write_in.last = beat_index_i[BeatIndexWidth-1];
  assign write_in.data = {beat_data_i, low_half_q};

  hw_fifo #(
      .Width     ($bits(stage_write_t)),
      .Depth     (WriteQueueDepth),
      .CountWidth(WriteQueueCountWidth)
  ) u_write_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (write_push),
      .in_ready_o (write_in_ready),
      .in_data_i  (write_in),
      .out_valid_o(write_valid),
      .out_ready_i(write_now),
      .out_data_o (write_head),
      .count_o    (write_count)
  );

  assign complete_o      = write_now && write_head.last;
  assign complete_slot_o = write_head.addr[StageAddrWidth-1:1];

  // ==========================================================================
  // RAM port
  // ==========================================================================

  // Reads first, then writes
  assign write_now       = write_valid && !read_now;
  assign ram_req         = read_now || write_now;
  assign ram_write       = !read_now;
  assign ram_addr        = read_now ? {read_entry.slot, read_word_q} : write_head.addr;

  hw_ram_1p #(
      .Width(StageWordWidth),
      .Depth(StageWords)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .write_i(ram_write),
      .addr_i (ram_addr),
      .wdata_i(write_head.data),
      .rdata_o(ram_rdata)
  );

  // ==========================================================================
  // Taken packets
  // ==========================================================================

  assign take_index          = ClusterIndexWidth'(take_cluster_i);
  assign take_pkt            = next_pkt_i[take_index];
  assign take_data           = take_valid_i && !setup_next_i[take_index];
  assign take_read.slot      = take_slot_i;
  assign take_read.two_words = (take_pkt.slices > SliceCountWidth'(SlicesPerWord));

  hw_fifo #(
      .Width($bits(stream_pkt_t)),
      .Depth(2)
  ) u_pkt_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (take_valid_i),
      .in_ready_o (pkt_in_ready),
      .in_data_i  (take_pkt),
      .out_valid_o(pkt_valid),
      .out_ready_i(pkt_pop),
      .out_data_o (pkt_head),
      .count_o    (pkt_count)
  );

  hw_fifo #(
      .Width($bits(stream_read_t)),
      .Depth(2)
  ) u_read_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (take_data),
      .in_ready_o (read_in_ready),
      .in_data_i  (take_read),
      .out_valid_o(read_entry_valid),
      .out_ready_i(read_pop),
      .out_data_o (read_entry),
      .count_o    (read_count)
  );

  // ==========================================================================
  // Read issue and word FIFO
  // ==========================================================================

  // A read is issued while the FIFO, counting the word on its way, has room. The RAM
  // gives the word in the next cycle, where it can go straight to the flit register.
  assign words_held = word_count_q + WordCountWidth'(read_returned_q);
  assign read_now = read_entry_valid && (words_held < WordCountWidth'(WordFifoDepth));
  assign read_pop = read_now && (read_word_q == read_entry.two_words);
  assign release_o = read_pop;
  assign release_slot_o = read_entry.slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_word_q     <= 1'b0;
      read_returned_q <= 1'b0;
    end else begin
      read_returned_q <= read_now;
      if (read_now) begin
        read_word_q <= !read_pop;
      end
    end
  end

  assign word_avail = (word_count_q != '0) || read_returned_q;
  assign word_src   = (word_count_q != '0) ? word_q[word_rd_ptr_q] : ram_rdata;
  assign word_push  = read_returned_q && !((word_count_q == '0) && word_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_rd_ptr_q <= 1'b0;
      word_wr_ptr_q <= 1'b0;
      word_count_q  <= '0;
    end else begin
      if (word_push) begin
        word_wr_ptr_q <= !word_wr_ptr_q;
      end
      if (word_pop && (word_count_q != '0)) begin
        word_rd_ptr_q <= !word_rd_ptr_q;
      end
      word_count_q <= word_count_q + WordCountWidth'(word_push) -
                      WordCountWidth'(word_pop && (word_count_q != '0));
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_push) begin
      word_q[word_wr_ptr_q] <= ram_rdata;
    end
  end

  // ==========================================================================
  // Flit output
  // ==========================================================================

  assign load = !flit_valid_q || flit_ready_i;

  // Body flits by lane
  assign last_lane = (lane_q == LaneWidth'(SlicesPerWord - 1));
  assign last_body = (body_left_q == SliceCountWidth'(1));
  assign word_pop = load && (body_left_q != '0) && word_avail && (last_lane || last_body);
  assign pkt_pop = load && (body_left_q == '0) && pkt_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_valid_q <= 1'b0;
      flit_q       <= '0;
      body_left_q  <= '0;
      lane_q       <= '0;
    end else if (load) begin
      if (body_left_q != '0) begin
        flit_valid_q <= word_avail;
        if (word_avail) begin
          flit_q.head    <= 1'b0;
          flit_q.tail    <= last_body;
          flit_q.payload <= word_src[lane_q*PayloadWidth+:PayloadWidth];
          body_left_q    <= body_left_q - 1'b1;
          lane_q         <= lane_q + 1'b1;
        end
      end else begin
        flit_valid_q <= pkt_valid;
        if (pkt_valid) begin
          flit_q.head    <= 1'b1;
          flit_q.tail    <= (pkt_head.slices == '0);
          flit_q.payload <= PayloadWidth'(pkt_head.head);
          body_left_q    <= pkt_head.slices;
          lane_q         <= '0;
        end
      end
    end
  end

  assign flit_valid_o = flit_valid_q;
  assign flit_o       = flit_q;

  logic unused_counts;
  assign unused_counts = ^{write_count, pkt_count, read_count, take_cluster_i};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT_HANDSHAKE(StageFlitHandshake_A, flit_valid_o, flit_ready_i, flit_o)
  `HW_ASSERT(StageTakeRoom_A, take_valid_i |-> pkt_in_ready)
  `HW_ASSERT(StageReadRoom_A, take_data |-> read_in_ready)
  `HW_ASSERT(StageWordRoom_A, word_count_q <= WordCountWidth'(WordFifoDepth))
  `HW_ASSERT(StageWriteRoom_A, write_push |-> write_in_ready)
  `HW_ASSERT(StageOnePortAccess_A, !(read_now && write_now))
  `HW_ASSERT(StageBeatsInOrder_A, beat_valid_i |-> (beat_index_i[0] == low_half_valid_q))
  `HW_ASSERT(StageNoBubble_A, load && (body_left_q != '0) |-> word_avail)

  // Packet framing
  logic in_packet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
    end else if (flit_valid_o && flit_ready_i) begin
      in_packet_q <= !flit_o.tail;
    end
  end

  `HW_ASSERT(StageWholePackets_A, flit_valid_o |-> (flit_o.head == !in_packet_q))

endmodule
