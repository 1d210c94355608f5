// ============================================================================
// hw_sched_stream.sv  Packet streamer onto the injection link
// ============================================================================

module hw_sched_stream
  import hw_pkg::*;
  import hw_sched_pkg::*;
(
    input  logic                                                                 clk_i,
    input  logic                                                                 rst_ni,
    // Chosen packet or idle time
    input  logic                                                                 push_i,
    input  choice_t                                                              choice_i,
    output logic                                                                 slot_free_o,
    input  logic      [      NumHosts-1:0][MaxPacketFlits-1:0][PayloadWidth-1:0] payload_i,
    // Flits of packets taken from the DMA
    input  logic                                                                 dma_valid_i,
    output logic                                                                 dma_ready_o,
    input  pkt_flit_t                                                            dma_flit_i,
    // NI client side, and the NI holding no SCAN flit
    output logic      [      NumVnets-1:0]                                       tx_valid_o,
    input  logic      [      NumVnets-1:0]                                       tx_ready_i,
    output pkt_flit_t [      NumVnets-1:0]                                       tx_flit_o,
    input  logic                                                                 ni_empty_i,
    // Tail of a host packet accepted
    output logic                                                                 sent_o,
    output logic      [HostIndexWidth-1:0]                                       sent_host_o
);

  `include "hw_assert.svh"

  localparam int unsigned ChoiceCountWidth = $clog2(ChoiceDepth + 1);
  localparam int unsigned SkidCountWidth = $clog2(SkidDepth + 1);
  localparam int unsigned OpenWidth = $clog2(ChoiceDepth + 1);

  // Choices, the oldest being streamed
  logic choice_ready;
  logic current_valid;
  choice_t current;
  logic [ChoiceCountWidth-1:0] choice_count;
  logic [SlotWidth-1:0] index_q;
  logic [SlotWidth-1:0] last;
  logic idle_run;
  logic advance;
  logic current_done;

  // DMA flits
  logic out_of_reset_q;
  logic skid_push;
  logic skid_ready;
  logic skid_valid;
  logic skid_pop;
  pkt_flit_t skid_flit;
  logic [SkidCountWidth-1:0] skid_count;
  logic [OpenWidth-1:0] dma_open_q;
  logic dma_take;
  logic dma_tail;

  // Output flit
  logic out_valid_q;
  vnet_e out_vnet_q;
  source_e out_source_q;
  logic [HostIndexWidth-1:0] out_host_q;
  pkt_flit_t out_flit_q;
  logic [PayloadWidth-1:0] host_payload;
  logic flit_ready;
  logic out_accept;
  logic out_load;
  logic load_flit;

  // Whole-packet check
  logic open_q;
  vnet_e open_vnet_q;

  // ==========================================================================
  // Choices
  // ==========================================================================

  // Two choices at most: the one being streamed and the next, which the DMA
  // has had time to present by the time the first one ends
  hw_fifo #(
      .Width($bits(choice_t)),
      .Depth(ChoiceDepth)
  ) u_choices (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (push_i),
      .in_ready_o (choice_ready),
      .in_data_i  (choice_i),
      .out_valid_o(current_valid),
      .out_ready_i(current_done),
      .out_data_o (current),
      .count_o    (choice_count)
  );

  assign slot_free_o = choice_ready;

  // ==========================================================================
  // DMA flits
  // ==========================================================================

  // Flits are buffered ahead of need, so the DMA sees a ready that depends
  // on no link input. Nothing is taken before the first cycle after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign skid_push   = dma_valid_i && out_of_reset_q;
  assign dma_ready_o = skid_ready && out_of_reset_q;

  hw_fifo #(
      .Width($bits(pkt_flit_t)),
      .Depth(SkidDepth)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (skid_push),
      .in_ready_o (skid_ready),
      .in_data_i  (dma_flit_i),
      .out_valid_o(skid_valid),
      .out_ready_i(skid_pop),
      .out_data_o (skid_flit),
      .count_o    (skid_count)
  );

  // Packets taken and not yet fully received from the DMA
  assign dma_take = push_i && (choice_i.source == SOURCE_DMA);
  assign dma_tail = dma_valid_i && dma_ready_o && dma_flit_i.tail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dma_open_q <= '0;
    end else begin
      dma_open_q <= dma_open_q + OpenWidth'(dma_take) - OpenWidth'(dma_tail);
    end
  end

  // ==========================================================================
  // Packet being read out
  // ==========================================================================

  assign out_accept = out_valid_q && tx_ready_i[out_vnet_q];
  assign out_load   = !out_valid_q || out_accept;

  always_comb begin
    flit_ready = 1'b0;
    unique case (current.source)
      SOURCE_HOST: flit_ready = 1'b1;
      SOURCE_DMA:  flit_ready = skid_valid;
      default:     flit_ready = 1'b0;
    endcase
  end

  // Packets run one count a flit. Idle time runs one count a cycle once the
  // NI has sent every SCAN flit handed to it, so that a slot holds the mesh
  // idle also while the mesh limits the rate at which the NI sends.
  assign load_flit = current_valid && out_load && flit_ready;
  assign idle_run = current_valid && (current.source == SOURCE_IDLE) && !out_valid_q && ni_empty_i;
  assign advance = load_flit || idle_run;
  assign last = current.length - 1'b1;
  assign current_done = advance && (index_q == last);
  assign skid_pop = load_flit && (current.source == SOURCE_DMA);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
    end else if (current_done) begin
      index_q <= '0;
    end else if (advance) begin
      index_q <= index_q + 1'b1;
    end
  end

  // ==========================================================================
  // Output flit
  // ==========================================================================

  always_comb begin
    host_payload = '0;
    for (int unsigned i = 0; i < MaxPacketFlits; i++) begin
      if (index_q == SlotWidth'(i)) begin
        host_payload = payload_i[current.host][i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_vnet_q   <= VNET_CTRL;
      out_source_q <= SOURCE_HOST;
      out_host_q   <= '0;
      out_flit_q   <= '0;
    end else if (out_load) begin
      out_valid_q <= load_flit;
      if (load_flit) begin
        out_vnet_q <= current.vnet;
        out_source_q <= current.source;
        out_host_q <= current.host;
        out_flit_q.head <= (index_q == '0);
        out_flit_q.tail <= (index_q == last);
        out_flit_q.payload <= (current.source == SOURCE_DMA) ? skid_flit.payload : host_payload;
      end
    end
  end

  always_comb begin
    for (int unsigned v = 0; v < NumVnets; v++) begin
      tx_valid_o[v] = out_valid_q && (out_vnet_q == vnet_e'(v));
      tx_flit_o[v]  = out_flit_q;
    end
  end

  assign sent_o      = out_accept && out_flit_q.tail && (out_source_q == SOURCE_HOST);
  assign sent_host_o = out_host_q;

  logic unused_count;
  assign unused_count = ^{choice_count, skid_count};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= 1'b0;
      open_vnet_q <= VNET_CTRL;
    end else if (out_accept) begin
      open_q      <= !out_flit_q.tail;
      open_vnet_q <= out_vnet_q;
    end
  end

  for (genvar v = 0; v < NumVnets; v++) begin : gen_tx_assert
    `HW_ASSERT_HANDSHAKE(StreamTxHandshake_A, tx_valid_o[v], tx_ready_i[v], tx_flit_o[v])
  end

  `HW_ASSERT_HANDSHAKE(StreamDmaHandshake_A, dma_valid_i, dma_ready_o, dma_flit_i)
  `HW_ASSERT(StreamPushWhenFree_A, push_i |-> slot_free_o)
  `HW_ASSERT(
      StreamPushLength_A,
      push_i && choice_i.source != SOURCE_IDLE |-> choice_i.length inside {[1 : MaxPacketFlits]})
  `HW_ASSERT(StreamPushIdleLength_A,
             push_i && choice_i.source == SOURCE_IDLE |-> choice_i.length != '0)
  `HW_ASSERT(StreamPushVnet_A, push_i |-> choice_i.vnet inside {VNET_CTRL, VNET_SCAN})
  `HW_ASSERT(StreamDmaScan_A,
             push_i && choice_i.source == SOURCE_DMA |-> choice_i.vnet == VNET_SCAN)
  `HW_ASSERT(StreamTwoTakes_A, dma_open_q <= OpenWidth'(ChoiceDepth))
  `HW_ASSERT(StreamDmaFlitTaken_A, dma_valid_i |-> dma_open_q != '0)
  `HW_ASSERT(
      StreamDmaTailMatches_A,
      skid_pop |-> (skid_flit.tail == (index_q == last)) && (skid_flit.head == (index_q == '0)))
  `HW_ASSERT(StreamHeadOpens_A, out_valid_q && !open_q |-> out_flit_q.head)
  `HW_ASSERT(StreamWholePacket_A,
             out_valid_q && open_q |-> !out_flit_q.head && (out_vnet_q == open_vnet_q))
  `HW_ASSERT(StreamCtrlScanOnly_A, tx_valid_o[VNET_REQ] == 1'b0 && tx_valid_o[VNET_RSP] == 1'b0)

endmodule
