// ============================================================================
// hw_sched_stream.sv  Packet streamer onto the injection link
// ============================================================================

module hw_sched_stream
  import hw_pkg::*;
  import hw_sched_pkg::*;
(
    input  logic                                                                 clk_i,
    input  logic                                                                 rst_ni,
    // Chosen packet
    input  logic                                                                 grant_i,
    input  logic      [HostIndexWidth-1:0]                                       grant_host_i,
    input  vnet_e                                                                grant_vnet_i,
    input  logic      [   LengthWidth-1:0]                                       grant_length_i,
    output logic                                                                 grant_ready_o,
    input  logic      [      NumHosts-1:0][MaxPacketFlits-1:0][PayloadWidth-1:0] payload_i,
    // NI client side
    output logic      [      NumVnets-1:0]                                       tx_valid_o,
    input  logic      [      NumVnets-1:0]                                       tx_ready_i,
    output pkt_flit_t [      NumVnets-1:0]                                       tx_flit_o,
    // Tail accepted
    output logic                                                                 sent_o,
    output logic      [HostIndexWidth-1:0]                                       sent_host_o
);

  `include "hw_assert.svh"

  // Packet being read out
  logic current_valid_q;
  logic [HostIndexWidth-1:0] current_host_q;
  vnet_e current_vnet_q;
  logic [FlitIndexWidth-1:0] current_last_q;
  logic [FlitIndexWidth-1:0] current_index_q;
  logic current_done;

  // Output flit
  logic out_valid_q;
  vnet_e out_vnet_q;
  logic [HostIndexWidth-1:0] out_host_q;
  pkt_flit_t out_flit_q;
  logic [PayloadWidth-1:0] payload;
  logic out_accept;
  logic out_load;

  // Whole-packet check
  logic open_q;
  vnet_e open_vnet_q;

  // ==========================================================================
  // Packet being read out
  // ==========================================================================

  assign out_accept    = out_valid_q && tx_ready_i[out_vnet_q];
  assign out_load      = !out_valid_q || out_accept;
  assign current_done  = current_valid_q && out_load && (current_index_q == current_last_q);
  assign grant_ready_o = !current_valid_q || current_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_valid_q <= 1'b0;
      current_host_q  <= '0;
      current_vnet_q  <= VNET_CTRL;
      current_last_q  <= '0;
      current_index_q <= '0;
    end else begin
      if (grant_i) begin
        current_valid_q <= 1'b1;
        current_host_q  <= grant_host_i;
        current_vnet_q  <= grant_vnet_i;
        current_last_q  <= FlitIndexWidth'(grant_length_i - 1'b1);
        current_index_q <= '0;
      end else if (current_done) begin
        current_valid_q <= 1'b0;
      end else if (current_valid_q && out_load) begin
        current_index_q <= current_index_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Output flit
  // ==========================================================================

  always_comb begin
    payload = '0;
    for (int unsigned i = 0; i < MaxPacketFlits; i++) begin
      if (current_index_q == FlitIndexWidth'(i)) begin
        payload = payload_i[current_host_q][i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_vnet_q  <= VNET_CTRL;
      out_host_q  <= '0;
      out_flit_q  <= '0;
    end else if (out_load) begin
      out_valid_q <= current_valid_q;
      if (current_valid_q) begin
        out_vnet_q         <= current_vnet_q;
        out_host_q         <= current_host_q;
        out_flit_q.head    <= (current_index_q == '0);
        out_flit_q.tail    <= (current_index_q == current_last_q);
        out_flit_q.payload <= payload;
      end
    end
  end

  always_comb begin
    for (int unsigned v = 0; v < NumVnets; v++) begin
      tx_valid_o[v] = out_valid_q && (out_vnet_q == vnet_e'(v));
      tx_flit_o[v]  = out_flit_q;
    end
  end

  assign sent_o      = out_accept && out_flit_q.tail;
  assign sent_host_o = out_host_q;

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

  `HW_ASSERT(StreamGrantWhenReady_A, grant_i |-> grant_ready_o)
  `HW_ASSERT(StreamGrantLength_A, grant_i |-> grant_length_i inside {[1 : MaxPacketFlits]})
  `HW_ASSERT(StreamGrantVnet_A, grant_i |-> grant_vnet_i inside {VNET_CTRL, VNET_SCAN})
  `HW_ASSERT(StreamHeadOpens_A, out_valid_q && !open_q |-> out_flit_q.head)
  `HW_ASSERT(StreamWholePacket_A,
             out_valid_q && open_q |-> !out_flit_q.head && (out_vnet_q == open_vnet_q))
  `HW_ASSERT(StreamCtrlScanOnly_A, tx_valid_o[VNET_REQ] == 1'b0 && tx_valid_o[VNET_RSP] == 1'b0)

endmodule
