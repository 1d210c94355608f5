// ============================================================================
// hw_rtr_sink.sv  Endpoint model receiving packets from a link
// ============================================================================

module hw_rtr_sink
  import hw_pkg::*;
  import hw_rtr_tb_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    // Endpoint index, constant
    input  int unsigned  endpoint_i,
    input  link_flit_t   flit_i,
    output link_credit_t credit_o
);

  flit_t buffer[NumVcs][$];

  function automatic string name();
    return endpoint_name(endpoint_of(endpoint_i));
  endfunction

  function automatic void reset_state();
    for (int c = 0; c < NumVcs; c++) buffer[c].delete();
  endfunction

  // Drain one flit from a random unheld VC and return its credit
  function automatic link_credit_t drain();
    link_credit_t credit;
    int unsigned  ready;
    int unsigned  choice;
    credit = '0;
    if ($urandom_range(99) >= sink_drain_pct[endpoint_i]) return credit;
    ready = 0;
    for (int c = 0; c < NumVcs; c++) begin
      if (buffer[c].size() > 0 && !sink_hold[endpoint_i][c]) ready++;
    end
    if (ready == 0) return credit;
    choice = $urandom_range(ready - 1);
    for (int c = 0; c < NumVcs; c++) begin
      if (buffer[c].size() > 0 && !sink_hold[endpoint_i][c]) begin
        if (choice == 0) begin
          void'(buffer[c].pop_front());
          credit.valid = 1'b1;
          credit.vc    = VcIndexWidth'(c);
        end
        choice--;
      end
    end
    return credit;
  endfunction

  initial begin
    reset_state();
    credit_o = '0;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    int unsigned vc;
    if (!rst_ni) begin
      reset_state();
      credit_o <= '0;
    end else begin
      if (flit_i.valid === 1'b1) begin
        vc = {flit_i.flit.ctrl.vnet, flit_i.flit.ctrl.vc};
        if (buffer[vc].size() >= VcDepth) begin
          tb_error($sformatf("%s: flit on full VC %0d", name(), vc));
        end else begin
          buffer[vc].push_back(flit_i.flit);
        end
        note_received(endpoint_i, flit_i.flit);
      end
      credit_o <= drain();
    end
  end

endmodule
