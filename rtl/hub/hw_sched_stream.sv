// ============================================================================
// hw_sched_stream.sv  SCAN and CTRL lanes to the controller NI
// ============================================================================

module hw_sched_stream
  import hw_pkg::*;
  import hw_sched_pkg::*;
(
    input  logic                                                                 clk_i,
    input  logic                                                                 rst_ni,
    // Chosen packet or run
    input  logic                                                                 push_i,
    input  choice_t                                                              choice_i,
    output logic                                                                 scan_free_o,
    output logic                                                                 scan_empty_o,
    output logic                                                                 ctrl_free_o,
    input  logic      [      NumHosts-1:0][MaxPacketFlits-1:0][PayloadWidth-1:0] payload_i,
    // DMA packet flits
    input  logic                                                                 dma_valid_i,
    output logic                                                                 dma_ready_o,
    input  pkt_flit_t                                                            dma_flit_i,
    // NI client side
    output logic      [      NumVnets-1:0]                                       tx_valid_o,
    input  logic      [      NumVnets-1:0]                                       tx_ready_i,
    output pkt_flit_t [      NumVnets-1:0]                                       tx_flit_o,
    // Slot timer
    input  logic                                                                 first_i,
    output logic                                                                 offer_o,
    output logic                                                                 head_loaded_o,
    output logic                                                                 handed_o,
    // Host packet tail sent
    output logic      [      NumHosts-1:0]                                       sent_o
);

  `include "hw_assert.svh"

  localparam int unsigned QueueCountWidth = $clog2(ScanQueueDepth + 1);
  localparam int unsigned SkidCountWidth = $clog2(SkidDepth + 1);
  localparam int unsigned OpenWidth = $clog2(ScanQueueDepth + 1);

  // Choice decode
  logic scan_push;
  logic ctrl_push;
  logic scan_valid;
  logic scan_done;
  choice_t scan_entry;
  logic [QueueCountWidth-1:0] scan_count;
  logic scan_packet;
  logic scan_run;

  // DMA flits
  logic out_of_reset_q;
  logic skid_push;
  logic skid_ready;
  logic skid_valid;
  logic skid_pop;
  pkt_flit_t skid_flit;
  logic dma_direct;
  logic dma_avail;
  pkt_flit_t dma_flit;
  logic [SkidCountWidth-1:0] skid_count;
  logic [OpenWidth-1:0] dma_open_q;
  logic dma_take;
  logic dma_tail;

  // SCAN lane
  logic [RunWidth-1:0] scan_index_q;
  logic [RunWidth-1:0] scan_last;
  logic scan_flit_ready;
  logic scan_load;
  logic scan_accept;
  logic scan_head_ready;
  logic idle_slot;
  logic scan_out_valid_q;
  source_e scan_out_source_q;
  logic [HostIndexWidth-1:0] scan_out_host_q;
  pkt_flit_t scan_out_flit_q;
  logic [PayloadWidth-1:0] scan_payload;

  // CTRL lane
  logic ctrl_valid_q;
  logic [HostIndexWidth-1:0] ctrl_host_q;
  logic [RunWidth-1:0] ctrl_length_q;
  logic [RunWidth-1:0] ctrl_index_q;
  logic ctrl_load;
  logic ctrl_last;
  logic ctrl_accept;
  logic ctrl_out_valid_q;
  logic [HostIndexWidth-1:0] ctrl_out_host_q;
  pkt_flit_t ctrl_out_flit_q;
  logic [PayloadWidth-1:0] ctrl_payload;

  // Whole-packet checks
  logic scan_open_q;
  logic ctrl_open_q;

  // ==========================================================================
  // Choices
  // ==========================================================================

  // Slot queue and CTRL lane
  assign ctrl_push = push_i && (choice_i.source == SOURCE_HOST) && (choice_i.vnet == VNET_CTRL);
  assign scan_push = push_i && !ctrl_push;

  hw_fifo #(
      .Width($bits(choice_t)),
      .Depth(ScanQueueDepth)
  ) u_scan_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (scan_push),
      .in_ready_o (scan_free_o),
      .in_data_i  (choice_i),
      .out_valid_o(scan_valid),
      .out_ready_i(scan_done),
      .out_data_o (scan_entry),
      .count_o    (scan_count)
  );

  assign scan_packet = scan_valid && (scan_entry.source != SOURCE_IDLE);
  assign scan_run    = scan_valid && (scan_entry.source == SOURCE_IDLE);
  assign scan_empty_o = !scan_valid;
  assign ctrl_free_o = !ctrl_valid_q;

  // ==========================================================================
  // DMA flits
  // ==========================================================================

  // Flits are buffered ahead of need so that the DMA sees a ready that depends
  // on no link input. Nothing is taken before the first cycle after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign skid_push   = dma_valid_i && out_of_reset_q && !dma_direct;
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

  // DMA packets in progress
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
  // SCAN lane
  // ==========================================================================

  // The head is loaded as soon as it is there and offered only in the first
  // cycle of a slot. It takes the slot only if it was loaded before that cycle.
  assign scan_accept = tx_valid_o[VNET_SCAN] && tx_ready_i[VNET_SCAN];
  assign scan_head_ready = scan_out_valid_q && scan_out_flit_q.head;
  assign offer_o = first_i && scan_head_ready;
  assign head_loaded_o = scan_head_ready;
  assign handed_o = offer_o && tx_ready_i[VNET_SCAN];

  // An empty buffer passes the DMA's flit straight to the lane. This wins
  // back the cycle that the registered take costs a packet chosen shortly
  // before its slot.
  assign dma_avail = skid_valid || (dma_valid_i && out_of_reset_q);
  assign dma_flit = skid_valid ? skid_flit : dma_flit_i;

  always_comb begin
    scan_flit_ready = 1'b0;
    unique case (scan_entry.source)
      SOURCE_HOST: scan_flit_ready = 1'b1;
      SOURCE_DMA:  scan_flit_ready = dma_avail;
      default:     scan_flit_ready = 1'b0;
    endcase
  end

  assign scan_last  = scan_entry.length - 1'b1;
  assign scan_load  = scan_packet && scan_flit_ready && (!scan_out_valid_q || scan_accept);
  assign skid_pop   = scan_load && (scan_entry.source == SOURCE_DMA) && skid_valid;
  assign dma_direct = scan_load && (scan_entry.source == SOURCE_DMA) && !skid_valid;

  // A run counts its slots. It takes a first cycle that finds no head waiting
  // and leaves the queue in the first cycle of its last slot.
  assign idle_slot = first_i && !scan_head_ready && scan_run;
  assign scan_done = (scan_load || idle_slot) && (scan_index_q == scan_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_index_q <= '0;
    end else if (scan_done) begin
      scan_index_q <= '0;
    end else if (scan_load || idle_slot) begin
      scan_index_q <= scan_index_q + 1'b1;
    end
  end

  always_comb begin
    scan_payload = '0;
    for (int unsigned i = 0; i < MaxPacketFlits; i++) begin
      if (scan_index_q == RunWidth'(i)) begin
        scan_payload = payload_i[scan_entry.host][i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_out_valid_q  <= 1'b0;
      scan_out_source_q <= SOURCE_HOST;
      scan_out_host_q   <= '0;
      scan_out_flit_q   <= '0;
    end else if (scan_load) begin
      scan_out_valid_q        <= 1'b1;
      scan_out_source_q       <= scan_entry.source;
      scan_out_host_q         <= scan_entry.host;
      scan_out_flit_q.head    <= (scan_index_q == '0);
      scan_out_flit_q.tail    <= (scan_index_q == scan_last);
      scan_out_flit_q.payload <=
          (scan_entry.source == SOURCE_DMA) ? dma_flit.payload : scan_payload;
    end else if (scan_accept) begin
      scan_out_valid_q <= 1'b0;
    end
  end

  // ==========================================================================
  // CTRL lane
  // ==========================================================================

  assign ctrl_accept = tx_valid_o[VNET_CTRL] && tx_ready_i[VNET_CTRL];
  assign ctrl_load   = ctrl_valid_q && (!ctrl_out_valid_q || ctrl_accept);
  assign ctrl_last   = (ctrl_index_q == ctrl_length_q - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_valid_q  <= 1'b0;
      ctrl_host_q   <= '0;
      ctrl_length_q <= '0;
      ctrl_index_q  <= '0;
    end else if (ctrl_push) begin
      ctrl_valid_q  <= 1'b1;
      ctrl_host_q   <= choice_i.host;
      ctrl_length_q <= choice_i.length;
      ctrl_index_q  <= '0;
    end else if (ctrl_load) begin
      ctrl_valid_q <= !ctrl_last;
      ctrl_index_q <= ctrl_index_q + 1'b1;
    end
  end

  always_comb begin
    ctrl_payload = '0;
    for (int unsigned i = 0; i < MaxCtrlFlits; i++) begin
      if (ctrl_index_q == RunWidth'(i)) begin
        ctrl_payload = payload_i[ctrl_host_q][i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_out_valid_q <= 1'b0;
      ctrl_out_host_q  <= '0;
      ctrl_out_flit_q  <= '0;
    end else if (ctrl_load) begin
      ctrl_out_valid_q        <= 1'b1;
      ctrl_out_host_q         <= ctrl_host_q;
      ctrl_out_flit_q.head    <= (ctrl_index_q == '0);
      ctrl_out_flit_q.tail    <= ctrl_last;
      ctrl_out_flit_q.payload <= ctrl_payload;
    end else if (ctrl_accept) begin
      ctrl_out_valid_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  always_comb begin
    tx_valid_o = '0;
    tx_flit_o  = '0;
    tx_valid_o[VNET_SCAN] = scan_out_valid_q && (!scan_out_flit_q.head || first_i);
    tx_flit_o[VNET_SCAN]  = scan_out_flit_q;
    tx_valid_o[VNET_CTRL] = ctrl_out_valid_q;
    tx_flit_o[VNET_CTRL]  = ctrl_out_flit_q;
  end

  always_comb begin
    for (int unsigned h = 0; h < NumHosts; h++) begin
      sent_o[h] = (scan_accept && scan_out_flit_q.tail && (scan_out_source_q == SOURCE_HOST) &&
                   (scan_out_host_q == HostIndexWidth'(h))) ||
                  (ctrl_accept && ctrl_out_flit_q.tail &&
                   (ctrl_out_host_q == HostIndexWidth'(h)));
    end
  end

  logic unused_count;
  assign unused_count = ^{scan_count, skid_count, scan_entry.vnet};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_open_q <= 1'b0;
      ctrl_open_q <= 1'b0;
    end else begin
      if (scan_accept) begin
        scan_open_q <= !scan_out_flit_q.tail;
      end
      if (ctrl_accept) begin
        ctrl_open_q <= !ctrl_out_flit_q.tail;
      end
    end
  end

  for (genvar v = 0; v < NumVnets; v++) begin : gen_tx_assert
    `HW_ASSERT_HANDSHAKE(StreamTxHandshake_A, tx_valid_o[v], tx_ready_i[v], tx_flit_o[v])
  end

  `HW_ASSERT_HANDSHAKE(StreamDmaHandshake_A, dma_valid_i, dma_ready_o, dma_flit_i)
  `HW_ASSERT(StreamScanPushFree_A, scan_push |-> scan_free_o)
  `HW_ASSERT(StreamCtrlPushFree_A, ctrl_push |-> ctrl_free_o)
  `HW_ASSERT(
      StreamPushLength_A,
      push_i && choice_i.source != SOURCE_IDLE |-> choice_i.length inside {[1 : MaxPacketFlits]})
  `HW_ASSERT(StreamPushIdleLength_A,
             push_i && choice_i.source == SOURCE_IDLE |-> choice_i.length != '0)
  `HW_ASSERT(StreamPushVnet_A, push_i |-> choice_i.vnet inside {VNET_CTRL, VNET_SCAN})
  `HW_ASSERT(StreamScanQueueScan_A, scan_push |-> choice_i.vnet == VNET_SCAN)
  `HW_ASSERT(StreamCtrlLength_A, ctrl_push |-> choice_i.length inside {[1 : MaxCtrlFlits]})
  `HW_ASSERT(StreamTwoTakes_A, dma_open_q <= OpenWidth'(ScanQueueDepth))
  `HW_ASSERT(StreamDmaFlitTaken_A, dma_valid_i |-> dma_open_q != '0)
  `HW_ASSERT(StreamDmaTailMatches_A,
             skid_pop || dma_direct |-> (dma_flit.tail == (scan_index_q == scan_last)) &&
                                        (dma_flit.head == (scan_index_q == '0)))
  `HW_ASSERT(StreamDirectOnlyEmpty_A, dma_direct |-> !skid_valid && dma_valid_i && dma_ready_o)
  `HW_ASSERT(StreamHeadInFirst_A, tx_valid_o[VNET_SCAN] && tx_flit_o[VNET_SCAN].head |-> first_i)
  `HW_ASSERT(StreamIdleNoLaunch_A, idle_slot |-> !handed_o)
  `HW_ASSERT(StreamScanHeadOpens_A, scan_out_valid_q && !scan_open_q |-> scan_out_flit_q.head)
  `HW_ASSERT(StreamScanWhole_A, scan_out_valid_q && scan_open_q |-> !scan_out_flit_q.head)
  `HW_ASSERT(StreamCtrlHeadOpens_A, ctrl_out_valid_q && !ctrl_open_q |-> ctrl_out_flit_q.head)
  `HW_ASSERT(StreamCtrlWhole_A, ctrl_out_valid_q && ctrl_open_q |-> !ctrl_out_flit_q.head)
  `HW_ASSERT(StreamCtrlScanOnly_A, tx_valid_o[VNET_REQ] == 1'b0 && tx_valid_o[VNET_RSP] == 1'b0)
  `HW_ASSERT(StreamLanesOtherHosts_A,
             ctrl_valid_q && scan_packet && scan_entry.source == SOURCE_HOST |->
                 scan_entry.host != ctrl_host_q)

endmodule
