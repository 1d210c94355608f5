// ============================================================================
// tb_mesh.sv  Router mesh testbench with endpoint models
// ============================================================================

module tb_mesh
  import hw_pkg::*;
  import hw_rtr_tb_pkg::*;
#(
    parameter int unsigned MeshX = 4,
    parameter int unsigned MeshY = 4
);

  localparam int unsigned NumRouters = MeshX * MeshY;
  localparam int unsigned NumEndpoints = NumRouters + 2;
  localparam int unsigned CtrlEndpoint = NumRouters;
  localparam int unsigned AllocEndpoint = NumRouters + 1;

  localparam int unsigned RspVc = VNET_RSP * VcsPerVnet;

  // ==========================================================================
  // Clock, resets and mesh wiring
  // ==========================================================================

  logic                             clk;
  logic                             rst_n;
  logic                             bfm_rst_n;

  wire link_la_t     [NumPorts-1:0] in_la     [NumRouters];
  wire link_flit_t   [NumPorts-1:0] in_flit   [NumRouters];
  wire link_credit_t [NumPorts-1:0] in_credit [NumRouters];
  wire link_la_t     [NumPorts-1:0] out_la    [NumRouters];
  wire link_flit_t   [NumPorts-1:0] out_flit  [NumRouters];
  wire link_credit_t [NumPorts-1:0] out_credit[NumRouters];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // The cycle count advances on the falling edge so that every rising-edge process reads one value
  always @(negedge clk) cycle++;

  for (genvar r = 0; r < NumRouters; r++) begin : g_router
    localparam int unsigned X = r % MeshX;
    localparam int unsigned Y = r / MeshX;

    hw_rtr u_rtr (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .x_i         (CoordWidth'(X)),
        .y_i         (CoordWidth'(Y)),
        .in_la_i     (in_la[r]),
        .in_flit_i   (in_flit[r]),
        .in_credit_o (in_credit[r]),
        .out_la_o    (out_la[r]),
        .out_flit_o  (out_flit[r]),
        .out_credit_i(out_credit[r])
    );

    for (genvar p = 0; p < NumPorts; p++) begin : g_port
      localparam bit HasNeighbour =
          (p == PORT_NORTH && Y + 1 < MeshY) || (p == PORT_EAST && X + 1 < MeshX) ||
          (p == PORT_SOUTH && Y > 0) || (p == PORT_WEST && X > 0);
      localparam int unsigned Neighbour =
          (p == PORT_NORTH) ? r + MeshX : (p == PORT_EAST) ? r + 1 :
          (p == PORT_SOUTH) ? r - MeshX : r - 1;
      localparam int unsigned Opposite =
          (p == PORT_NORTH) ? PORT_SOUTH : (p == PORT_EAST) ? PORT_WEST :
          (p == PORT_SOUTH) ? PORT_NORTH : PORT_EAST;
      localparam int Endpoint =
          (p == PORT_LOCAL) ? r : (r == 0 && p == PORT_WEST) ? CtrlEndpoint :
          (r == 0 && p == PORT_SOUTH) ? AllocEndpoint : -1;

      if (p != PORT_LOCAL && HasNeighbour) begin : g_neighbour
        assign in_la[Neighbour][Opposite] = out_la[r][p];
        assign in_flit[Neighbour][Opposite] = out_flit[r][p];
        assign out_credit[r][p] = in_credit[Neighbour][Opposite];

        // Credit and packet invariants of the link, read from both routers
        hw_rtr_link_check u_link_check (
            .clk_i(clk),
            .rst_ni(rst_n),
            .credit_count_i(u_rtr.credit_count[p]),
            .sent_open_i(u_rtr.u_lemmas.sent_open_o[p]),
            .stage_valid_i({
              u_rtr.u_lemmas.switch_valid_o[p],
              out_flit[r][p].valid,
              g_router[Neighbour].u_rtr.u_lemmas.register_valid_o[Opposite]
            }),
            .stage_ctrl_i({
              u_rtr.u_lemmas.switch_ctrl_o[p],
              out_flit[r][p].flit.ctrl,
              g_router[Neighbour].u_rtr.u_lemmas.register_ctrl_o[Opposite]
            }),
            .stage_hold_i({2'b11, g_router[Neighbour].u_rtr.u_lemmas.register_hold_o[Opposite]}),
            .stage_la_known_i(3'b110),
            .stage_la_i({
              u_rtr.u_lemmas.switch_la_o[p],
              g_router[Neighbour].u_rtr.u_lemmas.register_la_o[Opposite],
              link_la_t'('0)
            }),
            .port_known_i(1'b1),
            .sent_port_i(u_rtr.u_lemmas.sent_port_o[p]),
            .route_i(g_router[Neighbour].u_rtr.u_lemmas.route_o[Opposite]),
            .buffer_count_i(g_router[Neighbour].u_rtr.u_lemmas.buffer_count_o[Opposite]),
            .buffer_open_i(g_router[Neighbour].u_rtr.u_lemmas.buffer_open_o[Opposite]),
            .credit_i(in_credit[Neighbour][Opposite])
        );
      end else if (Endpoint >= 0) begin : g_endpoint
        hw_rtr_source u_source (
            .clk_i     (clk),
            .rst_ni    (bfm_rst_n),
            .endpoint_i(Endpoint),
            .la_o      (in_la[r][p]),
            .flit_o    (in_flit[r][p]),
            .credit_i  (in_credit[r][p])
        );

        hw_rtr_sink u_sink (
            .clk_i     (clk),
            .rst_ni    (bfm_rst_n),
            .endpoint_i(Endpoint),
            .flit_i    (out_flit[r][p]),
            .credit_o  (out_credit[r][p])
        );
      end else begin : g_unconnected
        assign in_la[r][p] = '0;
        assign in_flit[r][p] = '0;
        assign out_credit[r][p] = '0;
      end

      hw_rtr_link_monitor u_input_monitor (
          .clk_i      (clk),
          .rst_ni     (rst_n),
          .link_i     (link_of(r, p, 1'b0)),
          .x_i        (X),
          .y_i        (Y),
          .port_i     (port_e'(p)),
          .is_output_i(1'b0),
          .connected_i(HasNeighbour || Endpoint >= 0),
          .la_i       (in_la[r][p]),
          .flit_i     (in_flit[r][p]),
          .credit_i   (in_credit[r][p])
      );

      hw_rtr_link_monitor u_output_monitor (
          .clk_i      (clk),
          .rst_ni     (rst_n),
          .link_i     (link_of(r, p, 1'b1)),
          .x_i        (X),
          .y_i        (Y),
          .port_i     (port_e'(p)),
          .is_output_i(1'b1),
          .connected_i(HasNeighbour || Endpoint >= 0),
          .la_i       (out_la[r][p]),
          .flit_i     (out_flit[r][p]),
          .credit_i   (out_credit[r][p])
      );
    end
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  longint watchdog_limit = 200_000;

  initial begin
    forever begin
      @(posedge clk);
      if (cycle > watchdog_limit) begin
        $display("FAIL %s: watchdog expired at cycle %0d", test_name, cycle);
        $fatal(1, "watchdog expired");
      end
    end
  end

  // ==========================================================================
  // Reset sequences
  // ==========================================================================

  // Both resets are asserted between clock edges and cleared on falling edges
  task automatic assert_reset();
    @(posedge clk);
    #2;
    rst_n     = 1'b0;
    bfm_rst_n = 1'b0;
    repeat (4) @(posedge clk);
    clear_all();
  endtask

  // The endpoint models leave reset one cycle ahead of the routers, so a packet queued in reset is
  // on the link in the first cycle after the router reset ends
  task automatic release_reset();
    @(negedge clk);
    bfm_rst_n = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ==========================================================================
  // Traffic
  // ==========================================================================

  // A quarter of the packets go to the controller or the allocator
  function automatic int unsigned random_destination(int unsigned source);
    int unsigned destination;
    do begin
      if ($urandom_range(3) == 0) destination = $urandom_range(AllocEndpoint, CtrlEndpoint);
      else destination = $urandom_range(NumEndpoints - 1);
    end while (destination == source);
    return destination;
  endfunction

  function automatic packet_t random_packet(int unsigned source);
    int unsigned destination;
    vnet_e       vnet;
    int unsigned len;
    destination = random_destination(source);
    vnet        = vnet_e'($urandom_range(NumVnets - 1));
    len         = $urandom_range(MaxPacketFlits, 1);
    return new_packet(source, destination, vnet, len);
  endfunction

  task automatic queue_random(int unsigned per_endpoint);
    packet_t packet;
    for (int n = 0; n < per_endpoint; n++) begin
      for (int e = 0; e < NumEndpoints; e++) begin
        packet = random_packet(e);
        if ($urandom_range(9) == 0) packet.gap = 8'($urandom_range(4, 1));
        queue_packet(e, packet);
      end
    end
  endtask

  // Run until every queued packet is sent, changing backpressure now and then
  task automatic run_until_sent(int unsigned max_cycles, int unsigned phase_cycles);
    longint start;
    int unsigned queued;
    start = cycle;
    while (queued_packets() != 0 || sources_busy() != 0) begin
      if ((cycle - start) % phase_cycles == 0) randomize_backpressure();
      if (cycle - start > max_cycles) begin
        queued = queued_packets();
        tb_error($sformatf(
                 "injection incomplete after %0d cycles: %0d packets queued", max_cycles, queued));
        return;
      end
      @(posedge clk);
    end
  endtask

  // Every packet delivered and every credit back
  task automatic drain(int unsigned max_cycles);
    longint start;
    int unsigned shown;
    int unsigned busy;
    head_t head;
    for (int e = 0; e < MaxEndpoints; e++) sink_hold[e] = '0;
    start = cycle;
    while (in_flight.num() != 0 || links_busy() != 0 || sources_busy() != 0 ||
           queued_packets() != 0) begin
      if (cycle - start > max_cycles) begin
        busy = links_busy();
        tb_error($sformatf(
                 "drain incomplete after %0d cycles: %0d packets in flight, %0d VCs busy",
                 max_cycles,
                 in_flight.num(),
                 busy
                 ));
        shown = 0;
        foreach (in_flight[id]) begin
          if (shown < 8) begin
            head = in_flight[id].packet.head;
            $display("  lost packet %0d from %s to %s vnet %0d len %0d sent at %0d", id,
                     endpoint_name(endpoint_of(in_flight[id].source)), endpoint_name(head.dst),
                     in_flight[id].packet.vnet, in_flight[id].packet.len, in_flight[id].sent_cycle);
          end
          shown++;
        end
        return;
      end
      @(posedge clk);
    end

    // Nothing may arrive after the drain
    repeat (50) @(posedge clk);
    if (links_busy() != 0) tb_error("link activity after the drain");
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_random();
    int unsigned packets;
    int unsigned expected;
    longint start;
    if (!$value$plusargs("PACKETS=%d", packets)) packets = (NumRouters > 4) ? 300 : 1000;
    watchdog_limit = 1_000_000;
    assert_reset();
    release_reset();
    start = cycle;
    queue_random(packets);
    run_until_sent(900_000, 400);
    drain(20_000);
    $display("MEASURE random_packets_delivered %0d", packets_delivered);
    $display("MEASURE random_flits_delivered %0d", flits_delivered);
    $display("MEASURE random_cycles %0d", cycle - start);
    expected = packets * NumEndpoints;
    if (packets_delivered != expected) begin
      tb_error($sformatf("%0d packets delivered, %0d sent", packets_delivered, expected));
    end
  endtask

  task automatic first_cycle_injection();
    packet_t packet;
    for (int e = 0; e < NumEndpoints; e++) begin
      packet = random_packet(e);
      queue_packet(e, packet);
      source_idle_pct[e] = 0;
      sink_drain_pct[e]  = 100;
      sink_hold[e]       = '0;
    end
    release_reset();
    // Lookahead in the first cycle, its flit in the second
    @(posedge clk);
    @(posedge clk);
    #1;
    for (int e = 0; e < NumEndpoints; e++) begin
      int unsigned router;
      int unsigned port;
      string       name;
      router = (e < NumRouters) ? e : 0;
      port   = (e < NumRouters) ? PORT_LOCAL : (e == CtrlEndpoint) ? PORT_WEST : PORT_SOUTH;
      if (!link_valid_now[link_of(router, port, 1'b0)]) begin
        name = endpoint_name(endpoint_of(e));
        tb_error($sformatf("no flit from %s behind a lookahead in the first cycle after reset", name
                 ));
      end
    end
  endtask

  task automatic test_reset();
    int unsigned packets;
    int unsigned expected;
    watchdog_limit = 300_000;
    assert_reset();
    release_reset();

    // Two resets in mid-traffic, each followed by an injection in the first cycle
    for (int round = 0; round < 2; round++) begin
      queue_random(60);
      randomize_backpressure();
      repeat ($urandom_range(900, 300)) @(posedge clk);
      $display("reset in mid-traffic at cycle %0d with %0d packets in flight", cycle,
               in_flight.num());
      if (in_flight.num() == 0) tb_error("no packet in flight at the reset");
      assert_reset();
      packets_delivered = 0;
      first_cycle_injection();
    end

    packets = 60;
    queue_random(packets);
    run_until_sent(200_000, 400);
    drain(20_000);
    expected = (packets + 1) * NumEndpoints;
    if (packets_delivered != expected) begin
      tb_error($sformatf("%0d packets delivered after reset, %0d sent", packets_delivered, expected
               ));
    end
  endtask

  task automatic test_random_init();
    watchdog_limit = 200_000;
    // The routers start from the simulator's random state, held in reset from time zero
    repeat (20) @(posedge clk);
    clear_all();
    first_cycle_injection();
    queue_random(40);
    run_until_sent(100_000, 400);
    drain(20_000);
    if (packets_delivered != 41 * NumEndpoints) begin
      tb_error($sformatf("%0d packets delivered, %0d sent", packets_delivered, 41 * NumEndpoints));
    end
  endtask

  // Two packets of one flow wait in both VCs of an input for both downstream VCs
  task automatic test_overtake();
    int unsigned source;
    int unsigned destination;
    int unsigned router;
    int unsigned link_north;
    packet_t filler[2];
    packet_t first;
    packet_t second;
    int unsigned north_flits;
    longint start;
    int hold_vc;
    bit waiting;
    bit settled;

    watchdog_limit = 100_000;
    source         = 1;
    destination    = MeshX + 1;
    router         = 1;
    link_north     = link_of(router, PORT_NORTH, 1'b1);
    assert_reset();
    release_reset();

    for (int round = 0; round < 4; round++) begin
      set_backpressure(100, 0);
      sink_hold[destination] = '1;

      // Fill both RSP VCs on the north output of router (1,0)
      for (int f = 0; f < 2; f++) begin
        filler[f] = new_packet(CtrlEndpoint, destination, VNET_RSP, 8);
        queue_packet(CtrlEndpoint, filler[f]);
      end
      start = cycle;
      while (!(link_outstanding[link_north][RspVc] == VcDepth &&
               link_outstanding[link_north][RspVc+1] == VcDepth &&
               !link_open[link_north][RspVc] && !link_open[link_north][RspVc+1])) begin
        if (cycle - start > 400) begin
          tb_error($sformatf("round %0d: fillers did not take both north RSP VCs", round));
          return;
        end
        @(posedge clk);
      end
      repeat (10) @(posedge clk);
      north_flits = link_flits[link_north];

      // Older packet on one input VC, younger on the other
      first = new_packet(source, destination, VNET_RSP, 2);
      second = new_packet(source, destination, VNET_RSP, 2);
      first.vc_mask = (round % 2 == 0) ? 2'b01 : 2'b10;
      second.vc_mask = ~first.vc_mask;
      queue_packet(source, first);
      queue_packet(source, second);
      repeat (40) @(posedge clk);
      waiting = head_departure.exists(first.id) && head_departure.exists(second.id);
      if (!waiting || head_departure[first.id] >= head_departure[second.id]) begin
        tb_error($sformatf("round %0d: both packets not waiting in router (1,0)", round));
        return;
      end
      if (link_flits[link_north] != north_flits) begin
        tb_error($sformatf("round %0d: north output moved while both VCs lacked credits", round));
      end

      // Free one downstream VC by draining one filler at the sink
      hold_vc = -1;
      for (int c = 0; c < NumVcs; c++) begin
        if (rx_state[destination][c].open && rx_state[destination][c].id == filler[round/2].id)
          hold_vc = c;
      end
      if (hold_vc < 0) begin
        tb_error($sformatf("round %0d: filler not found at the sink", round));
        return;
      end
      sink_hold[destination][hold_vc] = 1'b0;

      start = cycle;
      settled = 1'b0;
      while (!settled && cycle - start < 400) begin
        @(posedge clk);
        settled = tail_arrival.exists(first.id) || head_arrival.exists(second.id);
      end
      if (!tail_arrival.exists(first.id)) begin
        tb_error($sformatf("round %0d: older packet %0d not delivered first", round, first.id));
      end
      if (head_arrival.exists(second.id)) begin
        tb_error($sformatf("round %0d: younger packet %0d took the freed VC", round, second.id));
      end
      drain(5_000);
    end
  endtask

  // RSP held at one sink must not hold up the other virtual networks
  task automatic test_isolation();
    packet_t packet;
    int unsigned blocked;
    int unsigned others;
    int unsigned delivered;
    int held;
    longint start;
    watchdog_limit = 400_000;
    blocked = MeshX + 1;
    assert_reset();
    release_reset();
    for (int e = 0; e < NumEndpoints; e++) begin
      sink_drain_pct[e]  = $urandom_range(100, 50);
      source_idle_pct[e] = $urandom_range(50, 0);
      sink_hold[e]       = '0;
    end
    sink_hold[blocked][RspVc+:VcsPerVnet] = '1;

    others = 0;
    for (int n = 0; n < 40; n++) begin
      for (int e = 0; e < NumEndpoints; e++) begin
        if (n < 10 && e != blocked) begin
          packet = new_packet(e, blocked, VNET_RSP, $urandom_range(MaxPacketFlits, 1));
          queue_packet(e, packet);
        end
        packet = random_packet(e);
        if (packet.vnet == VNET_RSP) packet.vnet = vnet_e'($urandom_range(VNET_REQ, VNET_CTRL));
        queue_packet(e, packet);
        others++;
      end
    end
    for (int v = 0; v < NumVnets; v++) vnet_delivered[v] = 0;

    start = cycle;
    delivered = 0;
    while (delivered != others && cycle - start < 100_000) begin
      @(posedge clk);
      delivered = vnet_delivered[VNET_CTRL] + vnet_delivered[VNET_SCAN] + vnet_delivered[VNET_REQ];
    end
    $display("MEASURE isolation_other_packets %0d", delivered);
    $display("MEASURE isolation_cycles %0d", cycle - start);
    if (delivered != others) begin
      tb_error(
          $sformatf(
          "%0d of %0d CTRL, SCAN and REQ packets delivered while RSP was held", delivered, others));
    end
    // With no credit back, each held VC can take at most one packet
    if (vnet_delivered[VNET_RSP] > VcsPerVnet) begin
      tb_error($sformatf("%0d RSP packets reached the held sink", vnet_delivered[VNET_RSP]));
    end
    held = link_outstanding[link_of(blocked, PORT_LOCAL, 1'b1)][RspVc] +
        link_outstanding[link_of(blocked, PORT_LOCAL, 1'b1)][RspVc+1];
    if (held == 0) tb_error("no RSP flit reached the held sink");
    drain(50_000);
  endtask

  `include "tb_mesh_checks.svh"
  `include "tb_mesh_pipeline.svh"
  `include "tb_mesh_measure.svh"

  // ==========================================================================
  // Test selection
  // ==========================================================================

  initial begin
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "random";
    if (!$value$plusargs("TRACE_ID=%d", trace_id)) trace_id = 0;
    if (!$value$plusargs("TRACE_LINK=%d", trace_link)) trace_link = -1;
    rst_n = 1'b0;
    bfm_rst_n = 1'b0;
    mesh_x = MeshX;
    mesh_y = MeshY;
    test_name = $sformatf("rtr_%s_%0dx%0d", name, MeshX, MeshY);
    set_backpressure(100, 0);
    clear_links();

    case (name)
      "random":       test_random();
      "reset":        test_reset();
      "random_init":  test_random_init();
      "overtake":     test_overtake();
      "measure":      test_measure();
      "isolation":    test_isolation();
      "la_conflict":  test_la_conflict();
      "head_streams": test_head_vs_streams();
      "credit_reuse": test_credit_reuse();
      "fan_in":       test_fan_in();
      default:        tb_error($sformatf("unknown test %s", name));
    endcase

    if (error_count == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %s (%0d errors)", test_name, first_error, error_count);
      $fatal(1, "test failed");
    end
    $finish;
  end

endmodule
