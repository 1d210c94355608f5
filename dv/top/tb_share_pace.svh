// ============================================================================
// tb_share_pace.svh  Slot grid, open SCAN packets and slot registers
// ============================================================================

// ============================================================================
// Set-up of four clusters
// ============================================================================

localparam int unsigned PaceCount = 4;

// The first cluster is the one fenced or switched off, at the far corner
localparam int unsigned PaceClusters[PaceCount] = '{15, 0, 5, 10};
localparam int unsigned PaceWeights[PaceCount]  = '{2, 1, 1, 1};
localparam int unsigned PaceVictim              = 15;

// Fence rise after the next class's head, in cycles, tried in turn
localparam int unsigned PaceAttempts                = 6;
localparam int unsigned PaceOffsets[PaceAttempts]   = '{1, 2, 0, 3, 4, 5};

// First and second SCAN VC on the link
localparam int unsigned ScanVc0 = VNET_SCAN * VcsPerVnet;
localparam int unsigned ScanVc1 = VNET_SCAN * VcsPerVnet + 1;

share_job_t pace_jobs[PaceCount];

// Open-packet tests run at the shortest slot, because at the reset length
// the mesh keeps up with the grid and the controller NI rarely holds two
// SCAN packets. A swept length given with +SLOT is kept.
task automatic pace_begin(input bit open_packets = 1'b0);
  check(Clusters == MaxClusters, "the slot tests need the large build");
  claim(HOST_APB);
  slot_sweep();
  if (open_packets && !slot_swept) begin
    write_slot(SlotMin);
    u_link.grid_restart();
  end
  patterns_init();
  log_init();
  host_write(HOST_APB, REG_IRQ_ENABLE, 32'(1 << IRQ_FENCE), "IRQ_ENABLE");
  for (int k = 0; k < PaceCount; k++) set_weight(PaceClusters[k], PaceWeights[k]);
endtask

// One job a cluster, then every cluster streaming
task automatic pace_jobs_start(input int unsigned victim_patterns);
  longint unsigned start;
  int unsigned     ready;
  for (int k = 0; k < PaceCount; k++) begin
    pace_jobs[k] = make_job(PaceClusters[k], (k == 0) ? victim_patterns : 2);
    chains_for(pace_jobs[k]);
  end
  cluster_settle();
  for (int k = 0; k < PaceCount; k++) begin
    if (!ring_enabled[PaceClusters[k]]) ring_init(PaceClusters[k]);
    post_job(pace_jobs[k]);
  end
  start = cycle;
  do begin
    repeat (100) @(posedge clk);
    ready = 0;
    for (int k = 0; k < PaceCount; k++) begin
      if (u_link.data_packets[PaceClusters[k]] >= WarmPackets) ready++;
    end
  end while (ready < PaceCount && cycle - start < 100_000);
  check(ready == PaceCount, $sformatf("%0d of %0d clusters streaming", ready, PaceCount));
endtask

// Every job ends, the first with the given status
task automatic pace_finish(input status_e victim_status);
  bit ended;
  for (int k = 0; k < PaceCount; k++) begin
    wait_job_end(pace_jobs[k], 400_000, ended);
    if (ended) check_job_end(pace_jobs[k], (k == 0) ? victim_status : STATUS_OK, "slot test job");
  end
endtask

// Both SCAN VCs of the link held, one by the victim and one by another
// cluster, when its fence rose
function automatic bit held_beside_other(int unsigned cluster);
  int first;
  int second;
  first  = fence_held[cluster][0];
  second = fence_held[cluster][1];
  return (first == int'(cluster) && second >= 0 && second != int'(cluster)) ||
         (second == int'(cluster) && first >= 0 && first != int'(cluster));
endfunction

// The others go on after the fence, and nothing goes to the fenced cluster
task automatic pace_others_go_on(input int unsigned fenced, input longint unsigned fenced_at);
  link_counts_t    at_fence;
  longint unsigned last_head;
  @(negedge clk);
  at_fence  = u_link.flits;
  last_head = u_link.last_head[fenced];
  repeat (5_000) @(posedge clk);
  for (int k = 1; k < PaceCount; k++) begin
    check(u_link.flits[PaceClusters[k]] > at_fence[PaceClusters[k]],
          $sformatf("cluster %0d had no flit in 5,000 cycles after the fence", PaceClusters[k]));
  end
  check(last_head <= fenced_at && u_link.last_head[fenced] == last_head,
        $sformatf("a head went to cluster %0d at cycle %0d, which was FENCED at %0d", fenced,
                  u_link.last_head[fenced], fenced_at));
endtask

// ============================================================================
// Host fence while the cluster's packet and another's hold the SCAN VCs
// ============================================================================

task automatic test_pace_fence_open();
  longint unsigned latency;
  longint unsigned start;
  longint unsigned target;
  int unsigned     rises;
  int unsigned     attempt;
  int unsigned     count;
  bit              seen;
  bit              met;
  bit              ended;

  pace_begin(1'b1);

  // Cycles from the start of a CL_CTRL write to the fence, on the idle cluster
  rises = irq_rises;
  start = cycle;
  host_write(HOST_APB, cl_reg(REG_CL_CTRL, PaceVictim), 32'h2, "host fence of the idle cluster");
  wait_fence_irq(rises, 20_000, seen);
  check(seen, "idle cluster not fenced");
  latency = fence_rise[PaceVictim] - start;
  note($sformatf("fence rises %0d cycles after the start of its write", latency));
  clear_fence_irq();
  release_fence(PaceVictim, "idle fence");
  pace_jobs_start(SharePatterns);

  // The last head of the victim's turn, then the fence timed to rise just
  // after the next class's head, which follows one slot later
  met = 1'b0;
  for (attempt = 0; attempt < PaceAttempts && !met; attempt++) begin
    start = cycle;
    do @(negedge clk);
    while (!(u_link.run_cluster == int'(PaceVictim) && u_link.run_length == PaceWeights[0] &&
             u_link.run_at + 1 >= cycle) && cycle - start < 50_000);
    target = u_link.run_at + slot_length + PaceOffsets[attempt];
    while (cycle + latency < target) @(posedge clk);
    rises = irq_rises;
    start = cycle;
    host_write(HOST_APB, cl_reg(REG_CL_CTRL, PaceVictim), 32'h2, "host fence");
    measure_fence(PaceVictim, rises, start, "host fence with open packets");
    met = held_beside_other(PaceVictim);
    note($sformatf("attempt %0d: fence at cycle %0d, SCAN VCs held by clusters %0d and %0d",
                   attempt, fence_rise[PaceVictim], fence_held[PaceVictim][0],
                   fence_held[PaceVictim][1]));
    check_fenced(PaceVictim, CauseHost, '0, "fence with open packets");
    check_credits_home(PaceVictim, 1'b1, "fence with open packets");
    wait_job_end(pace_jobs[0], 20_000, ended);
    if (ended) check_job_end(pace_jobs[0], STATUS_FENCED, "fence with open packets");
    clear_fence_irq();
    if (met) break;

    // Not the case sought: released, and a new job on the cluster
    release_fence(PaceVictim, "retry");
    count        = u_link.data_packets[PaceVictim];
    pace_jobs[0] = make_job(PaceVictim, SharePatterns);
    start_job(pace_jobs[0]);
    wait_data_packets(PaceVictim, count + WarmPackets);
  end
  $display("MEASURE fence with open packets: case reached in attempt %0d of %0d, fence rise %0d cycles after its write",
           met ? attempt + 1 : 0, PaceAttempts, latency);
  check(met, $sformatf("no fence of cluster %0d rose while its packet and another's held the SCAN VCs, %0d attempts",
                       PaceVictim, PaceAttempts));

  pace_others_go_on(PaceVictim, irq_rise);
  for (int k = 1; k < PaceCount; k++) begin
    wait_job_end(pace_jobs[k], 400_000, ended);
    if (ended) check_job_end(pace_jobs[k], STATUS_OK, "beside the fenced cluster");
  end
  report_slips("fence with open packets", 1'b0);
  release_fence(PaceVictim, "after the open packets");
  run_job_ok(PaceVictim, 2, "after the open packets");
  release_lock(HOST_APB);
endtask

// ============================================================================
// Power fall while two packets of the cluster hold both SCAN VCs
// ============================================================================

task automatic test_pace_power_open();
  longint unsigned start;
  longint unsigned off_at;
  int unsigned     rises;
  bit              reached;
  bit              ended;

  pace_begin(1'b1);
  pace_jobs_start(SharePatterns);

  // Both SCAN VCs held by the victim, with body flits of one still to send
  start = cycle;
  do @(negedge clk);
  while (!(u_link.held_cluster[ScanVc0] == int'(PaceVictim) &&
           u_link.held_cluster[ScanVc1] == int'(PaceVictim) &&
           (u_link.open_cluster[ScanVc0] == int'(PaceVictim) ||
            u_link.open_cluster[ScanVc1] == int'(PaceVictim))) && cycle - start < 100_000);
  reached = (u_link.held_cluster[ScanVc0] == int'(PaceVictim) &&
             u_link.held_cluster[ScanVc1] == int'(PaceVictim));
  check(reached, $sformatf("cluster %0d never held both SCAN VCs in 100,000 cycles", PaceVictim));
  rises = irq_rises;
  power_off(PaceVictim);
  off_at = cycle;
  note($sformatf("power off at cycle %0d with both SCAN VCs held by cluster %0d, open packets %0d and %0d",
                 off_at, PaceVictim, u_link.open_cluster[ScanVc0], u_link.open_cluster[ScanVc1]));
  measure_fence(PaceVictim, rises, off_at, "power off with two open packets");
  check_fenced(PaceVictim, CausePower, '0, "power off with two open packets");
  check_credits_home(PaceVictim, 1'b0, "power off with two open packets");
  pace_others_go_on(PaceVictim, irq_rise);
  wait_job_end(pace_jobs[0], 20_000, ended);
  if (ended) check_job_end(pace_jobs[0], STATUS_FENCED, "power off with two open packets");
  for (int k = 1; k < PaceCount; k++) begin
    wait_job_end(pace_jobs[k], 400_000, ended);
    if (ended) check_job_end(pace_jobs[k], STATUS_OK, "beside the powered-off cluster");
  end
  clear_fence_irq();
  report_slips("power off with two open packets", 1'b0);

  // Power back, released, and a job through the same routers
  power_up(PaceVictim);
  release_fence(PaceVictim, "after power returned");
  run_job_ok(PaceVictim, 2, "after power returned");
  release_lock(HOST_APB);
endtask

// ============================================================================
// Two open packets of one cluster, delivered in order
// ============================================================================

task automatic test_pace_same_cluster();
  longint unsigned pairs;
  longint unsigned compared;

  // The order itself is checked by the link monitor on every packet
  pace_begin(1'b1);
  pairs = u_link.pairs_same;
  pace_jobs_start(2);
  pace_finish(STATUS_OK);
  compared = 0;
  for (int k = 0; k < PaceCount; k++) compared += u_link.scan_compared[PaceClusters[k]];
  $display("MEASURE heads sent while the other SCAN VC was held: %0d by the same cluster, %0d by another, %0d SCAN packets compared in order",
           u_link.pairs_same - pairs, u_link.pairs_other, compared);
  check(u_link.pairs_same > pairs, "no two packets of one cluster held both SCAN VCs");
  report_slips("two open packets of one cluster", 1'b0);
  release_lock(HOST_APB);
endtask

// ============================================================================
// Slot length rewritten while packets launch
// ============================================================================

task automatic test_pace_slot_rewrite();
  localparam longint unsigned Segment = 3_000;
  int unsigned     first_length;
  int unsigned     slips;
  int unsigned     length;
  longint unsigned launches;

  pace_begin();
  first_length = slot_length;
  pace_jobs_start(2);

  u_link.grid_restart();
  repeat (Segment) @(posedge clk);
  report_slips("before the rewrites", 1'b0);

  // The longest slot leaves 12 cycles of wait to every packet, so none slips
  write_slot(SlotMax);
  repeat (Segment) @(posedge clk);
  report_slips("after a rewrite to the longest slot", 1'b1);

  // Full rate: slips are allowed and each is counted
  write_slot(SlotMin);
  repeat (Segment) @(posedge clk);
  report_slips("after a rewrite to the shortest slot", 1'b0);

  // The next accepted write clears the count
  launches = u_link.launches;
  write_slot(12);
  read_slot_status(slips, length);
  $display("MEASURE slips = %0d right after a rewrite, %0d launches since it", slips,
           u_link.launches - launches);
  check(slips <= u_link.launches - launches,
        $sformatf("%0d slips counted right after a rewrite, with %0d launches since", slips,
                  u_link.launches - launches));
  repeat (Segment) @(posedge clk);
  report_slips("after a rewrite to 12", 1'b0);

  // Back to the first length, and every job ends with all its results
  write_slot(first_length);
  pace_finish(STATUS_OK);
  report_slips("after the return to the first length", 1'b0);
  release_lock(HOST_APB);
endtask

// ============================================================================
// SLOT_CTRL, SLOT_STATUS and SLOT_IDLE from both hosts
// ============================================================================

task automatic slot_expect(input host_e host, input logic [31:0] ctrl, input logic [31:0] status,
                           input logic [31:0] status_mask, input string what);
  logic [31:0] value;
  host_read(host, SlotCtrlAddr, value, "SLOT_CTRL");
  check(value == ctrl, $sformatf("%s: %s reads SLOT_CTRL %08h, expected %08h", what,
                                 host_name(host), value, ctrl));
  host_read(host, SlotStatusAddr, value, "SLOT_STATUS");
  check((value & status_mask) == (status & status_mask),
        $sformatf("%s: %s reads SLOT_STATUS %08h, expected %08h under %08h", what,
                  host_name(host), value, status, status_mask));
  host_read(host, SlotIdleAddr, value, "SLOT_IDLE");
  check(value == '0, $sformatf("%s: %s reads SLOT_IDLE %08h with no job", what, host_name(host),
                               value));
endtask

task automatic test_pace_slot_regs();
  localparam logic [31:0] StatusMask = 32'hFFFF_FFFF;

  // Reset values, read by both hosts without the lock
  slot_expect(HOST_APB, SlotReset, SlotReset << 16, StatusMask, "reset");
  slot_expect(HOST_JTAG, SlotReset, SlotReset << 16, StatusMask, "reset");

  // The APB host writes, both read back
  claim(HOST_APB);
  host_write(HOST_APB, SlotCtrlAddr, 32'd12, "SLOT_CTRL 12");
  repeat (2 * SlotMax) @(posedge clk);
  slot_expect(HOST_APB, 32'd12, 32'd12 << 16, StatusMask, "APB write of 12");
  slot_expect(HOST_JTAG, 32'd12, 32'd12 << 16, StatusMask, "APB write of 12");

  // Lengths below 9 refused with an error, nothing changed
  host_write_error(HOST_APB, SlotCtrlAddr, 32'd8, "SLOT_CTRL 8");
  host_write_error(HOST_APB, SlotCtrlAddr, 32'd0, "SLOT_CTRL 0");
  host_write_error(HOST_APB, SlotCtrlAddr, 32'hFFFF_FFF0, "SLOT_CTRL [3:0] 0, upper bits set");
  slot_expect(HOST_APB, 32'd12, 32'd12 << 16, StatusMask, "refused writes");

  // Upper bits ignored on a write and read zero, both ends of the range taken
  host_write(HOST_APB, SlotCtrlAddr, 32'hFFFF_FFFD, "SLOT_CTRL 13, upper bits set");
  slot_expect(HOST_APB, 32'd13, 32'd0, 32'hFFF0_0000, "upper bits");
  host_write(HOST_APB, SlotCtrlAddr, SlotMin, "SLOT_CTRL 9");
  slot_expect(HOST_APB, SlotMin, 32'd0, 32'hFFF0_0000, "shortest slot");
  host_write(HOST_APB, SlotCtrlAddr, SlotMax, "SLOT_CTRL 15");
  repeat (2 * SlotMax) @(posedge clk);
  slot_expect(HOST_APB, SlotMax, SlotMax << 16, StatusMask, "longest slot");

  // A write without the lock is refused, and the status registers ignore writes
  host_write_refused(HOST_JTAG, SlotCtrlAddr, 32'd10, "SLOT_CTRL without the lock");
  host_write(HOST_APB, SlotStatusAddr, 32'hFFFF_FFFF, "SLOT_STATUS");
  host_write(HOST_APB, SlotIdleAddr, 32'hFFFF_FFFF, "SLOT_IDLE");
  slot_expect(HOST_JTAG, SlotMax, SlotMax << 16, StatusMask, "JTAG write without the lock");

  // The JTAG host takes the lock and writes, the APB host is refused
  release_lock(HOST_APB);
  claim(HOST_JTAG);
  host_write(HOST_JTAG, SlotCtrlAddr, 32'd10, "SLOT_CTRL 10");
  host_write_error(HOST_JTAG, SlotCtrlAddr, 32'd7, "SLOT_CTRL 7");
  host_write_refused(HOST_APB, SlotCtrlAddr, 32'd14, "SLOT_CTRL without the lock");
  repeat (2 * SlotMax) @(posedge clk);
  slot_expect(HOST_APB, 32'd10, 32'd10 << 16, StatusMask, "JTAG write of 10");
  slot_expect(HOST_JTAG, 32'd10, 32'd10 << 16, StatusMask, "JTAG write of 10");
  host_write(HOST_JTAG, SlotCtrlAddr, SlotReset, "SLOT_CTRL back to reset");
  u_link.slot_change(SlotReset);
  release_lock(HOST_JTAG);
endtask

// ============================================================================
// One cluster alone, its packets ready at every phase of the slot
// ============================================================================

// The credit loop of a lone cluster, not the grid, sets when its packets are
// chosen, so they are taken at every phase of a slot. A DMA that keeps its
// timing and an NI that is never full leave no launch to slip.
task automatic test_pace_lone_cluster();
  share_job_t job;
  bit         ended;

  check(Clusters == MaxClusters, "the slot tests need the large build");
  claim(HOST_APB);
  slot_sweep();
  patterns_init();
  log_init();
  job = make_job(PaceVictim, 2);
  start_job(job);
  wait_job_end(job, 400_000, ended);
  if (ended) check_job_end(job, STATUS_OK, "lone cluster");
  report_slips("lone cluster", !slot_swept);
  release_lock(HOST_APB);
endtask
