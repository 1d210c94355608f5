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
    input longint unsigned cycle_i,
    // Controller to router (0,0) west, and its credits from the router
    input link_flit_t      link_i,
    input link_credit_t    credit_i
);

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
  end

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

  always @(posedge clk_i) begin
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
    end
  end

endmodule
