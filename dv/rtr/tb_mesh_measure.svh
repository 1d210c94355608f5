// ============================================================================
// tb_mesh_measure.svh  Zero-load latency and stream rate measurements
// ============================================================================

  // Zero-load latency per hop and stream rate targets
  localparam real BypassHopTarget = 2.0;
  localparam real BufferedHopTarget = 4.0;
  localparam real StreamRateTarget = 1.0;

  function automatic real per_hop(longint cycles, int unsigned hops);
    return real'(cycles) / real'(hops);
  endfunction

  // ==========================================================================
  // Routes
  // ==========================================================================

  typedef struct packed {
    int unsigned router;
    int unsigned in_port;
    int unsigned out_port;
  } hop_t;

  function automatic int unsigned neighbour_of(int unsigned router, int unsigned port);
    case (port)
      PORT_NORTH: return router + MeshX;
      PORT_EAST:  return router + 1;
      PORT_SOUTH: return router - MeshX;
      default:    return router - 1;
    endcase
  endfunction

  function automatic int unsigned opposite_of(int unsigned port);
    case (port)
      PORT_NORTH: return PORT_SOUTH;
      PORT_EAST:  return PORT_WEST;
      PORT_SOUTH: return PORT_NORTH;
      default:    return PORT_EAST;
    endcase
  endfunction

  // Routers crossed from an endpoint to another, with the ports used at each
  function automatic void route_hops(int unsigned source, int unsigned destination,
                                     ref hop_t hops[$]);
    endpoint_t from;
    endpoint_t to;
    hop_t      hop;
    from = endpoint_of(source);
    to   = endpoint_of(destination);
    hops.delete();
    hop.router = from.y * MeshX + from.x;
    hop.in_port = (source == CtrlEndpoint) ? PORT_WEST :
        (source == AllocEndpoint) ? PORT_SOUTH : PORT_LOCAL;
    forever begin
      hop.out_port = route_of(hop.router % MeshX, hop.router / MeshX, to);
      hops.push_back(hop);
      if (route_of(
              hop.router % MeshX, hop.router / MeshX, to
          ) == PORT_LOCAL ||
              (hop.router == 0 && to.port != EP_CLUSTER && to.x == 0 && to.y == 0)) begin
        break;
      end
      hop.in_port = opposite_of(hop.out_port);
      hop.router  = neighbour_of(hop.router, hop.out_port);
    end
  endfunction

  // ==========================================================================
  // Zero-load latency
  // ==========================================================================

  // A head and a tail sent 100 cycles behind it, both bypassed at every router
  task automatic measure_bypassed_route(int unsigned source, int unsigned destination, string name);
    packet_t packet;
    int unsigned hops;
    longint head_cycles;
    longint body_cycles;
    longint start;
    packet = directed_packet(source, destination, VNET_CTRL, 2);
    packet.gap = 8'd100;
    queue_packet(source, packet);
    start = cycle;
    while (!tail_arrival.exists(packet.id) && cycle - start < 2_000) @(posedge clk);
    if (!tail_arrival.exists(packet.id)) begin
      tb_error($sformatf("latency packet %s not delivered", name));
      return;
    end
    hops = hops_between(endpoint_of(source), endpoint_of(destination));
    head_cycles = head_arrival[packet.id] - head_departure[packet.id];
    body_cycles = tail_arrival[packet.id] - flit_departure[packet.id][1];
    $display("MEASURE %s_routers %0d", name, hops);
    $display("MEASURE %s_head_cycles %0d", name, head_cycles);
    $display("MEASURE %s_head_cycles_per_hop %0.2f (requirement %0.2f)", name, per_hop(
             head_cycles, hops), BypassHopTarget);
    $display("MEASURE %s_body_cycles_per_hop %0.2f (requirement %0.2f)", name, per_hop(
             body_cycles, hops), BypassHopTarget);
    if (per_hop(head_cycles, hops) > BypassHopTarget) begin
      tb_error($sformatf(
               "%s bypassed head latency %0.2f cycles a hop, target %0.2f",
               name,
               per_hop(
                   head_cycles, hops
               ),
               BypassHopTarget
               ));
    end
    if (per_hop(body_cycles, hops) > BypassHopTarget) begin
      tb_error($sformatf(
               "%s bypassed body latency %0.2f cycles a hop, target %0.2f",
               name,
               per_hop(
                   body_cycles, hops
               ),
               BypassHopTarget
               ));
    end
  endtask

  // The head is kept off the bypass at every router by a one-flit packet that reaches the same
  // output in the same cycle from another input. A packet sent first along the route leaves
  // the measured input last in every output's rotation, so each competitor wins.
  task automatic measure_buffered_route(int unsigned source, int unsigned destination, string name);
    hop_t        hops                   [$];
    packet_t     packet;
    packet_t     competitor;
    int unsigned ids                    [$];
    int unsigned competitor_source;
    int unsigned competitor_destination;
    longint      lead;
    longint      base;
    longint      head_cycles;
    longint      hop_in;
    longint      hop_out;
    int unsigned port;
    int unsigned next_router;

    route_hops(source, destination, hops);
    packet = directed_packet(source, destination, VNET_CTRL, 1);
    queue_packet(source, packet);
    ids.push_back(packet.id);
    wait_delivered(ids, 2_000, {name, " priming"});
    drain(1_000);

    clear_log();
    log_on = 1'b1;
    ids.delete();
    @(negedge clk);
    #1;
    base   = cycle + 1;
    packet = directed_packet(source, destination, VNET_CTRL, 1);
    queue_at(base, source, packet);
    ids.push_back(packet.id);
    foreach (hops[k]) begin
      lead = 0;
      if (hops[k].out_port != PORT_LOCAL) begin
        // The cluster of this router, to the next router's cluster
        competitor_source = hops[k].router;
        competitor_destination = neighbour_of(hops[k].router, hops[k].out_port);
      end else begin
        // A cluster one hop away that enters by another input, bypassed at its own router
        port = (hops[k].in_port == PORT_WEST) ? PORT_SOUTH : PORT_WEST;
        next_router = neighbour_of(hops[k].router, port);
        competitor_source = next_router;
        competitor_destination = hops[k].router;
        lead = BypassCycles;
      end
      competitor = directed_packet(competitor_source, competitor_destination, VNET_SCAN, 1);
      queue_at(base + BufferedCycles * k - lead, competitor_source, competitor);
      ids.push_back(competitor.id);
    end
    wait_delivered(ids, 2_000, name);
    log_on = 1'b0;
    if (!tail_arrival.exists(packet.id)) return;

    head_cycles = head_arrival[packet.id] - head_departure[packet.id];
    foreach (hops[k]) begin
      hop_in  = seen_on(link_of(hops[k].router, hops[k].in_port, 1'b0), packet.id, 0);
      hop_out = seen_on(link_of(hops[k].router, hops[k].out_port, 1'b1), packet.id, 0);
      $display("MEASURE %s_router_%0d_cycles %0d", name, k, hop_out - hop_in);
      if (hop_in < 0 || hop_out < 0) begin
        tb_error($sformatf("%s: head not logged at router %0d", name, k));
      end else if (hop_out - hop_in <= BypassCycles) begin
        tb_error($sformatf("%s: bypass not held off at router %0d of the route", name, k));
      end
    end
    $display("MEASURE %s_routers %0d", name, hops.size());
    $display("MEASURE %s_head_cycles %0d", name, head_cycles);
    $display("MEASURE %s_head_cycles_per_hop %0.2f (requirement at most %0.2f)", name, per_hop(
             head_cycles, hops.size()), BufferedHopTarget);
    if (per_hop(head_cycles, hops.size()) > BufferedHopTarget) begin
      tb_error($sformatf(
               "%s buffered head latency %0.2f cycles a hop, target %0.2f",
               name,
               per_hop(
                   head_cycles, hops.size()
               ),
               BufferedHopTarget
               ));
    end
    drain(1_000);
  endtask

  // ==========================================================================
  // Stream rates
  // ==========================================================================

  // Flits a cycle on a link from its first logged flit to its last, for information
  function automatic real overall_rate(int unsigned link);
    longint span;
    if (flit_log[link].size() == 0) return 0.0;
    span = flit_log[link][$].cycle - flit_log[link][0].cycle + 1;
    return real'(flit_log[link].size()) / real'(span);
  endfunction

  // One source VC of SCAN packets from cluster (0,0) to cluster (1,0). Each packet crosses the
  // east link of router (0,0) on one downstream VC, bypassed at both routers.
  task automatic measure_stream_one_vc();
    packet_t      packet;
    int unsigned  ids        [$];
    int unsigned  across;
    longint       first      [int unsigned];
    longint       last       [int unsigned];
    longint       sent       [int unsigned] [MaxPacketFlits];
    real          rate;
    real          worst_rate;
    longint       loop;
    longint       hop;
    int unsigned  port;
    int unsigned  buffered;
    logged_flit_t entry;

    across = link_of(0, PORT_EAST, 1'b1);
    clear_log();
    log_on = 1'b1;
    for (int n = 0; n < 12; n++) begin
      packet = directed_packet(0, 1, VNET_SCAN, MaxPacketFlits);
      packet.vc_mask = 2'b01;
      queue_packet(0, packet);
      ids.push_back(packet.id);
    end
    wait_delivered(ids, 5_000, "one-VC stream");
    log_on = 1'b0;

    loop = -1;
    buffered = 0;
    foreach (flit_log[across][i]) begin
      entry = flit_log[across][i];
      if (!first.exists(entry.id)) first[entry.id] = entry.cycle;
      last[entry.id] = entry.cycle;
      sent[entry.id][entry.index] = entry.cycle;
      if (entry.index >= VcDepth) begin
        if (loop < 0 || entry.cycle - sent[entry.id][entry.index-VcDepth] < loop) begin
          loop = entry.cycle - sent[entry.id][entry.index-VcDepth];
        end
      end
      hop = entry.cycle - arrival(0, entry.id, entry.index, port);
      if (hop != BypassCycles) buffered++;
      hop = seen_on(link_of(1, PORT_LOCAL, 1'b1), entry.id, entry.index) - entry.cycle;
      if (hop != BypassCycles) buffered++;
    end
    worst_rate = 1.0;
    foreach (first[id]) begin
      rate = real'(MaxPacketFlits) / real'(last[id] - first[id] + 1);
      if (rate < worst_rate) worst_rate = rate;
    end
    $display("MEASURE stream_one_vc_packets %0d", first.num());
    $display("MEASURE stream_one_vc_link_rate_overall %0.3f", overall_rate(across));
    $display("MEASURE stream_one_vc_flits_not_bypassed %0d", buffered);
    $display("MEASURE stream_one_vc_credit_loop_cycles %0d", loop);
    $display("MEASURE stream_one_vc_link_rate_in_packet %0.3f (target %0.3f)", worst_rate,
             StreamRateTarget);
    if (first.num() != ids.size()) tb_error("one-VC stream: packets missing on the east link");
    if (buffered != 0) tb_error("one-VC stream: flits were not bypassed at zero load");
    if (worst_rate < StreamRateTarget) begin
      tb_error($sformatf(
               "one VC of bypassed flits streams at %0.3f of the link rate, target %0.3f",
               worst_rate,
               StreamRateTarget
               ));
    end
    drain(1_000);
  endtask

  // The controller and the allocator each stream SCAN packets through the east output of
  // router (0,0), to clusters (1,0) and (1,1), so both SCAN VCs of the link are open together.
  // Each new head on the link sends two one-flit packets from cluster (1,1) to cluster (1,0),
  // which meet the stream at the local output of router (1,0) and push it off the bypass. The
  // stream then stays buffered while its flits arrive back to back.
  bit     kick_on = 1'b0;
  longint kicks = 0;

  always @(posedge clk) begin
    link_flit_t link;
    packet_t    packet;
    link = out_flit[0][PORT_EAST];
    if (kick_on && link.valid === 1'b1 && link.flit.ctrl.ftype == FLIT_HEAD &&
        link.flit.ctrl.vnet == VNET_SCAN) begin
      for (int n = 0; n < 2; n++) begin
        packet = directed_packet(MeshX + 1, 1, VNET_CTRL, 1);
        queue_packet(MeshX + 1, packet);
      end
      kicks++;
    end
  end

  task automatic measure_stream_two_vc();
    packet_t      packet;
    int unsigned  ids            [     $];
    int unsigned  across;
    logic         open_now       [NumVcs];
    logic         is_scan;
    longint       stretch_flits;
    longint       buffered_flits;
    longint       both_cycles;
    longint       both_flits;
    longint       both_buffered;
    longint       start;
    longint       stop;
    longint       hop;
    int unsigned  out_port;
    logged_flit_t entry;
    int unsigned  scan_vc;
    real          rate;
    real          buffered_share;

    across  = link_of(0, PORT_EAST, 1'b1);
    scan_vc = VNET_SCAN * VcsPerVnet;
    clear_log();
    log_on  = 1'b1;
    kick_on = 1'b1;
    for (int n = 0; n < 10; n++) begin
      packet = directed_packet(CtrlEndpoint, 1, VNET_SCAN, MaxPacketFlits);
      queue_packet(CtrlEndpoint, packet);
      ids.push_back(packet.id);
      packet = directed_packet(AllocEndpoint, MeshX + 1, VNET_SCAN, MaxPacketFlits);
      queue_packet(AllocEndpoint, packet);
      ids.push_back(packet.id);
    end
    wait_delivered(ids, 5_000, "two-VC stream");
    kick_on        = 1'b0;
    log_on         = 1'b0;

    // Stretches in which both SCAN VCs of the link hold an open packet and every flit is
    // buffered at router (1,0). A stretch starts at a buffered flit after the later head and
    // ends at the earlier tail, or in the cycle before a flit that router (1,0) bypassed, so
    // an idle cycle inside it counts against the rate.
    both_cycles    = 0;
    buffered_flits = 0;
    both_flits     = 0;
    both_buffered  = 0;
    for (int c = 0; c < NumVcs; c++) open_now[c] = 1'b0;
    start = -1;
    foreach (flit_log[across][i]) begin
      entry   = flit_log[across][i];
      is_scan = entry.vc / VcsPerVnet == VNET_SCAN;
      if (is_scan && entry.index == 0) open_now[entry.vc] = 1'b1;
      if (open_now[scan_vc] && open_now[scan_vc+1]) begin
        out_port = (seen_on(link_of(1, PORT_LOCAL, 1'b1), entry.id, entry.index) >= 0) ?
            PORT_LOCAL : PORT_NORTH;
        hop = seen_on(link_of(1, out_port, 1'b1), entry.id, entry.index) - entry.cycle;
        both_flits++;
        if (hop > BypassCycles) begin
          both_buffered++;
          if (start < 0) begin
            start = entry.cycle;
            stretch_flits = 0;
          end
          stretch_flits++;
          stop = entry.cycle;
        end else if (start >= 0) begin
          both_cycles += entry.cycle - start;
          buffered_flits += stretch_flits;
          start = -1;
        end
      end
      if (is_scan && entry.index == MaxPacketFlits - 1) begin
        if (start >= 0 && open_now[scan_vc] && open_now[scan_vc+1]) begin
          both_cycles += stop - start + 1;
          buffered_flits += stretch_flits;
        end
        open_now[entry.vc] = 1'b0;
        start = -1;
      end
    end
    rate = (both_cycles > 0) ? real'(buffered_flits) / real'(both_cycles) : 0.0;
    buffered_share = (both_flits > 0) ? real'(both_buffered) / real'(both_flits) : 0.0;
    $display("MEASURE stream_two_vc_kicks %0d", kicks);
    $display("MEASURE stream_two_vc_link_rate_overall %0.3f", overall_rate(across));
    $display("MEASURE stream_two_vc_share_buffered_at_next_router %0.3f", buffered_share);
    $display("MEASURE stream_two_vc_buffered_cycles_both_open %0d", both_cycles);
    $display("MEASURE stream_two_vc_link_rate_buffered %0.3f (target %0.3f)", rate,
             StreamRateTarget);
    if (both_cycles < 40) begin
      tb_error("two-VC stream: too few cycles with both VCs open and the flits buffered");
    end
    if (rate < StreamRateTarget) begin
      tb_error($sformatf(
               "two buffered VCs fill %0.3f of the link, target %0.3f", rate, StreamRateTarget));
    end
    drain(1_000);
  endtask

  task automatic test_measure();
    watchdog_limit = 100_000;
    assert_reset();
    release_reset();
    set_backpressure(100, 0);
    repeat (10) @(posedge clk);
    measure_bypassed_route(CtrlEndpoint, NumRouters - 1, "ctrl_to_corner");
    drain(1_000);
    measure_bypassed_route(NumRouters - 1, CtrlEndpoint, "corner_to_ctrl");
    drain(1_000);
    measure_buffered_route(CtrlEndpoint, NumRouters - 1, "buffered_ctrl_to_corner");
    measure_stream_one_vc();
    measure_stream_two_vc();
  endtask
