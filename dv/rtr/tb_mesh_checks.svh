// ============================================================================
// tb_mesh_checks.svh  Flit logs, grant bound and VC selection checks
// ============================================================================

  // ==========================================================================
  // Router pipeline timing
  // ==========================================================================

  // Cycles from a flit on an input link to the same flit on an output link
  localparam int unsigned BypassCycles = 2;
  localparam int unsigned BufferedCycles = 4;
  // A buffered flit first requests the switch this many cycles after it is on the link
  localparam int unsigned RequestCycles = 2;
  // A grant puts its flit on the output link this many cycles later, on either path
  localparam int unsigned GrantCycles = 2;
  // A waiting buffered flit is granted within this many grants of its output
  localparam int unsigned GrantBound = 4;

  // ==========================================================================
  // Timed injection
  // ==========================================================================

  typedef struct packed {
    longint      at;
    int unsigned source;
    packet_t     packet;
  } timed_packet_t;

  timed_packet_t timed_queue[$];

  // Queued at its source in the given cycle, so all packets of one cycle leave together
  function automatic void queue_at(longint at, int unsigned source, packet_t packet);
    timed_packet_t entry;
    entry.at     = at;
    entry.source = source;
    entry.packet = packet;
    timed_queue.push_back(entry);
  endfunction

  initial begin
    timed_packet_t keep[$];
    forever begin
      @(negedge clk);
      #1;
      keep.delete();
      foreach (timed_queue[i]) begin
        if (timed_queue[i].at <= cycle) queue_packet(timed_queue[i].source, timed_queue[i].packet);
        else keep.push_back(timed_queue[i]);
      end
      timed_queue = keep;
    end
  end

  // ==========================================================================
  // Flit log
  // ==========================================================================

  typedef struct packed {
    longint      cycle;
    int unsigned id;
    int unsigned index;
    int unsigned vc;
  } logged_flit_t;

  bit           log_on = 1'b0;
  logged_flit_t flit_log      [MaxLinks][     $];
  int unsigned  log_packet    [MaxLinks][NumVcs];
  int unsigned  log_index     [MaxLinks][NumVcs];
  longint       log_seen      [longint];

  function automatic longint log_key(int unsigned link, int unsigned id, int unsigned index);
    return (longint'(link) << 40) | (longint'(id) << 8) | longint'(index);
  endfunction

  function automatic void log_flit(int unsigned link, flit_t flit);
    int unsigned  vc;
    head_t        head;
    logged_flit_t entry;
    vc = {flit.ctrl.vnet, flit.ctrl.vc};
    if (flit.ctrl.ftype[0]) begin
      head = flit.payload;
      log_packet[link][vc] = head.fields;
      log_index[link][vc] = 0;
    end
    entry.cycle = cycle;
    entry.id    = log_packet[link][vc];
    entry.index = log_index[link][vc];
    entry.vc    = vc;
    flit_log[link].push_back(entry);
    log_seen[log_key(link, entry.id, entry.index)] = cycle;
    log_index[link][vc]++;
  endfunction

  function automatic void clear_log();
    for (int l = 0; l < MaxLinks; l++) flit_log[l].delete();
    log_seen.delete();
  endfunction

  // Cycle in which a flit was on the given link, or -1
  function automatic longint seen_on(int unsigned link, int unsigned id, int unsigned index);
    longint key;
    key = log_key(link, id, index);
    return log_seen.exists(key) ? log_seen[key] : -1;
  endfunction

  // Cycle in which a flit was on an input link of a router, with that input, or -1
  function automatic longint arrival(int unsigned router, int unsigned id, int unsigned index,
                                     output int unsigned port);
    longint seen;
    port = NumPorts;
    for (int p = 0; p < NumPorts; p++) begin
      seen = seen_on(link_of(router, p, 1'b0), id, index);
      if (seen >= 0) begin
        port = p;
        return seen;
      end
    end
    return -1;
  endfunction

  for (genvar r = 0; r < NumRouters; r++) begin : g_log_router
    for (genvar p = 0; p < NumPorts; p++) begin : g_log_port
      always @(posedge clk) begin
        if (log_on && rst_n === 1'b1) begin
          if (in_flit[r][p].valid === 1'b1) log_flit(link_of(r, p, 1'b0), in_flit[r][p].flit);
          if (out_flit[r][p].valid === 1'b1) log_flit(link_of(r, p, 1'b1), out_flit[r][p].flit);
        end
      end
    end
  end

  // ==========================================================================
  // Grant bound
  // ==========================================================================

  // Every flit that left one output while the log ran is checked. A buffered flit may request
  // from RequestCycles after its arrival, or from the cycle after the previous grant of its
  // input, and must be granted before GrantBound grants of other inputs have gone by.
  function automatic void check_grant_bound(int unsigned router, int unsigned port, string name,
                                            output int worst, output int buffered);
    int unsigned  out_link;
    int unsigned  input_port;
    longint       last_grant    [NumPorts];
    longint       arrived;
    longint       grant;
    longint       first_request;
    int           others;
    logged_flit_t departing;
    out_link = link_of(router, port, 1'b1);
    worst    = 0;
    buffered = 0;
    for (int q = 0; q < NumPorts; q++) last_grant[q] = -1000;
    for (int i = 0; i < flit_log[out_link].size(); i++) begin
      departing = flit_log[out_link][i];
      arrived   = arrival(router, departing.id, departing.index, input_port);
      if (arrived < 0) begin
        tb_error($sformatf(
                 "%s: flit %0d of packet %0d left with no arrival logged",
                 name,
                 departing.index,
                 departing.id
                 ));
        continue;
      end
      grant = departing.cycle - GrantCycles;
      first_request = arrived + RequestCycles;
      if (last_grant[input_port] + 1 > first_request) first_request = last_grant[input_port] + 1;
      last_grant[input_port] = grant;
      if (departing.cycle <= arrived + BypassCycles) continue;

      buffered++;
      others = 0;
      for (int j = i - 1; j >= 0; j--) begin
        if (flit_log[out_link][j].cycle - GrantCycles < first_request) break;
        others++;
      end
      if (others > worst) worst = others;
      if (others >= GrantBound) begin
        tb_error($sformatf(
                 "%s: flit %0d of packet %0d from input %0d waited for %0d other grants from cycle %0d, bound %0d",
                 name,
                 departing.index,
                 departing.id,
                 input_port,
                 others,
                 first_request,
                 GrantBound - 1
                 ));
      end
    end
  endfunction

  // ==========================================================================
  // VC selection reference
  // ==========================================================================

  // Free-VC queue of every router output and virtual network, rebuilt from the link alone. A VC
  // joins its queue in the cycle its last credit arrives after its tail and may be taken from the
  // next cycle. A head seen on the link took its VC GrantCycles earlier, from the queue's head.
  int unsigned free_vc                 [MaxLinks][NumVnets] [$];
  longint      free_since              [MaxLinks][NumVnets] [$];
  int          sel_out                 [MaxLinks][  NumVcs];
  logic        sel_draining            [MaxLinks][  NumVcs];
  longint      sel_zero_since          [MaxLinks][  NumVcs];
  int unsigned cover_reuse_next = 0;
  int unsigned cover_push_pop = 0;
  int unsigned cover_credit_select = 0;
  int unsigned selection_errors = 0;

  function automatic void selection_reset(int unsigned link);
    for (int v = 0; v < NumVnets; v++) begin
      free_vc[link][v].delete();
      free_since[link][v].delete();
      for (int k = 0; k < VcsPerVnet; k++) begin
        free_vc[link][v].push_back(k);
        free_since[link][v].push_back(-1000);
      end
    end
    for (int c = 0; c < NumVcs; c++) begin
      sel_out[link][c]        = 0;
      sel_draining[link][c]   = 1'b0;
      sel_zero_since[link][c] = -1;
    end
  endfunction

  function automatic void selection_credit(int unsigned link, int unsigned vc);
    int unsigned vnet;
    vnet = vc / VcsPerVnet;
    if (sel_out[link][vc] > 0) sel_out[link][vc]--;
    if (sel_zero_since[link][vc] == -2) sel_zero_since[link][vc] = cycle;
    if (sel_out[link][vc] == 0 && sel_draining[link][vc]) begin
      sel_draining[link][vc] = 1'b0;
      free_vc[link][vnet].push_back(vc % VcsPerVnet);
      free_since[link][vnet].push_back(cycle);
    end
  endfunction

  function automatic void selection_flit(int unsigned link, string name, flit_t flit);
    int unsigned vc;
    int unsigned vnet;
    longint      grant;
    string       held;
    vc    = {flit.ctrl.vnet, flit.ctrl.vc};
    vnet  = flit.ctrl.vnet;
    grant = cycle - GrantCycles;
    if (flit.ctrl.ftype[0]) begin
      if (free_vc[link][vnet].size() == 0 || free_since[link][vnet][0] >= grant ||
          free_vc[link][vnet][0] != flit.ctrl.vc) begin
        held = "";
        foreach (free_vc[link][vnet][i]) begin
          held = {
            held,
            $sformatf(
                " VC %0d free from %0d", free_vc[link][vnet][i], free_since[link][vnet][i] + 1
            )
          };
        end
        selection_errors++;
        tb_error($sformatf(
                 "%s: head granted in cycle %0d took VNET %0d VC %0d, queue holds%s",
                 name,
                 grant,
                 vnet,
                 flit.ctrl.vc,
                 (held == "") ? " nothing" : held
                 ));
        // Follow the design, so that one fault is reported once
        for (int i = 0; i < free_vc[link][vnet].size(); i++) begin
          if (free_vc[link][vnet][i] == flit.ctrl.vc) begin
            free_vc[link][vnet].delete(i);
            free_since[link][vnet].delete(i);
            break;
          end
        end
      end else begin
        if (free_since[link][vnet][0] == grant - 1) cover_reuse_next++;
        void'(free_vc[link][vnet].pop_front());
        void'(free_since[link][vnet].pop_front());
        foreach (free_since[link][vnet][i]) begin
          if (free_since[link][vnet][i] == grant) cover_push_pop++;
        end
      end
    end

    // A flit right after a credit that ended a stall, in the earliest cycle the pipeline allows
    if (sel_zero_since[link][vc] >= 0 && !flit.ctrl.ftype[0] &&
        cycle == sel_zero_since[link][vc] + GrantCycles + 1) begin
      cover_credit_select++;
    end
    sel_zero_since[link][vc] = -1;
    sel_out[link][vc]++;
    if (sel_out[link][vc] == VcDepth && !flit.ctrl.ftype[1]) sel_zero_since[link][vc] = -2;
    if (flit.ctrl.ftype[1]) sel_draining[link][vc] = 1'b1;
  endfunction

  for (genvar r = 0; r < NumRouters; r++) begin : g_select_router
    for (genvar p = 0; p < NumPorts; p++) begin : g_select_port
      string name;
      initial name = $sformatf("router (%0d,%0d) output %s", r % MeshX, r / MeshX, port_e'(p));

      always @(posedge clk) begin
        if (rst_n !== 1'b1) begin
          selection_reset(link_of(r, p, 1'b1));
        end else begin
          if (out_credit[r][p].valid === 1'b1)
            selection_credit(link_of(r, p, 1'b1), out_credit[r][p].vc);
          if (out_flit[r][p].valid === 1'b1)
            selection_flit(link_of(r, p, 1'b1), name, out_flit[r][p].flit);
        end
      end
    end
  end
