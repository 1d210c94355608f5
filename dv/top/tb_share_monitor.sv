// ============================================================================
// tb_share_monitor.sv  Injection link counts per cluster
// ============================================================================

`timescale 1ns / 1ps

module tb_share_monitor
  import hw_pkg::*;
#(
    parameter int unsigned MeshX    = 2,
    parameter int unsigned Clusters = 4,
    parameter int unsigned GapBins  = 16
) (
    input logic            clk_i,
    input logic            rst_ni,
    // Counts and checks stay idle while low
    input logic            enable_i,
    input longint unsigned cycle_i,
    // Controller to router (0,0) west, and its credits from the router
    input link_flit_t      link_i,
    input link_credit_t    credit_i,
    // SCAN stream from the scheduler into the controller NI
    input logic            handed_valid_i,
    input logic            handed_ready_i,
    input pkt_flit_t       handed_flit_i,
    // Scheduler reset and its takes of DMA packets
    input logic            sched_reset_ni,
    input logic            take_valid_i,
    input logic [     3:0] take_cluster_i,
    // Local output port of each cluster's router, into the cluster NI
    input link_flit_t      arrival_i      [Clusters]
);

  localparam int unsigned MaxSlotCycles = 16;

  // ==========================================================================
  // Counts since reset, read by the testbench between clock edges
  // ==========================================================================

  longint unsigned flits             [MaxClusters];
  longint unsigned payload           [MaxClusters];
  longint unsigned ctrl_flits        [MaxClusters];
  int unsigned     setups            [MaxClusters];
  int unsigned     data_packets      [MaxClusters];
  longint unsigned last_head         [MaxClusters];
  longint unsigned last_flit         [MaxClusters];
  longint unsigned last_setup        [MaxClusters];
  longint unsigned first_data        [MaxClusters];
  longint unsigned last_data         [MaxClusters];
  longint unsigned max_data_gap      [MaxClusters];
  longint unsigned busy_cycles;
  longint unsigned idle_cycles;

  // Idle cycles in which a SCAN flit could have been sent: a VC with an open
  // packet and a credit, or a VC with no packet and all its credits home
  longint unsigned idle_sendable;

  // Idle cycles in which an open packet's VC has no credit left
  longint unsigned idle_credit_stall;

  // Idle cycles between a tail and the next head, and between the head and
  // the tail of one packet, counted per length
  longint unsigned gaps              [  GapBins+1];
  longint unsigned stalls            [  GapBins+1];
  longint unsigned last_tail;
  longint unsigned head_cycle        [     NumVcs];
  int unsigned     head_length       [     NumVcs];

  // Cluster and cycle of every SCAN_DATA head while order_on is set
  bit              order_on;
  int              order_cluster     [$];
  longint unsigned order_cycle       [$];

  // VC held by a packet from its head until its last credit is home, and
  // heads sent while the other SCAN VC was held by the same or another cluster
  int              held_cluster      [     NumVcs];
  longint unsigned pairs_same;
  longint unsigned pairs_other;

  // Run of SCAN heads to one cluster on the link, and the cycle of its last
  int              run_cluster;
  int unsigned     run_length;
  longint unsigned run_at;

  // Slot grid at the hand-over: launches are SCAN heads handed to the NI.
  // A launch whose distance from the last is no whole number of slots has
  // slipped. Between two calls of grid_restart the counts cover one setting.
  int unsigned     slot_length;
  int unsigned     slot_previous;
  bit              slot_changing;
  longint unsigned launches;
  longint unsigned off_grid;
  longint unsigned last_launch;
  longint unsigned min_launch_gap;
  longint unsigned max_launch_gap;
  longint unsigned off_grid_at       [$];
  pkt_flit_t       handed_head       [$];

  // Slot log. The grid starts in the first cycle after the scheduler's reset.
  // While log_on is set every launch is kept with its place in the order of
  // launches since reset, and with the SCAN payload that the link had
  // carried when it was handed over.
  longint unsigned grid_origin;
  bit              sched_reset_q;
  bit              log_on;
  longint unsigned log_first;
  longint unsigned launch_cycle      [$];
  int              launch_cluster    [$];
  int unsigned     launch_flits      [$];
  bit              launch_data       [$];
  longint unsigned launch_link_payload[$];
  longint unsigned launch_total;
  longint unsigned tail_total;
  longint unsigned take_total;
  longint unsigned last_take         [MaxClusters];

  // Runs of takes of one cluster
  int              take_run_cluster;
  int unsigned     take_run_length;
  longint unsigned take_run_at;

  // Phases of takes and launches on the grid from reset, while phase_on is
  // set. A take that finds every earlier packet handed whole finds the lane
  // idle, and its launch may come no later than the first slot that starts
  // 4 or more cycles after it.
  bit              phase_on;
  longint unsigned take_phases       [MaxSlotCycles];
  longint unsigned idle_take_phases  [MaxSlotCycles];
  longint unsigned launch_delays     [3*MaxSlotCycles];
  longint unsigned phase_launches;
  longint unsigned off_phase;
  longint unsigned late_launches;
  bit              idle_take_waiting;
  longint unsigned idle_take_at;

  function automatic void log_start();
    log_on    = 1'b1;
    log_first = launch_total;
    launch_cycle.delete();
    launch_cluster.delete();
    launch_flits.delete();
    launch_data.delete();
    launch_link_payload.delete();
  endfunction

  function automatic void phase_start();
    phase_on          = 1'b1;
    phase_launches    = 0;
    off_phase         = 0;
    late_launches     = 0;
    idle_take_waiting = 1'b0;
    foreach (take_phases[p]) begin
      take_phases[p]      = 0;
      idle_take_phases[p] = 0;
    end
    foreach (launch_delays[d]) launch_delays[d] = 0;
  endfunction

  function automatic longint unsigned phase_of(longint unsigned at);
    return (at - grid_origin) % slot_length;
  endfunction

  // SCAN packets to each cluster, numbered in link order and in arrival order
  // at the cluster NI, each known by its head and first body flit
  typedef logic [2*PayloadWidth-1:0] signature_t;
  signature_t      sent_signature    [longint];
  bit              sent_complete     [longint];
  signature_t      arrived_signature [longint];
  bit              arrived_complete  [longint];
  longint unsigned scan_sent         [MaxClusters];
  longint unsigned scan_arrived      [MaxClusters];
  longint unsigned scan_compared     [MaxClusters];
  longint          sent_key          [     NumVcs];
  longint          arrival_key       [MaxClusters][NumVcs];

  // Link rule violations, with the first one kept
  int unsigned     errors;
  string           first_error;

  // Open packet of each VC of the link: cluster, SCAN_DATA, flits left
  int              open_cluster      [     NumVcs];
  bit              open_data         [     NumVcs];
  int unsigned     flits_left        [     NumVcs];

  // Flits sent minus credits returned, per VC
  int              in_flight         [     NumVcs];

  function automatic void clear();
    foreach (flits[c]) begin
      flits[c]        = 0;
      payload[c]      = 0;
      ctrl_flits[c]   = 0;
      setups[c]       = 0;
      data_packets[c] = 0;
      last_head[c]    = 0;
      last_flit[c]    = 0;
      last_setup[c]   = 0;
      first_data[c]   = 0;
      last_data[c]    = 0;
      max_data_gap[c] = 0;
    end
    foreach (open_cluster[v]) begin
      open_cluster[v] = -1;
      open_data[v]    = 1'b0;
      flits_left[v]   = 0;
      in_flight[v]    = 0;
    end
    foreach (held_cluster[v]) held_cluster[v] = -1;
    pairs_same  = 0;
    pairs_other = 0;
    run_cluster = -1;
    run_length  = 0;
    run_at      = 0;
    busy_cycles = 0;
    idle_cycles = 0;
    idle_sendable = 0;
    idle_credit_stall = 0;
    foreach (gaps[g]) begin
      gaps[g]   = 0;
      stalls[g] = 0;
    end
    last_tail = 0;
  endfunction

  function automatic void violation(string text);
    errors++;
    if (errors == 1) first_error = text;
    $error("share monitor: cycle %0d: %s", cycle_i, text);
  endfunction

  initial begin
    errors      = 0;
    first_error = "";
    order_on    = 1'b0;
    clear();
    slot_length    = 0;
    slot_previous  = 0;
    slot_changing  = 1'b0;
    grid_restart();
    foreach (scan_sent[c]) begin
      scan_sent[c]     = 0;
      scan_arrived[c]  = 0;
      scan_compared[c] = 0;
      for (int v = 0; v < int'(NumVcs); v++) arrival_key[c][v] = -1;
    end
    foreach (sent_key[v]) sent_key[v] = -1;
    grid_origin      = 0;
    sched_reset_q    = 1'b0;
    log_on           = 1'b0;
    log_first        = 0;
    launch_total     = 0;
    tail_total       = 0;
    take_total       = 0;
    take_run_cluster = -1;
    take_run_length  = 0;
    take_run_at      = 0;
    foreach (last_take[c]) last_take[c] = 0;
    phase_on = 1'b0;
    phase_start();
    phase_on = 1'b0;
  end

  // Counts of the grid start again, with the slot length to check against
  function automatic void grid_restart();
    launches       = 0;
    off_grid       = 0;
    off_grid_at.delete();
    last_launch    = 0;
    min_launch_gap = 0;
    max_launch_gap = 0;
  endfunction

  // A new slot length has been written. The gap to the next launch may hold
  // slots of both lengths, and the counts start again as the slip count does.
  function automatic void slot_change(int unsigned length);
    slot_previous = slot_length;
    slot_length   = length;
    slot_changing = (slot_previous != 0);
    off_grid      = 0;
    off_grid_at.delete();
  endfunction

  function automatic bit whole_slots(longint unsigned gap, int unsigned first, int unsigned second);
    if (second == 0) return (gap % first) == 0;
    for (longint unsigned used = 0; used <= gap; used += first) begin
      if ((gap - used) % second == 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic longint unsigned scan_outstanding();
    longint unsigned total;
    total = 0;
    foreach (scan_sent[c]) total += scan_sent[c] - scan_arrived[c];
    return total;
  endfunction

  function automatic longint key_of(int cluster, longint unsigned index);
    return (longint'(cluster) << 40) | longint'(index);
  endfunction

  // Head fields that the routers keep, la_port cleared
  function automatic logic [PayloadWidth-1:0] route_free(logic [PayloadWidth-1:0] payload);
    head_t head;
    head         = head_t'(payload);
    head.la_port = port_e'(0);
    return PayloadWidth'(head);
  endfunction

  // Compares the packets of a cluster known on both sides, in order
  function automatic void compare_order(int cluster);
    longint key;
    forever begin
      key = key_of(cluster, scan_compared[cluster]);
      if (!sent_complete.exists(key) || !arrived_complete.exists(key)) break;
      if (!sent_complete[key] || !arrived_complete[key]) break;
      if (sent_signature[key] != arrived_signature[key]) begin
        violation($sformatf(
                  "SCAN packet %0d to cluster %0d: arrived head %016h data %016h, sent head %016h data %016h",
                  scan_compared[cluster], cluster,
                  arrived_signature[key][2*PayloadWidth-1:PayloadWidth],
                  arrived_signature[key][PayloadWidth-1:0],
                  sent_signature[key][2*PayloadWidth-1:PayloadWidth],
                  sent_signature[key][PayloadWidth-1:0]));
      end
      sent_signature.delete(key);
      sent_complete.delete(key);
      arrived_signature.delete(key);
      arrived_complete.delete(key);
      scan_compared[cluster]++;
    end
  endfunction

  function automatic int cluster_of_head(head_t head);
    if (head.dst.port != EP_CLUSTER) return -1;
    return int'(head.dst.y) * int'(MeshX) + int'(head.dst.x);
  endfunction

  function automatic longint unsigned sum(longint unsigned values[MaxClusters]);
    longint unsigned total;
    total = 0;
    foreach (values[c]) total += values[c];
    return total;
  endfunction

  // ==========================================================================
  // Flits
  // ==========================================================================

  always @(posedge clk_i) if (enable_i) begin
    if (!rst_ni) begin
      foreach (open_cluster[v]) begin
        open_cluster[v] = -1;
        flits_left[v]   = 0;
        in_flight[v]    = 0;
      end
    end else begin
      if (credit_i.valid === 1'b1) begin
        in_flight[credit_i.vc]--;
        if (in_flight[credit_i.vc] < 0) begin
          violation($sformatf("credit for VC %0d with no flit in its buffer", credit_i.vc));
          in_flight[credit_i.vc] = 0;
        end
      end

      if (link_i.valid === 1'b1) begin
        flit_t flit;
        int    vc;
        int    cluster;
        flit = link_i.flit;
        vc   = {flit.ctrl.vnet, flit.ctrl.vc};
        busy_cycles++;
        in_flight[vc]++;
        if (in_flight[vc] > int'(VcDepth)) begin
          violation($sformatf("VC %0d has %0d flits sent without credit", vc, in_flight[vc]));
        end

        // Heads open a packet on their VC
        if (flit.ctrl.ftype[0]) begin
          head_t head;
          head = head_t'(flit.payload);
          if (open_cluster[vc] >= 0) begin
            violation($sformatf(
                      "head on VC %0d inside a packet to cluster %0d", vc, open_cluster[vc]));
          end
          cluster = cluster_of_head(head);
          if (cluster < 0 || cluster >= int'(Clusters)) begin
            violation($sformatf(
                      "head to endpoint %0d.%0d port %0d", head.dst.x, head.dst.y, head.dst.port));
            cluster = 0;
          end
          if (head.len == 0 || head.len > MaxPacketFlits ||
              flit.ctrl.ftype[1] != (head.len == 1)) begin
            violation($sformatf("head of %0d flits with flit type %0d", head.len, flit.ctrl.ftype));
          end
          if (last_tail != 0) begin
            gaps[(cycle_i-last_tail-1>GapBins)?GapBins : cycle_i-last_tail-1]++;
          end
          head_cycle[vc]  = cycle_i;
          head_length[vc] = head.len;

          // Heads sent while the other SCAN VC is held
          if (flit.ctrl.vnet == VNET_SCAN) begin
            if (held_cluster[vc^1] >= 0) begin
              if (held_cluster[vc^1] == cluster) pairs_same++;
              else pairs_other++;
            end
            held_cluster[vc] = cluster;
            if (cluster == run_cluster) begin
              run_length++;
            end else begin
              run_cluster = cluster;
              run_length  = 1;
            end
            run_at = cycle_i;
          end
          open_cluster[vc] = cluster;
          open_data[vc]    = (flit.ctrl.vnet == VNET_SCAN && head.mtype == MSG_SCAN_DATA);
          flits_left[vc]   = (head.len == 0) ? 0 : head.len - 1;
          last_head[cluster] = cycle_i;
          if (flit.ctrl.vnet == VNET_SCAN && head.mtype == MSG_SCAN_SETUP) begin
            setups[cluster]++;
            last_setup[cluster] = cycle_i;
          end

          // Gaps between SCAN_DATA heads of one cluster within a job
          if (open_data[vc]) begin
            if (data_packets[cluster] == 0) first_data[cluster] = cycle_i;
            else if (last_setup[cluster] < last_data[cluster] &&
                     cycle_i - last_data[cluster] > max_data_gap[cluster]) begin
              max_data_gap[cluster] = cycle_i - last_data[cluster];
            end
            last_data[cluster] = cycle_i;
            data_packets[cluster]++;
            if (order_on) begin
              order_cluster.push_back(cluster);
              order_cycle.push_back(cycle_i);
            end
          end
        end else if (open_cluster[vc] < 0) begin
          violation($sformatf("body flit on VC %0d with no open packet", vc));
        end else begin
          flits_left[vc]--;
          if ((flits_left[vc] == 0) != flit.ctrl.ftype[1]) begin
            violation(
                $sformatf(
                "flit type %0d with %0d flits of the packet left", flit.ctrl.ftype, flits_left[vc]
                ));
          end
        end

        // Counts of the cluster the packet goes to
        cluster = (open_cluster[vc] >= 0) ? open_cluster[vc] : 0;
        flits[cluster]++;
        last_flit[cluster] = cycle_i;
        if (flit.ctrl.vnet == VNET_CTRL) ctrl_flits[cluster]++;
        if (!flit.ctrl.ftype[0] && open_data[vc]) payload[cluster]++;
        if (flit.ctrl.ftype[1]) begin
          longint unsigned stall;
          stall = cycle_i - head_cycle[vc] + 1 - head_length[vc];
          stalls[(stall>GapBins)?GapBins : stall]++;
          open_cluster[vc] = -1;
          last_tail        = cycle_i;
        end
      end else begin
        bit sendable;
        bit starved;
        sendable = 1'b0;
        starved  = 1'b0;
        for (int vc = VNET_SCAN * VcsPerVnet; vc < (VNET_SCAN + 1) * VcsPerVnet; vc++) begin
          if (open_cluster[vc] >= 0 ? in_flight[vc] < int'(VcDepth) : in_flight[vc] == 0) begin
            sendable = 1'b1;
          end
          if (open_cluster[vc] >= 0 && in_flight[vc] >= int'(VcDepth)) starved = 1'b1;
        end
        idle_cycles++;
        if (sendable) idle_sendable++;
        if (starved) idle_credit_stall++;
      end

      // A VC is free again once its tail is sent and every credit is home
      foreach (held_cluster[v]) begin
        if (held_cluster[v] >= 0 && open_cluster[v] < 0 && in_flight[v] == 0) begin
          held_cluster[v] = -1;
        end
      end
    end
  end

  // ==========================================================================
  // Launches at the scheduler's hand-over
  // ==========================================================================

  always @(posedge clk_i) if (enable_i) begin
    longint unsigned gap;
    int unsigned     shortest;
    if (!rst_ni) begin
      handed_head.delete();
      last_launch = 0;
    end else if (handed_valid_i === 1'b1 && handed_ready_i === 1'b1 &&
                 handed_flit_i.head === 1'b1) begin
      handed_head.push_back(handed_flit_i);
      if (launches != 0 && slot_length != 0) begin
        gap      = cycle_i - last_launch;
        shortest = slot_length;
        if (slot_changing && slot_previous < shortest) shortest = slot_previous;
        if (gap < shortest) begin
          violation($sformatf("SCAN launches %0d cycles apart at a slot length of %0d", gap,
                              shortest));
        end
        if (slot_changing ? !whole_slots(gap, slot_previous, slot_length) :
            !whole_slots(gap, slot_length, 0)) begin
          off_grid++;
          if (off_grid_at.size() < 8) off_grid_at.push_back(cycle_i);
        end
        if (min_launch_gap == 0 || gap < min_launch_gap) min_launch_gap = gap;
        if (gap > max_launch_gap) max_launch_gap = gap;
        slot_changing = 1'b0;
      end
      launches++;
      last_launch = cycle_i;
    end
  end

  // ==========================================================================
  // Slot log and phases
  // ==========================================================================

  always @(posedge clk_i) begin
    head_t           head;
    int              cluster;
    longint unsigned phase;
    longint unsigned delay;
    longint unsigned latest;
    longint unsigned chosen;
    if (sched_reset_ni === 1'b1 && !sched_reset_q) begin
      grid_origin  = cycle_i;
      launch_total = 0;
      tail_total   = 0;
      take_total   = 0;
    end
    sched_reset_q = (sched_reset_ni === 1'b1);

    // Takes of DMA packets, dated at their choice in the cycle before
    if (sched_reset_ni === 1'b1 && take_valid_i === 1'b1) begin
      cluster = int'(take_cluster_i);
      chosen  = cycle_i - 1;
      if (phase_on && slot_length != 0) begin
        phase = phase_of(chosen);
        take_phases[phase]++;
        if (take_total == launch_total && tail_total == launch_total && !idle_take_waiting) begin
          idle_take_phases[phase]++;
          idle_take_waiting = 1'b1;
          idle_take_at      = chosen;
        end
      end
      take_total++;
      last_take[cluster] = chosen;
      if (cluster == take_run_cluster) begin
        take_run_length++;
      end else begin
        take_run_cluster = cluster;
        take_run_length  = 1;
      end
      take_run_at = chosen;
    end

    // Heads and tails handed to the controller NI
    if (sched_reset_ni === 1'b1 && handed_valid_i === 1'b1 && handed_ready_i === 1'b1) begin
      if (handed_flit_i.head === 1'b1) begin
        head = head_t'(handed_flit_i.payload);
        if (log_on) begin
          launch_cycle.push_back(cycle_i);
          launch_cluster.push_back(cluster_of_head(head));
          launch_flits.push_back(head.len);
          launch_data.push_back(head.mtype == MSG_SCAN_DATA);
          launch_link_payload.push_back(sum(payload));
        end
        if (phase_on && slot_length != 0) begin
          phase_launches++;
          if (phase_of(cycle_i) != 0) begin
            off_phase++;
            if (off_phase == 1) begin
              violation($sformatf("SCAN launch at phase %0d of the slot grid from reset",
                                  phase_of(cycle_i)));
            end
          end
          if (idle_take_waiting) begin
            delay  = cycle_i - idle_take_at;
            latest = idle_take_at + 4 + (slot_length - phase_of(idle_take_at + 4)) % slot_length;
            launch_delays[(delay < 3 * MaxSlotCycles) ? delay : 3 * MaxSlotCycles - 1]++;
            if (cycle_i > latest) begin
              late_launches++;
              if (late_launches == 1) begin
                violation($sformatf(
                          "SCAN packet taken at cycle %0d with the lane idle launched at %0d, its slot started at %0d",
                          idle_take_at, cycle_i, latest));
              end
            end
            idle_take_waiting = 1'b0;
          end
        end
        launch_total++;
      end
      if (handed_flit_i.tail === 1'b1) tail_total++;
    end
  end

  // ==========================================================================
  // Order of SCAN packets: hand-over, injection link, arrival
  // ==========================================================================

  always @(posedge clk_i) if (enable_i) begin
    flit_t flit;
    head_t head;
    int    vc;
    int    cluster;
    longint key;
    if (rst_ni && link_i.valid === 1'b1 && link_i.flit.ctrl.vnet == VNET_SCAN) begin
      flit = link_i.flit;
      vc   = {flit.ctrl.vnet, flit.ctrl.vc};
      if (flit.ctrl.ftype[0]) begin
        head = head_t'(flit.payload);

        // Heads leave the controller NI in hand-over order
        if (handed_head.size() == 0) begin
          violation($sformatf("SCAN head to %0d.%0d on the link with none handed over",
                              head.dst.x, head.dst.y));
        end else begin
          if (route_free(handed_head[0].payload) != route_free(flit.payload)) begin
            violation($sformatf("SCAN head %016h on the link, the oldest handed over is %016h",
                                flit.payload, handed_head[0].payload));
          end
          void'(handed_head.pop_front());
        end

        cluster = cluster_of_head(head);
        if (cluster >= 0 && cluster < int'(Clusters)) begin
          key = key_of(cluster, scan_sent[cluster]);
          scan_sent[cluster]++;
          sent_signature[key] = {route_free(flit.payload), PayloadWidth'(0)};
          sent_complete[key]  = flit.ctrl.ftype[1];
          sent_key[vc]        = flit.ctrl.ftype[1] ? -1 : key;
          if (flit.ctrl.ftype[1]) compare_order(cluster);
        end
      end else if (sent_key[vc] >= 0) begin
        key = sent_key[vc];
        sent_signature[key][PayloadWidth-1:0] = flit.payload;
        sent_complete[key] = 1'b1;
        sent_key[vc]       = -1;
        compare_order(int'(key >>> 40));
      end
    end

    // Arrivals at each cluster NI
    for (int c = 0; c < int'(Clusters); c++) begin
      if (rst_ni && arrival_i[c].valid === 1'b1 && arrival_i[c].flit.ctrl.vnet == VNET_SCAN) begin
        flit = arrival_i[c].flit;
        vc   = {flit.ctrl.vnet, flit.ctrl.vc};
        if (flit.ctrl.ftype[0]) begin
          if (scan_arrived[c] >= scan_sent[c]) begin
            violation($sformatf("SCAN head %016h arrived at cluster %0d, which was sent %0d",
                                flit.payload, c, scan_sent[c]));
          end
          key = key_of(c, scan_arrived[c]);
          scan_arrived[c]++;
          arrived_signature[key] = {route_free(flit.payload), PayloadWidth'(0)};
          arrived_complete[key]  = flit.ctrl.ftype[1];
          arrival_key[c][vc]     = flit.ctrl.ftype[1] ? -1 : key;
        end else if (arrival_key[c][vc] >= 0) begin
          key = arrival_key[c][vc];
          arrived_signature[key][PayloadWidth-1:0] = flit.payload;
          arrived_complete[key] = 1'b1;
          arrival_key[c][vc]    = -1;
        end
        compare_order(c);
      end
    end
  end

endmodule
