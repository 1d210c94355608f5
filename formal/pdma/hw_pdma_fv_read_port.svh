// ============================================================================
// hw_pdma_fv_read_port.svh  AXI read port rules of the DMA proofs
// ============================================================================

  // The memory answers in order with ID 0, and sends a beat only while a
  // read is outstanding. The reads are counted here from the AR handshake
  // to the beat that the DMA takes as the last of its burst. The block
  // reads ar_valid, r_ready and u_read of the harness that includes it.
  localparam int unsigned CountWidth = 8;

  logic [CountWidth-1:0] f_reads_q;

  always_comb begin
    if (r_valid_i) begin
      assume (f_reads_q != '0);
      assume (r_i.id == '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      f_reads_q <= '0;
    end else begin
      f_reads_q <= f_reads_q + CountWidth'(ar_valid && ar_ready_i)
          - CountWidth'(r_valid_i && r_ready && u_read.beat_last);
    end
  end
