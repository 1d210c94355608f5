// ============================================================================
// hw_rtr_link_monitor.sv  Credit, packet and route checks on one link
// ============================================================================

module hw_rtr_link_monitor
  import hw_pkg::*;
  import hw_rtr_tb_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    // Link identity, constant
    input int unsigned  link_i,
    input int unsigned  x_i,
    input int unsigned  y_i,
    input port_e        port_i,
    input logic         is_output_i,
    input logic         connected_i,
    input link_la_t     la_i,
    input link_flit_t   flit_i,
    input link_credit_t credit_i
);

  logic     armed;
  link_la_t la_prev;
  port_e    packet_port[NumVcs];

  function automatic string link_name();
    return $sformatf("router (%0d,%0d) %s %s", x_i, y_i, is_output_i ? "output" : "input", port_i);
  endfunction

  function automatic void clear_link();
    for (int c = 0; c < NumVcs; c++) begin
      link_outstanding[link_i][c] = 0;
      link_open[link_i][c]        = 1'b0;
    end
  endfunction

  // The receiver is an endpoint, which is sent port LOCAL
  function automatic bit to_endpoint();
    return port_i == PORT_LOCAL || (port_i == PORT_WEST && x_i == 0) ||
        (port_i == PORT_SOUTH && y_i == 0);
  endfunction

  // Lookahead of the cycle before, against its flit
  function automatic void check_lookahead(link_flit_t link);
    head_t head;
    port_e expected;
    int unsigned vc;
    vc = {link.flit.ctrl.vnet, link.flit.ctrl.vc};
    if (link.valid !== 1'b1) begin
      if (la_prev.valid === 1'b1) begin
        tb_error($sformatf("%s: lookahead without its flit", link_name()));
      end
      return;
    end
    if (la_prev.valid !== 1'b1) begin
      tb_error($sformatf("%s: flit without a lookahead", link_name()));
      return;
    end
    if (la_prev.ftype != link.flit.ctrl.ftype || la_prev.vnet != link.flit.ctrl.vnet ||
        la_prev.vc != link.flit.ctrl.vc) begin
      tb_error($sformatf(
               "%s: lookahead %s VC %0d for a %s flit on VC %0d",
               link_name(),
               la_prev.ftype.name(),
               {
                 la_prev.vnet, la_prev.vc
               },
               link.flit.ctrl.ftype.name(),
               vc
               ));
    end
    if (link.flit.ctrl.ftype[0]) begin
      head = link.flit.payload;
      if (is_output_i && to_endpoint()) expected = PORT_LOCAL;
      else if (!is_output_i) expected = route_of(x_i, y_i, head.dst);
      else expected = la_prev.port;
      if (head.la_port != la_prev.port) begin
        tb_error($sformatf(
                 "%s: head la_port %s, lookahead %s",
                 link_name(),
                 head.la_port.name(),
                 la_prev.port.name()
                 ));
      end
      packet_port[vc] = la_prev.port;
    end else begin
      expected = packet_port[vc];
    end
    if (la_prev.port != expected) begin
      tb_error($sformatf(
               "%s: lookahead port %s on VC %0d, expected %s",
               link_name(),
               la_prev.port.name(),
               vc,
               expected.name()
               ));
    end
  endfunction

  function automatic void check_flit(link_flit_t link, int outstanding);
    int unsigned vc;
    head_t       head;
    port_e       expected_port;
    string       destination;
    string       expected;
    string       name;
    vc   = {link.flit.ctrl.vnet, link.flit.ctrl.vc};
    name = link_name();
    if (!connected_i) begin
      tb_error($sformatf("%s: flit on an unconnected port", link_name()));
    end
    if (outstanding >= int'(VcDepth)) begin
      tb_error($sformatf("%s: flit on VC %0d without a credit", link_name(), vc));
    end
    if (link.flit.ctrl.ftype[0]) begin
      head = link.flit.payload;
      if (link_open[link_i][vc]) begin
        tb_error($sformatf("%s: head on VC %0d inside another packet", link_name(), vc));
      end
      if (outstanding != 0) begin
        tb_error($sformatf("%s: head on VC %0d with %0d credits out", name, vc, outstanding));
      end
      if (is_output_i) begin
        expected_port = route_of(x_i, y_i, head.dst);
        if (int'(expected_port) != int'(port_i)) begin
          destination = endpoint_name(head.dst);
          expected = expected_port.name();
          tb_error($sformatf(
                   "%s: packet %0d for %s routed here, expected %s",
                   name,
                   head.fields,
                   destination,
                   expected
                   ));
        end
      end
    end else if (!link_open[link_i][vc]) begin
      expected = link.flit.ctrl.ftype.name();
      tb_error($sformatf("%s: %s flit on VC %0d outside a packet", name, expected, vc));
    end
    if (link.flit.ctrl.ftype[0]) link_packet[link_i][vc] = head.fields;
    if (trace_id != 0 && link_packet[link_i][vc] == trace_id) begin
      $display("[%0d] trace %s VC %0d packet %0d %s outstanding %0d", cycle, link_name(), vc,
               trace_id, link.flit.ctrl.ftype.name(), outstanding);
    end
    link_open[link_i][vc] = link.flit.ctrl.ftype == FLIT_HEAD ||
        (link_open[link_i][vc] && link.flit.ctrl.ftype == FLIT_BODY);
  endfunction

  initial begin
    armed   = 1'b0;
    la_prev = '0;
  end

  always @(posedge clk_i) begin
    link_valid_now[link_i] = 1'b0;
    if (!rst_ni) begin
      // Asynchronous reset: every link output is a flop and must be idle
      if (armed && (flit_i.valid !== 1'b0 || credit_i.valid !== 1'b0 || la_i.valid !== 1'b0)) begin
        tb_error($sformatf("%s: lookahead, flit or credit valid during reset", link_name()));
      end
      armed   = 1'b1;
      la_prev = '0;
      clear_link();
    end else if (armed) begin
      int unsigned vc;
      int          outstanding;
      if ($isunknown(flit_i.valid) || $isunknown(credit_i.valid) || $isunknown(la_i.valid)) begin
        tb_error($sformatf("%s: unknown valid", link_name()));
      end
      if (connected_i) check_lookahead(flit_i);
      la_prev = la_i;
      if (flit_i.valid === 1'b1 && $isunknown(flit_i.flit)) begin
        tb_error($sformatf("%s: unknown flit", link_name()));
      end
      if (credit_i.valid === 1'b1 && $isunknown(credit_i.vc)) begin
        tb_error($sformatf("%s: unknown credit VC", link_name()));
      end

      if (trace_link == int'(link_i) && (flit_i.valid === 1'b1 || credit_i.valid === 1'b1)) begin
        $display("[%0d] trace %s flit %b VC %0d %s credit %b VC %0d", cycle, link_name(),
                 flit_i.valid, {flit_i.flit.ctrl.vnet, flit_i.flit.ctrl.vc},
                 flit_i.flit.ctrl.ftype.name(), credit_i.valid, credit_i.vc);
      end

      // Credits and flits counted against the state before this cycle
      if (credit_i.valid === 1'b1) begin
        vc = credit_i.vc;
        if (link_outstanding[link_i][vc] == 0) begin
          tb_error($sformatf("%s: credit on VC %0d with no flit outstanding", link_name(), vc));
        end
      end
      if (flit_i.valid === 1'b1) begin
        vc = {flit_i.flit.ctrl.vnet, flit_i.flit.ctrl.vc};
        outstanding = link_outstanding[link_i][vc];
        check_flit(flit_i, outstanding);
        link_outstanding[link_i][vc]++;
        link_flits[link_i]++;
        link_valid_now[link_i] = 1'b1;
        if (link_first_flit[link_i] < 0) link_first_flit[link_i] = cycle;
        link_last_flit[link_i] = cycle;
      end
      if (credit_i.valid === 1'b1) begin
        vc = credit_i.vc;
        if (link_outstanding[link_i][vc] > 0) link_outstanding[link_i][vc]--;
        if (link_first_credit[link_i] < 0) link_first_credit[link_i] = cycle;
        link_last_credit[link_i] = cycle;
      end
    end
  end

endmodule
