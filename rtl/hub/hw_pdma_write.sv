// ============================================================================
// hw_pdma_write.sv  AXI writes of log records and job status
// ============================================================================

module hw_pdma_write
  import hw_pkg::*;
  import hw_pdma_pkg::*;
#(
    parameter int unsigned Clusters = 4
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    // AXI write channels
    output axi_ax_t                                           aw_o,
    output logic                                              aw_valid_o,
    input  logic                                              aw_ready_i,
    output axi_w_t                                            w_o,
    output logic                                              w_valid_o,
    input  logic                                              w_ready_i,
    input  axi_b_t                                            b_i,
    input  logic                                              b_valid_i,
    output logic                                              b_ready_o,
    // Log records
    input  logic                                              log_valid_i,
    output logic                                              log_ready_o,
    input  log_write_t                                        log_i,
    output logic                                              log_done_o,
    output logic       [ClusterWidth-1:0]                     log_done_cluster_o,
    output logic                                              log_done_error_o,
    // Ring status writes
    input  logic       [    Clusters-1:0]                     status_req_i,
    input  logic       [    Clusters-1:0][2*RegDataWidth-1:0] status_word_i,
    input  logic       [    Clusters-1:0][ DescBaseWidth-1:0] desc_addr_i,
    output logic       [    Clusters-1:0]                     status_grant_o,
    output logic       [    Clusters-1:0]                     status_done_o,
    output logic                                              status_error_o,
    output logic                                              error_resp_o
);

  `include "hw_assert.svh"

  localparam int unsigned ClusterIndexWidth = (Clusters > 1) ? $clog2(Clusters) : 1;

  logic run_q;
  logic room;
  logic idle;
  logic load;
  logic load_log;
  logic prefer_log_q;
  logic [Clusters-1:0] status_grant;
  logic [ClusterIndexWidth-1:0] status_index;
  logic status_valid;

  axi_ax_t aw_q;
  axi_w_t w_q;
  logic aw_valid_q;
  logic w_valid_q;

  write_track_t track_in;
  write_track_t track;
  logic track_valid;
  logic response;
  logic response_error;
  logic [WriteCountWidth-1:0] track_count;

  // ==========================================================================
  // Source choice
  // ==========================================================================

  // Log and status alternate
  assign idle     = !aw_valid_q && !w_valid_q;
  assign load     = run_q && idle && room && (log_valid_i || status_valid);
  assign load_log = log_valid_i && (prefer_log_q || !status_valid);

  hw_rr_arb #(
      .Num(Clusters)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (status_req_i),
      .advance_i(load && !load_log),
      .grant_o  (status_grant),
      .index_o  (status_index),
      .valid_o  (status_valid)
  );

  assign log_ready_o    = load && load_log;
  assign status_grant_o = (load && !load_log) ? status_grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q        <= 1'b0;
      prefer_log_q <= 1'b0;
      aw_valid_q   <= 1'b0;
      w_valid_q    <= 1'b0;
      aw_q         <= '0;
      w_q          <= '0;
    end else begin
      run_q <= 1'b1;
      if (aw_valid_q && aw_ready_i) begin
        aw_valid_q <= 1'b0;
      end
      if (w_valid_q && w_ready_i) begin
        w_valid_q <= 1'b0;
      end
      if (load) begin
        prefer_log_q <= !load_log;
        aw_valid_q   <= 1'b1;
        w_valid_q    <= 1'b1;
        aw_q         <= '0;
        aw_q.size    <= AxiSizeBeat;
        aw_q.burst   <= AxiBurstIncr;
        aw_q.cache   <= AxiCacheModifiable;
        w_q.last     <= 1'b1;
        if (load_log) begin
          aw_q.addr <= log_i.addr;
          w_q.data  <= AxiDataWidth'(log_i.record);
          w_q.strb  <= LogStrobe;
        end else begin
          aw_q.addr <= {desc_addr_i[status_index], StatusOffset};
          w_q.data  <= AxiDataWidth'(status_word_i[status_index]);
          w_q.strb  <= StatusStrobe;
        end
      end
    end
  end

  assign aw_o             = aw_q;
  assign aw_valid_o       = aw_valid_q;
  assign w_o              = w_q;
  assign w_valid_o        = w_valid_q;

  // ==========================================================================
  // Writes in flight
  // ==========================================================================

  assign track_in.status  = !load_log;
  assign track_in.cluster = load_log ? log_i.cluster : ClusterWidth'(status_index);

  // Entries are taken when a write is loaded, so at most 4 writes are ever
  // between the AW handshake and their response.
  hw_fifo #(
      .Width($bits(write_track_t)),
      .Depth(MaxWritesOutstanding)
  ) u_track (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (load),
      .in_ready_o (room),
      .in_data_i  (track_in),
      .out_valid_o(track_valid),
      .out_ready_i(response),
      .out_data_o (track),
      .count_o    (track_count)
  );

  assign b_ready_o          = run_q;
  assign response           = b_valid_i && b_ready_o;
  assign response_error     = axi_error(b_i.resp);
  assign error_resp_o       = response && response_error;

  assign log_done_o         = response && !track.status;
  assign log_done_cluster_o = track.cluster;
  assign log_done_error_o   = response_error;

  always_comb begin
    status_done_o = '0;
    if (response && track.status) begin
      status_done_o[ClusterIndexWidth'(track.cluster)] = 1'b1;
    end
  end

  assign status_error_o = response_error;

  logic unused_b;
  assign unused_b = ^{b_i.id};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT_HANDSHAKE(WriteAwHandshake_A, aw_valid_o, aw_ready_i, aw_o)
  `HW_ASSERT_HANDSHAKE(WriteWHandshake_A, w_valid_o, w_ready_i, w_o)
  `HW_ASSERT(WriteLimit_A, track_count <= WriteCountWidth'(MaxWritesOutstanding))
  `HW_ASSERT(WriteResponseExpected_A, b_valid_i |-> track_valid)
  `HW_ASSERT(WriteIdZero_A, response |-> (b_i.id == '0))
  `HW_ASSERT(WriteTogether_A, $rose(aw_valid_o) |-> $rose(w_valid_o))
  `HW_ASSERT(WriteOneGrant_A, $onehot0(status_grant_o))

endmodule
