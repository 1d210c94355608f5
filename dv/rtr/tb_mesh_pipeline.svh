// ============================================================================
// tb_mesh_pipeline.svh  Lookahead conflict, fairness and credit reuse tests
// ============================================================================

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Waits until every listed packet has been delivered
  task automatic wait_delivered(int unsigned ids[$], int unsigned max_cycles, string name);
    longint start;
    bit     done;
    start = cycle;
    do begin
      @(posedge clk);
      done = 1'b1;
      foreach (ids[i]) done &= tail_arrival.exists(ids[i]);
    end while (!done && cycle - start < max_cycles);
    if (!done) tb_error($sformatf("%s: packets not delivered within %0d cycles", name, max_cycles));
  endtask

  function automatic packet_t directed_packet(int unsigned source, int unsigned destination,
                                              vnet_e vnet, int unsigned len);
    packet_t packet;
    packet = new_packet(source, destination, vnet, len);
    packet.err = '0;
    return packet;
  endfunction

  // Cases at one output in which two flits of different inputs arrived in one cycle while a
  // buffered flit of a third input waited for the same output. The loser's next flit is
  // counted when it arrived in the following cycle, and must leave after the loser.
  function automatic void count_conflicts(int unsigned router, int unsigned port, string name,
                                          output int cases, output int back_to_back);
    int unsigned  out_link;
    int unsigned  count;
    longint       arrived  [];
    int unsigned  input_of [];
    longint       departed [];
    logged_flit_t entry    [];
    int           loser;
    bit           waiting;
    longint       at;
    longint       next_in;
    longint       next_out;
    out_link     = link_of(router, port, 1'b1);
    count        = flit_log[out_link].size();
    cases        = 0;
    back_to_back = 0;
    arrived      = new[count];
    input_of     = new[count];
    departed     = new[count];
    entry        = new[count];
    for (int i = 0; i < count; i++) begin
      entry[i]    = flit_log[out_link][i];
      departed[i] = entry[i].cycle;
      arrived[i]  = arrival(router, entry[i].id, entry[i].index, input_of[i]);
    end

    for (int i = 0; i < count; i++) begin
      for (int j = i + 1; j < count; j++) begin
        if (arrived[i] < 0 || arrived[i] != arrived[j] || input_of[i] == input_of[j]) continue;
        at = arrived[i];
        loser = (departed[i] > at + BypassCycles) ? i : (departed[j] > at + BypassCycles) ? j : -1;
        if (loser < 0) begin
          tb_error($sformatf("%s: two flits bypassed one output in cycle %0d", name, at));
          continue;
        end
        waiting = 1'b0;
        for (int k = 0; k < count; k++) begin
          if (input_of[k] == input_of[i] || input_of[k] == input_of[j]) continue;
          if (departed[k] > arrived[k] + BypassCycles && arrived[k] + RequestCycles <= at &&
              departed[k] - GrantCycles >= at) begin
            waiting = 1'b1;
          end
        end
        if (!waiting) continue;
        cases++;

        next_in = seen_on(link_of(router, input_of[loser], 1'b0), entry[loser].id,
                          entry[loser].index + 1);
        if (next_in == at + 1) begin
          back_to_back++;
          next_out = seen_on(out_link, entry[loser].id, entry[loser].index + 1);
          if (next_out >= 0 && next_out <= departed[loser]) begin
            tb_error($sformatf(
                     "%s: flit %0d of packet %0d passed the buffered flit ahead of it",
                     name,
                     entry[loser].index + 1,
                     entry[loser].id
                     ));
          end
        end
      end
    end
  endfunction

  // Buffered heads from one input, and those whose first request met both other inputs
  // granted within two cycles of it
  function automatic void count_contested_heads(int unsigned router, int unsigned port,
                                                int unsigned head_input, output int heads,
                                                output int contested);
    int unsigned  out_link;
    int unsigned  input_port;
    int unsigned  other_input;
    longint       arrived;
    longint       first_request;
    bit           seen_other    [NumPorts];
    int           streams;
    logged_flit_t departing;
    logged_flit_t other;
    out_link  = link_of(router, port, 1'b1);
    heads     = 0;
    contested = 0;
    for (int i = 0; i < flit_log[out_link].size(); i++) begin
      departing = flit_log[out_link][i];
      if (departing.index != 0) continue;
      arrived = arrival(router, departing.id, 0, input_port);
      if (input_port != head_input || departing.cycle <= arrived + BypassCycles) continue;
      heads++;
      first_request = arrived + RequestCycles;
      for (int q = 0; q < NumPorts; q++) seen_other[q] = 1'b0;
      foreach (flit_log[out_link][j]) begin
        other = flit_log[out_link][j];
        if (other.cycle - GrantCycles < first_request - 2 ||
            other.cycle - GrantCycles > first_request + 2) begin
          continue;
        end
        void'(arrival(router, other.id, other.index, other_input));
        if (other_input < NumPorts && other_input != head_input) seen_other[other_input] = 1'b1;
      end
      streams = 0;
      for (int q = 0; q < NumPorts; q++) streams += int'(seen_other[q]);
      if (streams >= 2) contested++;
    end
  endfunction

  // ==========================================================================
  // Two lookaheads for one output while a buffered flit waits
  // ==========================================================================

  // At router (0,0) the cluster, the allocator and the controller all send to cluster (1,0)
  // through the east output. In each round two of them send in one cycle, so that one is
  // buffered, and the third sends one to three cycles later, while the winner still streams.
  task automatic test_la_conflict();
    int unsigned endpoints    [3];
    int unsigned order        [6] [3];
    int unsigned first;
    int unsigned second;
    int unsigned third;
    int unsigned offset;
    int unsigned ids          [$];
    packet_t     packet       [3];
    longint      base;
    int          worst;
    int          buffered;
    int          cases;
    int          back_to_back;

    watchdog_limit = 200_000;
    endpoints = '{0, AllocEndpoint, CtrlEndpoint};
    order = '{'{0, 1, 2}, '{0, 2, 1}, '{1, 0, 2}, '{1, 2, 0}, '{2, 0, 1}, '{2, 1, 0}};
    assert_reset();
    release_reset();
    set_backpressure(100, 0);
    repeat (10) @(posedge clk);
    clear_log();
    log_on = 1'b1;

    for (int round = 0; round < 36; round++) begin
      first = endpoints[order[round%6][0]];
      second = endpoints[order[round%6][1]];
      third = endpoints[order[round%6][2]];
      offset = 1 + (round / 6) % 3;
      packet[0] = directed_packet(first, 1, VNET_CTRL, (round < 18) ? 3 : MaxPacketFlits);
      packet[1] = directed_packet(second, 1, VNET_SCAN, (round < 18) ? MaxPacketFlits : 3);
      packet[2] = directed_packet(third, 1, VNET_REQ, MaxPacketFlits);
      @(negedge clk);
      #1;
      base = cycle + 1;
      queue_at(base, first, packet[0]);
      queue_at(base, second, packet[1]);
      queue_at(base + offset, third, packet[2]);
      ids.delete();
      for (int n = 0; n < 3; n++) ids.push_back(packet[n].id);
      wait_delivered(ids, 500, $sformatf("round %0d", round));
      drain(1_000);
    end
    log_on = 1'b0;

    check_grant_bound(0, PORT_EAST, "router (0,0) east", worst, buffered);
    count_conflicts(0, PORT_EAST, "router (0,0) east", cases, back_to_back);
    $display("MEASURE la_conflict_buffered_flits %0d", buffered);
    $display("MEASURE la_conflict_worst_other_grants %0d (bound %0d)", worst, GrantBound - 1);
    $display("MEASURE la_conflict_cases %0d", cases);
    $display("MEASURE la_conflict_loser_next_back_to_back %0d", back_to_back);
    if (cases == 0) tb_error("no two lookaheads met one output while a buffered flit waited");
    if (back_to_back == 0) tb_error("no loser had its next flit arrive in the following cycle");
  endtask

  // ==========================================================================
  // A buffered head against two streams of body flits
  // ==========================================================================

  // The controller and the allocator stream 9-flit packets to cluster (1,0) through the east
  // output of router (0,0). Cluster (0,0) sends REQ packets of one and two flits into the same
  // output at spacings that walk through the phases of the two streams.
  task automatic test_head_vs_streams();
    packet_t     packet;
    int unsigned ids       [$];
    longint      base;
    int          worst;
    int          buffered;
    int          heads;
    int          contested;

    watchdog_limit = 200_000;
    assert_reset();
    release_reset();
    set_backpressure(100, 0);
    repeat (10) @(posedge clk);
    clear_log();
    log_on = 1'b1;

    for (int round = 0; round < 8; round++) begin
      ids.delete();
      @(negedge clk);
      #1;
      base = cycle + 1;
      for (int n = 0; n < 10; n++) begin
        packet = directed_packet(CtrlEndpoint, 1, VNET_SCAN, MaxPacketFlits);
        queue_at(base, CtrlEndpoint, packet);
        ids.push_back(packet.id);
        packet = directed_packet(AllocEndpoint, 1, VNET_CTRL, MaxPacketFlits);
        queue_at(base, AllocEndpoint, packet);
        ids.push_back(packet.id);
      end
      for (int n = 0; n < 12; n++) begin
        packet = directed_packet(0, 1, VNET_REQ, 1 + n % 2);
        queue_at(base + 12 + n * (5 + round) + n % 4, 0, packet);
        ids.push_back(packet.id);
      end
      wait_delivered(ids, 2_000, $sformatf("round %0d", round));
      drain(2_000);
    end
    log_on = 1'b0;

    check_grant_bound(0, PORT_EAST, "router (0,0) east", worst, buffered);
    count_contested_heads(0, PORT_EAST, PORT_LOCAL, heads, contested);
    $display("MEASURE head_streams_buffered_flits %0d", buffered);
    $display("MEASURE head_streams_worst_other_grants %0d (bound %0d)", worst, GrantBound - 1);
    $display("MEASURE head_streams_buffered_heads %0d", heads);
    $display("MEASURE head_streams_contested_heads %0d", contested);
    if (contested == 0) tb_error("no buffered head met both streams");
  endtask

  // ==========================================================================
  // A buffered head against three streams
  // ==========================================================================

  // Four inputs meet at the local output of router (0,0). The controller, the allocator and
  // cluster (1,0) stream 9-flit packets to cluster (0,0) on the west, south and east inputs, and
  // cluster (0,1) sends REQ packets of one and two flits on the north input at spacings that
  // walk through the phases of the three streams.
  task automatic test_fan_in();
    packet_t     packet;
    int unsigned ids       [$];
    longint      base;
    int          worst;
    int          buffered;
    int          heads;
    int          contested;

    watchdog_limit = 200_000;
    assert_reset();
    release_reset();
    set_backpressure(100, 0);
    repeat (10) @(posedge clk);
    clear_log();
    log_on = 1'b1;

    for (int round = 0; round < 8; round++) begin
      ids.delete();
      @(negedge clk);
      #1;
      base = cycle + 1;
      for (int n = 0; n < 8; n++) begin
        packet = directed_packet(CtrlEndpoint, 0, VNET_SCAN, MaxPacketFlits);
        queue_at(base, CtrlEndpoint, packet);
        ids.push_back(packet.id);
        packet = directed_packet(AllocEndpoint, 0, VNET_CTRL, MaxPacketFlits);
        queue_at(base, AllocEndpoint, packet);
        ids.push_back(packet.id);
        packet = directed_packet(1, 0, VNET_RSP, MaxPacketFlits);
        queue_at(base, 1, packet);
        ids.push_back(packet.id);
      end
      for (int n = 0; n < 12; n++) begin
        packet = directed_packet(MeshX, 0, VNET_REQ, 1 + n % 2);
        queue_at(base + 12 + n * (5 + round) + n % 4, MeshX, packet);
        ids.push_back(packet.id);
      end
      wait_delivered(ids, 3_000, $sformatf("round %0d", round));
      drain(2_000);
    end
    log_on = 1'b0;

    check_grant_bound(0, PORT_LOCAL, "router (0,0) local", worst, buffered);
    count_contested_heads(0, PORT_LOCAL, PORT_NORTH, heads, contested);
    $display("MEASURE fan_in_buffered_flits %0d", buffered);
    $display("MEASURE fan_in_worst_other_grants %0d (bound %0d)", worst, GrantBound - 1);
    $display("MEASURE fan_in_buffered_heads %0d", heads);
    $display("MEASURE fan_in_contested_heads %0d", contested);
    if (contested == 0) tb_error("no buffered head met the streams");
  endtask

  // ==========================================================================
  // Credit and VC reuse
  // ==========================================================================

  // Short RSP packets from three inputs of router (0,0) to cluster (1,0) recycle the two RSP
  // VCs of the east output, first with a fast sink and then with a slow one, and SCAN packets
  // stall on credits behind a slow sink. The VC selection reference runs on every output.
  task automatic test_credit_reuse();
    packet_t     packet;
    int unsigned ids    [$];
    int unsigned sources[3];

    watchdog_limit = 300_000;
    sources = '{0, AllocEndpoint, CtrlEndpoint};
    assert_reset();
    release_reset();
    set_backpressure(100, 0);
    repeat (10) @(posedge clk);
    cover_reuse_next    = 0;
    cover_push_pop      = 0;
    cover_credit_select = 0;

    for (int phase = 0; phase < 3; phase++) begin
      ids.delete();
      for (int e = 0; e < MaxEndpoints; e++) sink_drain_pct[e] = (phase == 0) ? 100 : 40;
      for (int n = 0; n < 60; n++) begin
        foreach (sources[s]) begin
          if (phase < 2) begin
            packet = directed_packet(sources[s], 1, VNET_RSP, $urandom_range(3, 1));
          end else begin
            packet = directed_packet(sources[s], 1, VNET_SCAN, MaxPacketFlits);
          end
          queue_packet(sources[s], packet);
          ids.push_back(packet.id);
        end
      end
      wait_delivered(ids, 20_000, $sformatf("phase %0d", phase));
      drain(5_000);
    end

    $display("MEASURE credit_reuse_vc_taken_next_cycle %0d", cover_reuse_next);
    $display("MEASURE credit_reuse_vc_freed_while_other_taken %0d", cover_push_pop);
    $display("MEASURE credit_reuse_credit_selected_on_arrival %0d", cover_credit_select);
    $display("MEASURE credit_reuse_selection_errors %0d", selection_errors);
    if (cover_reuse_next == 0) tb_error("no VC was taken in the cycle after its last credit");
    if (cover_push_pop == 0) tb_error("no VC was freed in the cycle another was taken");
    if (cover_credit_select == 0) tb_error("no stalled VC sent in the cycle after its credit");
  endtask
