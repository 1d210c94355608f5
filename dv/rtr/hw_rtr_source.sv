// ============================================================================
// hw_rtr_source.sv  Endpoint model injecting packets on a link
// ============================================================================

module hw_rtr_source
  import hw_pkg::*;
  import hw_rtr_tb_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    // Endpoint index, constant
    input  int unsigned  endpoint_i,
    output link_la_t     la_o,
    output link_flit_t   flit_o,
    input  link_credit_t credit_i
);

  int          credits     [  NumVcs];
  logic        busy        [  NumVcs];
  packet_t     packet      [  NumVcs];
  int unsigned index       [  NumVcs];
  int unsigned wait_cycles [  NumVcs];
  logic        head_pending[NumVnets];
  link_flit_t  flit_next;
  // The flit behind the lookahead is recorded when it is driven
  logic        note_head;
  packet_t     note_packet;

  function automatic string name();
    return endpoint_name(endpoint_of(endpoint_i));
  endfunction

  function automatic void reset_state();
    for (int c = 0; c < NumVcs; c++) begin
      credits[c]     = VcDepth;
      busy[c]        = 1'b0;
      packet[c]      = '0;
      index[c]       = 0;
      wait_cycles[c] = 0;
    end
    for (int v = 0; v < NumVnets; v++) head_pending[v] = 1'b0;
  endfunction

  // Bind the oldest queued packet of each virtual network to a free VC
  function automatic void bind_packets();
    packet_t next;
    int unsigned choice;
    int unsigned candidates;
    int unsigned vc;
    for (int v = 0; v < NumVnets; v++) begin
      if (head_pending[v] || send_queue[endpoint_i][v].size() == 0) continue;
      next = send_queue[endpoint_i][v][0];
      candidates = 0;
      for (int k = 0; k < VcsPerVnet; k++) begin
        vc = v * VcsPerVnet + k;
        if (next.vc_mask[k] && !busy[vc] && credits[vc] == VcDepth) candidates++;
      end
      if (candidates == 0) continue;
      choice = $urandom_range(candidates - 1);
      for (int k = 0; k < VcsPerVnet; k++) begin
        vc = v * VcsPerVnet + k;
        if (next.vc_mask[k] && !busy[vc] && credits[vc] == VcDepth) begin
          if (choice == 0) begin
            void'(send_queue[endpoint_i][v].pop_front());
            busy[vc]        = 1'b1;
            packet[vc]      = next;
            index[vc]       = 0;
            wait_cycles[vc] = 0;
            head_pending[v] = 1'b1;
          end
          choice--;
        end
      end
    end
  endfunction

  // Pick one ready VC at random and build its next flit
  function automatic link_flit_t send_flit();
    link_flit_t  link;
    int unsigned ready;
    int unsigned choice;
    int unsigned vc;
    link  = '0;
    ready = 0;
    for (int c = 0; c < NumVcs; c++) begin
      if (busy[c] && credits[c] > 0 && wait_cycles[c] == 0) ready++;
    end
    if (ready == 0 || $urandom_range(99) < source_idle_pct[endpoint_i]) return link;

    choice = $urandom_range(ready - 1);
    vc = NumVcs;
    for (int c = 0; c < NumVcs; c++) begin
      if (busy[c] && credits[c] > 0 && wait_cycles[c] == 0) begin
        if (choice == 0) vc = c;
        choice--;
      end
    end

    link.valid = 1'b1;
    link.flit  = make_flit(packet[vc], index[vc], vc[0]);
    if (index[vc] == 0) link.flit.payload = with_route(link.flit.payload);
    if (index[vc] == 0) head_pending[vc/VcsPerVnet] = 1'b0;
    note_head   = index[vc] == 0;
    note_packet = packet[vc];
    credits[vc]--;
    index[vc]++;
    wait_cycles[vc] = packet[vc].gap;
    if (index[vc] == packet[vc].len) busy[vc] = 1'b0;
    return link;
  endfunction

  // Route at the first router, written into the head as its lookahead port
  function automatic logic [PayloadWidth-1:0] with_route(head_t head);
    endpoint_t here;
    here = endpoint_of(endpoint_i);
    head.la_port = route_of(here.x, here.y, head.dst);
    return head;
  endfunction

  // Lookahead of a flit, one cycle ahead of it
  function automatic link_la_t lookahead_of(link_flit_t link);
    link_la_t la;
    head_t    head;
    la = '0;
    if (!link.valid) return la;
    head     = with_route(packet[{link.flit.ctrl.vnet, link.flit.ctrl.vc}].head);
    la.valid = 1'b1;
    la.ftype = link.flit.ctrl.ftype;
    la.vnet  = link.flit.ctrl.vnet;
    la.vc    = link.flit.ctrl.vc;
    la.port  = head.la_port;
    return la;
  endfunction

  initial begin
    reset_state();
    la_o        = '0;
    flit_o      = '0;
    flit_next   = '0;
    note_head   = 1'b0;
    note_packet = '0;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_state();
      source_busy[endpoint_i] = 1'b0;
      la_o   <= '0;
      flit_o <= '0;
      flit_next = '0;
    end else begin
      if (credit_i.valid) begin
        if (credits[credit_i.vc] >= VcDepth) begin
          tb_error($sformatf("%s: credit for VC %0d beyond %0d", name(), credit_i.vc, VcDepth));
        end else begin
          credits[credit_i.vc]++;
        end
      end
      for (int c = 0; c < NumVcs; c++) begin
        if (wait_cycles[c] > 0) wait_cycles[c]--;
      end
      bind_packets();
      flit_o <= flit_next;
      if (flit_next.valid) begin
        if (note_head) note_sent(endpoint_i, note_packet);
        note_flit_sent(note_packet);
      end
      flit_next = send_flit();
      la_o <= lookahead_of(flit_next);
      source_busy[endpoint_i] = 1'b0;
      for (int c = 0; c < NumVcs; c++) source_busy[endpoint_i] |= busy[c];
    end
  end

endmodule
