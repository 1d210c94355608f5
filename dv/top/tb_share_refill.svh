// ============================================================================
// tb_share_refill.svh  Shares under refill and answer room limits
// ============================================================================

// ============================================================================
// Measured set-up
// ============================================================================

// Clusters 0 to 3 in the small build and 0 to 7 in the large one, each with
// one long job, and the last weight-4 cluster stops
localparam int unsigned RefillMax                = 8;
localparam int unsigned RefillAll                = 16;
localparam int unsigned RefillWeights[RefillMax] = '{1, 2, 3, 4, 1, 2, 3, 4};
localparam int unsigned RefillCosts[4]           = '{1, 34, 67, 100};
localparam int unsigned MemoryLatency            = 100;

// Long chains behind a slow memory
localparam int unsigned     RefillSlot      = 11;
localparam int unsigned     RefillChain     = 16;
localparam int unsigned     RefillPerWeight = 200;
localparam longint unsigned RefillWarm      = 4_000;
localparam longint unsigned RefillWindow    = 14_000;
localparam longint unsigned RefillSettle    = 1_500;

// Chains of 1 or 2 cells, whose packets reserve 8 or 4 answer entries
localparam int unsigned     RoomSlot   = 13;
localparam int unsigned     RoomCells  = 1_600;
localparam longint unsigned RoomWarm   = 3_000;
localparam longint unsigned RoomWindow = 12_000;

// The window grows by rounds until the lightest cluster has this many
// packets in it, so one packet is at most 2% of its share. The link is
// bound by the answer allowance, and in the large build a weight-1 cluster
// can send fewer than 20 packets in 12,000 cycles.
localparam int unsigned     RoomPackets   = 50;
localparam longint unsigned RoomWindowMax = 200_000;

// All 16 clusters at weight 1 have no share target, so only their progress
// is checked, span by span
localparam int unsigned     RoomSpans    = 4;
localparam longint unsigned RoomSpanSize = 3_000;

int unsigned refill_count;
int unsigned refill_weight_sum;
int unsigned refill_weights[RefillAll];
share_job_t  refill_jobs[RefillAll];

// ============================================================================
// Jobs and windows
// ============================================================================

// A window is the first whole number of rounds at or above the figure, so a
// steady slot sequence gives every cluster the same count at any phase
function automatic longint unsigned whole_rounds(longint unsigned cycles, int unsigned slot);
  longint unsigned round;
  round = longint'(refill_weight_sum) * slot;
  return ((cycles + round - 1) / round) * round;
endfunction

// One pattern block of the chain length, long enough for the heaviest job
task automatic refill_patterns(input int unsigned length, input int unsigned patterns);
  pattern_run = new(length, patterns, '0, path.cluster_endpoint(0), path.controller_endpoint());
  pattern_run.fill_random(85);
  pattern_run.compute_results();
  check(pattern_run.fail_patterns == 0,
        $sformatf("scan reference: %0d failing patterns in the block", pattern_run.fail_patterns));
  mem_claim();
  mem_run(MEM_PATTERNS);
  note($sformatf("pattern block of %0d slices of chains of %0d cells at %08h",
                 pattern_run.total_slices(), length, PatternBase));
endtask

// Slot length, memory latency, weights and one job of N = per_weight * w
// patterns on each measured cluster, all admitted. A staggered start posts
// each job once the cluster before it has sent its first SCAN_DATA packet,
// so the staging buffer fills while the clusters join one by one.
task automatic refill_start(input int unsigned length, input int unsigned per_weight,
                            input int unsigned slot, input bit staggered);
  logic [31:0]     value;
  int unsigned     cost_sum;
  int unsigned     count;
  longint unsigned start;

  // +CLUSTERS=<count> measures fewer clusters of the large build, or more
  // than 8, which are then all admitted at weight 1
  refill_count = (Clusters >= RefillMax) ? RefillMax : Clusters;
  for (int c = 0; c < RefillMax; c++) refill_weights[c] = RefillWeights[c];
  count = 0;
  void'($value$plusargs("CLUSTERS=%d", count));
  if (count != 0 && count < refill_count) begin
    refill_count = count;
  end else if (count > RefillMax) begin
    check(count <= Clusters, $sformatf("+CLUSTERS=%0d, the build has %0d clusters", count, Clusters));
    if (count <= Clusters) begin
      refill_count = count;
      for (int c = 0; c < RefillAll; c++) refill_weights[c] = 1;
    end
  end
  refill_weight_sum = 0;
  cost_sum          = 0;
  for (int c = 0; c < refill_count; c++) begin
    refill_weight_sum += refill_weights[c];
    cost_sum += RefillCosts[refill_weights[c]-1];
  end

  claim(HOST_APB);
  write_slot(slot);
  u_link.grid_restart();
  mem_latency(MemoryLatency);
  refill_patterns(length, per_weight * 4);
  log_init();
  host_write(HOST_APB, REG_IRQ_ENABLE, 32'(1 << IRQ_FENCE), "IRQ_ENABLE");
  for (int c = 0; c < refill_count; c++) set_weight(c, refill_weights[c]);

  for (int c = 0; c < refill_count; c++) begin
    refill_jobs[c]          = make_job(c, per_weight * refill_weights[c]);
    refill_jobs[c].length   = length;
    refill_jobs[c].cost     = RefillCosts[refill_weights[c]-1];
    chains_for(refill_jobs[c]);
  end
  cluster_settle();
  for (int c = 0; c < refill_count; c++) ring_init(c);
  for (int c = 0; c < refill_count; c++) begin
    start = cycle;
    if (staggered && c > 0) begin
      while (u_link.data_packets[c-1] == 0 && cycle - start < 20_000) @(posedge clk);
      check(u_link.data_packets[c-1] != 0, $sformatf("cluster %0d sent no SCAN_DATA packet", c - 1));
    end
    post_job(refill_jobs[c]);
    if (staggered) note($sformatf("cluster %0d job posted at cycle %0d", c, cycle));
  end
  note($sformatf("%0d jobs of chains of %0d cells posted at cycle %0d, S = %0d, reads after %0d cycles",
                 refill_count, length, cycle, slot, MemoryLatency));

  repeat (200) @(posedge clk);
  host_read(HOST_APB, REG_JOB_STATUS, value, "JOB_STATUS");
  check(value[12:0] == 13'(cost_sum) && value[20:16] == 5'(refill_count) && value[28:24] == 0,
        $sformatf("JOB_STATUS %08h, expected %0d jobs admitted of cost %0d", value, refill_count,
                  cost_sum));
endtask

// Shares of the SCAN flits to the measured clusters, beside each payload rate
task automatic refill_shares(input string what, input link_sample_t first,
                             input link_sample_t last, input bit judged = 1'b1);
  longint unsigned counts[RefillAll];
  longint unsigned total;
  longint unsigned cycles;
  real             share;
  real             target;
  real             error;
  cycles = last.at - first.at;
  total  = 0;
  for (int c = 0; c < refill_count; c++) begin
    counts[c] = last.flits[c] - first.flits[c];
    total += counts[c];
  end
  note($sformatf("%s: %0d SCAN flits to the measured clusters in %0d cycles", what, total, cycles));
  for (int c = 0; c < refill_count; c++) begin
    share  = ratio(counts[c], total);
    target = real'(refill_weights[c]) / real'(refill_weight_sum);
    error  = relative(share, target);
    if (!judged) begin
      $display("MEASURE share cluster %0d = %.4f, weight %0d of %0d, not judged, payload rate %.4f flits per cycle, %0d SCAN_DATA packets, %s",
               c, share, refill_weights[c], refill_weight_sum,
               ratio(last.payload[c] - first.payload[c], cycles),
               last.packets[c] - first.packets[c], what);
      continue;
    end
    $display("MEASURE share cluster %0d = %.4f target %.4f error %.1f%% (limit %.0f%%) weight %0d, payload rate %.4f flits per cycle, %0d SCAN_DATA packets, %s",
             c, share, target, 100.0 * error, 100.0 * ShareLimit, refill_weights[c],
             ratio(last.payload[c] - first.payload[c], cycles),
             last.packets[c] - first.packets[c], what);
    check(error <= ShareLimit, $sformatf("%s: cluster %0d share %.4f, target %.4f, error %.1f%%",
                                         what, c, share, target, 100.0 * error));
  end
endtask

// No set-up and no job end inside a window, so every cluster stayed backlogged
task automatic refill_backlogged(input string what, input link_sample_t first,
                                 input link_sample_t last, input int skip = -1);
  job_end_t image;
  check(last.setups == first.setups, $sformatf("%s: %0d SCAN_SETUP packets in the window", what,
                                               last.setups - first.setups));
  for (int c = 0; c < refill_count; c++) begin
    if (c == skip) continue;
    read_job_end(refill_jobs[c], image);
    check(!image.done, $sformatf("%s: cluster %0d job ended inside the window", what, c));
  end
endtask

// The host fences every cluster still active, and every job ends FENCED.
// A job that ended before, because its share was too large, must have ended
// OK, and the job of a cluster that stopped ends FENCED.
task automatic refill_finish(input int stopped = -1);
  cl_ctrl_read_t   ctrl;
  longint unsigned start;
  bit              ended;
  job_end_t        image;
  bit              early[RefillAll];
  for (int c = 0; c < refill_count; c++) begin
    read_job_end(refill_jobs[c], image);
    early[c] = image.done && c != stopped;
    read_cl_ctrl(c, ctrl);
    if (ctrl.state != FENCE_ACTIVE) continue;
    host_write(HOST_APB, cl_reg(REG_CL_CTRL, c), 32'h2, $sformatf("CL_CTRL[%0d] fence", c));
  end
  for (int c = 0; c < refill_count; c++) begin
    start = cycle;
    do read_cl_ctrl(c, ctrl);
    while (ctrl.state != FENCE_FENCED && cycle - start < 20_000);
    check(ctrl.state == FENCE_FENCED, $sformatf("cluster %0d not FENCED after the closing fence, CL_CTRL %08h",
                                                c, ctrl));
  end
  for (int c = 0; c < refill_count; c++) begin
    wait_job_end(refill_jobs[c], 20_000, ended);
    if (ended) check_job_end(refill_jobs[c], early[c] ? STATUS_OK : STATUS_FENCED, "refill job");
  end
  clear_fence_irq();
  release_lock(HOST_APB);
endtask

// ============================================================================
// Refill behind a 100-cycle memory, and a fence
// ============================================================================

task automatic test_share_refill();
  int unsigned     stopped;
  int unsigned     rises;
  longint unsigned window;
  longint unsigned stop_at;
  longint unsigned fence_time;
  longint unsigned posted_at;
  link_sample_t    first;
  link_sample_t    middle;
  link_sample_t    after;
  link_sample_t    last;
  real             before_rate;
  real             after_rate;
  real             change;
  real             worst;
  bit              seen;

  refill_start(RefillChain, RefillPerWeight, RefillSlot, 1'b1);
  posted_at = cycle - 200;
  stopped   = refill_count - 1;
  window    = whole_rounds(RefillWindow, RefillSlot);
  while (cycle - posted_at < RefillWarm) @(posedge clk);

  sample_link(first);
  repeat (window) @(posedge clk);
  sample_link(middle);
  refill_shares("before the stop", first, middle);
  report_link("before the stop", first, middle);
  refill_backlogged("before the stop", first, middle);

  // The hold's cycle is read once the harness has applied it
  rises   = irq_rises;
  stop_at = u_harness.hold_cycle[stopped];
  cluster_op(stopped, CL_OP_SCAN_HOLD, 1);
  do @(negedge clk);
  while (u_harness.hold_cycle[stopped] == stop_at);
  stop_at = u_harness.hold_cycle[stopped];
  note($sformatf("cluster %0d stops accepting at cycle %0d", stopped, stop_at));
  wait_fence_irq(rises, 20_000, seen);
  check(seen, $sformatf("cluster %0d not fenced 20,000 cycles after it stopped", stopped));
  fence_time = irq_rise - stop_at;
  $display("MEASURE fence time cluster %0d = %0d cycles target %0d (stop to interrupt bit 1), drain started after %0d",
           stopped, fence_time, FenceLimit, fence_rise[stopped] - stop_at);
  check(fence_time <= FenceLimit, $sformatf("cluster %0d fenced %0d cycles after it stopped",
                                            stopped, fence_time));

  // The same window from 1,500 cycles after the fence
  while (cycle - irq_rise < RefillSettle) @(posedge clk);
  sample_link(after);
  repeat (window) @(posedge clk);
  sample_link(last);
  report_link("after the fence", after, last);
  refill_backlogged("after the fence", after, last, stopped);
  worst = 0.0;
  for (int c = 0; c < refill_count; c++) begin
    if (c == stopped) continue;
    before_rate = ratio(middle.flits[c] - first.flits[c], middle.at - first.at);
    after_rate  = ratio(last.flits[c] - after.flits[c], last.at - after.at);
    change      = relative(after_rate, before_rate);
    $display("MEASURE rate cluster %0d = %.5f before, %.5f after, change %.2f%% (limit %.0f%%), payload rate %.4f after",
             c, before_rate, after_rate, 100.0 * change, 100.0 * RateLimit,
             ratio(last.payload[c] - after.payload[c], last.at - after.at));
    if (change > worst) worst = change;
    check(change < RateLimit, $sformatf("cluster %0d rate %.5f before and %.5f after the fence", c,
                                        before_rate, after_rate));
  end
  $display("MEASURE worst rate change = %.2f%% at S = %0d (limit %.0f%%)", 100.0 * worst,
           slot_length, 100.0 * RateLimit);
  check(last.flits[stopped] == after.flits[stopped],
        $sformatf("%0d flits sent to fenced cluster %0d", last.flits[stopped] - after.flits[stopped],
                  stopped));
  report_slips("refill", 1'b0);

  check_fenced(stopped, CauseProgress, 4'(1 << UNIT_SCAN), "stopped cluster");
  check_credits_home(stopped, 1'b1, "stopped cluster");
  refill_finish(stopped);
endtask

// ============================================================================
// Answer room with chains of 1 or 2 cells
// ============================================================================

// Whether a measured cluster can run short of its own answer room. Its held
// turns then keep its share of slots but not of flits (Interface
// Specification, section 10.3), so the slots are judged instead.
function automatic bit room_binds(input int unsigned cells);
  for (int c = 0; c < refill_count; c++) begin
    if (room_can_bind(cells, refill_weights[c], slot_length)) return 1'b1;
  end
  return 1'b0;
endfunction

// Slots of each measured cluster in the last exact comparison against its
// weight's share, within one turn
task automatic room_slot_shares(input string what);
  int unsigned total;
  real         share;
  real         target;
  total = 0;
  for (int c = 0; c < refill_count; c++) total += owned_slots[c];
  for (int c = 0; c < refill_count; c++) begin
    share  = ratio(owned_slots[c], total);
    target = real'(refill_weights[c]) / real'(refill_weight_sum);
    $display("MEASURE slot share cluster %0d = %.4f target %.4f, %0d of %0d slots, %0d held, weight %0d%s, %s",
             c, share, target, owned_slots[c], total, owned_held[c], refill_weights[c],
             room_bound[c] ? ", own answer room may bind" : "", what);
    check(total != 0 && real'(owned_slots[c] + refill_weights[c]) >= target * real'(total) &&
          real'(owned_slots[c]) <= target * real'(total) + real'(refill_weights[c]),
          $sformatf("%s: cluster %0d had %0d of %0d slots at weight %0d", what, c, owned_slots[c],
                    total, refill_weights[c]));
  end
endtask

function automatic longint unsigned fewest_packets(link_sample_t first);
  longint unsigned fewest;
  fewest = '1;
  for (int c = 0; c < refill_count; c++) begin
    if (u_link.data_packets[c] - first.packets[c] < fewest) begin
      fewest = u_link.data_packets[c] - first.packets[c];
    end
  end
  return fewest;
endfunction

// Every cluster must launch a SCAN_DATA packet in each span, and no job may
// end or start a set-up meanwhile
task automatic room_progress(input int unsigned cells);
  longint unsigned span;
  link_sample_t    first;
  link_sample_t    start;
  link_sample_t    last;

  span = whole_rounds(RoomSpanSize, RoomSlot);
  allowance_window_open();
  sample_link(first);
  last = first;
  for (int k = 0; k < RoomSpans; k++) begin
    start = last;
    repeat (span) @(posedge clk);
    sample_link(last);
    note($sformatf("span %0d of %0d cycles: fewest %0d SCAN_DATA packets of a cluster", k, span,
                   fewest_packets(start)));
    for (int c = 0; c < refill_count; c++) begin
      check(last.packets[c] > start.packets[c],
            $sformatf("span %0d: cluster %0d launched no SCAN_DATA packet in %0d cycles", k, c, span));
    end
  end
  allowance_window_close();
  $display("MEASURE answer room progress = %0d spans of %0d cycles, %0d clusters at weight 1, at least %0d SCAN_DATA packets of each cluster",
           RoomSpans, span, refill_count, fewest_packets(first));
  refill_shares($sformatf("%0d clusters on chains of %0d cells", refill_count, cells), first, last,
                1'b0);
  check_allowance(cells, first, last);
  room_exact("answer room", cells, first.at, last.at);
  report_link("answer room", first, last);
  refill_backlogged("answer room", first, last);
  report_slips("answer room", 1'b0);
  refill_finish();
endtask

task automatic test_share_room();
  int unsigned     cells;
  longint unsigned window;
  longint unsigned posted_at;
  link_sample_t    first;
  link_sample_t    last;

  if (!$value$plusargs("CHAIN=%d", cells) || cells == 0) cells = 1;
  // +STAGGER posts the jobs one by one, as the refill tests do
  refill_start(cells, RoomCells / cells, RoomSlot, $test$plusargs("STAGGER"));
  posted_at = cycle - 200;
  window    = whole_rounds(RoomWindow, RoomSlot);
  while (cycle - posted_at < RoomWarm) @(posedge clk);
  if (refill_count > RefillMax) begin
    room_progress(cells);
    return;
  end

  u_link.log_start();
  allowance_window_open();
  sample_link(first);
  repeat (window) @(posedge clk);
  while (fewest_packets(first) < RoomPackets && cycle - first.at < RoomWindowMax) begin
    repeat (whole_rounds(1, RoomSlot)) @(posedge clk);
  end
  sample_link(last);
  allowance_window_close();
  $display("MEASURE answer room window = %0d cycles, at least %0d SCAN_DATA packets of each cluster",
           last.at - first.at, fewest_packets(first));
  refill_shares($sformatf("chains of %0d cells", cells), first, last, !room_binds(cells));
  check_allowance(cells, first, last);
  room_exact("answer room", cells, first.at, last.at);
  room_slot_shares("answer room");
  for (int c = 0; c < refill_count; c++) begin
    check(last.packets[c] > first.packets[c],
          $sformatf("cluster %0d launched no SCAN_DATA packet in the window", c));
  end
  report_link("answer room", first, last);
  refill_backlogged("answer room", first, last);
  report_slips("answer room", 1'b0);
  refill_finish();
endtask

// ============================================================================
// Answer room and a fence
// ============================================================================

// Jobs of N = n * w patterns outlast both spans in either build. The stop
// comes at a fixed distance from the posts, and the windows before it end
// at the stop, as many as fit after the warm-up. As many windows follow
// from the settle time after the stop.
localparam int unsigned     RoomFenceSmall      = 3_000;
localparam int unsigned     RoomFenceLarge      = 960;
localparam longint unsigned RoomFenceStop       = 24_000;
localparam longint unsigned RoomFenceWindow     = 8_000;
localparam longint unsigned RoomFenceSettle     = 2_500;

// Payload rate of a cluster from the SCAN_DATA packets launched in a span.
// A span is a whole number of allowance periods of 32 rounds, in which a
// cluster of weight w on chains of 1 cell sends exactly 13w packets while
// its allowance alone holds it (Interface Specification, section 10.3), so
// the count needs no correction at the edges. A cluster held also for its
// own answer room keeps its slots, and a fence elsewhere changes neither its
// answers nor its credits, so its rate must not move either.
function automatic real launch_rate(int unsigned cluster, longint unsigned from,
                                    longint unsigned to, output int unsigned packets);
  longint unsigned payload;
  payload = 0;
  packets = 0;
  foreach (u_link.launch_cycle[i]) begin
    if (u_link.launch_cycle[i] < from || u_link.launch_cycle[i] >= to) continue;
    if (u_link.launch_cluster[i] != int'(cluster) || !u_link.launch_data[i]) continue;
    payload += u_link.launch_flits[i] - 1;
    packets++;
  end
  return ratio(payload, to - from);
endfunction

// Whole allowance periods of at least the given cycles
function automatic longint unsigned whole_periods(longint unsigned cycles);
  longint unsigned period;
  period = 32 * longint'(refill_weight_sum) * RoomSlot;
  return ((cycles + period - 1) / period) * period;
endfunction

// Consecutive windows from a given cycle, each with the payload rates of the
// measured clusters and the held slots that SLOT_IDLE counted in it. The
// register is read just after each sample, so a window's count can be off
// by the held slots of one read at either end.
task automatic room_windows(input string what, input longint unsigned start,
                            input int unsigned count, input longint unsigned window,
                            output link_sample_t first, output link_sample_t last);
  link_sample_t samples[$];
  link_sample_t sample;
  logic [31:0]  idle[$];
  logic [31:0]  value;
  int unsigned  packets;
  string        text;

  for (int k = 0; k <= count; k++) begin
    while (cycle < start + k * window) @(posedge clk);
    sample_link(sample);
    host_read(HOST_APB, SlotIdleAddr, value, "SLOT_IDLE");
    samples.push_back(sample);
    idle.push_back(value);
  end

  for (int k = 0; k < count; k++) begin
    text = "";
    for (int c = 0; c < refill_count; c++) begin
      text = {text, $sformatf(" %.4f", launch_rate(c, samples[k].at, samples[k+1].at, packets))};
    end
    $display("MEASURE window %0d %s, cycles %0d to %0d: payload rates of clusters 0 to %0d%s, held slots = %0d (SLOT_IDLE)",
             k, what, samples[k].at, samples[k+1].at, refill_count - 1, text,
             idle[k+1][15:0] - idle[k][15:0]);
  end
  first = samples[0];
  last  = samples[count];
endtask

task automatic test_share_room_fence();
  int unsigned     cells;
  int unsigned     per_weight;
  int unsigned     stopped;
  int unsigned     windows;
  int unsigned     rises;
  int unsigned     before_packets;
  int unsigned     after_packets;
  longint unsigned stop_after;
  longint unsigned window;
  longint unsigned posted_at;
  longint unsigned stop_at;
  longint unsigned resume_at;
  longint unsigned fence_time;
  link_sample_t    first;
  link_sample_t    middle;
  link_sample_t    after;
  link_sample_t    last;
  real             before_rate;
  real             after_rate;
  real             change;
  real             worst;
  bit              seen;
  bit              judged;

  // +CHAIN=<cells>, +STOP_CLUSTER=<index>, +STOP_AT=<cycles after the posts>
  // and +CLUSTERS=<count> choose the case
  if (!$value$plusargs("CHAIN=%d", cells) || cells == 0) cells = 1;
  per_weight = (Clusters >= RefillMax) ? RoomFenceLarge : RoomFenceSmall;
  refill_start(cells, per_weight, RoomSlot, 1'b0);
  posted_at = cycle - 200;
  stopped   = refill_count - 1;
  void'($value$plusargs("STOP_CLUSTER=%d", stopped));
  if (!$value$plusargs("STOP_AT=%d", stop_after)) stop_after = RoomFenceStop;
  window  = whole_periods(RoomFenceWindow);
  windows = (stop_after > RoomWarm) ? int'((stop_after - RoomWarm) / window) : 0;
  check(refill_count <= RefillMax,
        $sformatf("+CLUSTERS=%0d, the shares hold for at most %0d clusters", refill_count,
                  RefillMax));
  check(stopped < refill_count, $sformatf("+STOP_CLUSTER=%0d, %0d clusters measured", stopped,
                                          refill_count));
  check(windows >= 1, $sformatf("+STOP_AT=%0d leaves no window of %0d cycles after the warm-up",
                                stop_after, window));
  if (refill_count > RefillMax || stopped >= refill_count || windows == 0) begin
    refill_finish();
    return;
  end
  note($sformatf("cluster %0d stops %0d cycles after the posts, %0d windows of %0d cycles",
                 stopped, stop_after, windows, window));
  u_link.log_start();

  // Flit shares are judged, as in share_room, once the lightest cluster has
  // enough packets in the span that one of them is at most 2% of its share
  // and no cluster's own answer room can bind. Slot shares are judged always.
  room_windows("before the stop", posted_at + stop_after - windows * window, windows, window,
               first, middle);
  judged = 1'b1;
  for (int c = 0; c < refill_count; c++) begin
    if (middle.packets[c] - first.packets[c] < RoomPackets) judged = 1'b0;
  end
  if (!judged) note($sformatf("shares before the stop not judged, a cluster has fewer than %0d SCAN_DATA packets",
                              RoomPackets));
  if (room_binds(cells)) begin
    note("flit shares before the stop not judged, a cluster's own answer room can bind");
    judged = 1'b0;
  end
  refill_shares("before the stop", first, middle, judged);
  room_exact("before the stop", cells, first.at, middle.at);
  room_slot_shares("before the stop");
  report_link("before the stop", first, middle);
  refill_backlogged("before the stop", first, middle);

  // The hold's cycle is read once the harness has applied it
  rises   = irq_rises;
  stop_at = u_harness.hold_cycle[stopped];
  cluster_op(stopped, CL_OP_SCAN_HOLD, 1);
  do @(negedge clk);
  while (u_harness.hold_cycle[stopped] == stop_at);
  stop_at = u_harness.hold_cycle[stopped];
  note($sformatf("cluster %0d stops accepting at cycle %0d, %0d cycles after the posts", stopped,
                 stop_at, stop_at - posted_at));
  wait_fence_irq(rises, 20_000, seen);
  check(seen, $sformatf("cluster %0d not fenced 20,000 cycles after it stopped", stopped));
  fence_time = irq_rise - stop_at;
  $display("MEASURE fence time cluster %0d = %0d cycles target %0d (stop to interrupt bit 1), drain started after %0d",
           stopped, fence_time, FenceLimit, fence_rise[stopped] - stop_at);
  check(fence_time <= FenceLimit, $sformatf("cluster %0d fenced %0d cycles after it stopped",
                                            stopped, fence_time));

  // From the settle time after the stop, or from the fence if that is later
  resume_at = stop_at + RoomFenceSettle;
  if (resume_at < irq_rise) resume_at = irq_rise;
  room_windows("after the fence", resume_at, windows, window, after, last);
  u_link.log_on = 1'b0;
  refill_shares("after the fence", after, last, 1'b0);
  room_exact("after the fence", cells, after.at, last.at, stopped);
  report_link("after the fence", after, last);
  refill_backlogged("after the fence", after, last, stopped);

  worst = 0.0;
  for (int c = 0; c < refill_count; c++) begin
    before_rate = launch_rate(c, first.at, middle.at, before_packets);
    if (c == stopped) begin
      $display("MEASURE rate cluster %0d = %.4f before, stopped, weight %0d, %0d SCAN_DATA packets",
               c, before_rate, refill_weights[c], before_packets);
      continue;
    end
    after_rate  = launch_rate(c, after.at, last.at, after_packets);
    change      = relative(after_rate, before_rate);
    $display("MEASURE rate cluster %0d = %.4f before, %.4f after, change %s%.2f%% (limit %.0f%%), weight %0d, %0d and %0d SCAN_DATA packets",
             c, before_rate, after_rate, (after_rate < before_rate) ? "-" : "+", 100.0 * change,
             100.0 * RateLimit, refill_weights[c], before_packets, after_packets);
    if (change > worst) worst = change;
    check(before_packets >= 2 && after_packets >= 2,
          $sformatf("cluster %0d launched %0d SCAN_DATA packets before the stop and %0d after the fence",
                    c, before_packets, after_packets));
    check(change < RateLimit, $sformatf("cluster %0d payload rate %.4f before the stop of cluster %0d and %.4f after its fence",
                                        c, before_rate, stopped, after_rate));
  end
  $display("MEASURE worst rate change = %.2f%% at S = %0d (limit %.0f%%), chains of %0d cells, cluster %0d stopped",
           100.0 * worst, slot_length, 100.0 * RateLimit, cells, stopped);
  check(last.flits[stopped] == after.flits[stopped],
        $sformatf("%0d flits sent to fenced cluster %0d", last.flits[stopped] - after.flits[stopped],
                  stopped));
  report_slips("answer room fence", 1'b0);

  check_fenced(stopped, CauseProgress, 4'(1 << UNIT_SCAN), "stopped cluster");
  check_credits_home(stopped, 1'b1, "stopped cluster");
  refill_finish(stopped);
endtask

// ============================================================================
// Answer room and a slowed cluster
// ============================================================================

// The windows span two allowance periods and the settle time after the
// slow-down one whole period or more, so every window holds the same slots
// of a steady sequence at any phase
localparam longint unsigned RoomSlowWarm    = 4_000;
localparam int unsigned     RoomSlowPeriods = 2;
localparam longint unsigned RoomSlowSettle  = 3_000;
localparam int unsigned     RoomSlowPercent = 2;

typedef longint unsigned slow_counts_t[RefillAll];

// The cycle count is stable at the falling edge, where the wait is made, so
// the sample is taken at the given cycle in every simulator. The harness
// copies the shift counts at the falling edge, so they are read at the
// rising edge after the link sample.
task automatic slow_sample(input longint unsigned at, output link_sample_t sample,
                           output slow_counts_t shifts);
  do @(negedge clk);
  while (cycle + 1 < at);
  sample_link(sample);
  @(posedge clk);
  foreach (shifts[c]) shifts[c] = (c < refill_count) ? u_harness.scan_shifts[c] : 0;
endtask

task automatic test_share_room_slow();
  int unsigned     cells;
  int unsigned     per_weight;
  int unsigned     slowed;
  int unsigned     percent;
  int unsigned     before_packets;
  int unsigned     after_packets;
  longint unsigned window;
  longint unsigned posted_at;
  longint unsigned slow_at;
  link_sample_t    first;
  link_sample_t    middle;
  link_sample_t    after;
  link_sample_t    last;
  slow_counts_t    first_shifts;
  slow_counts_t    middle_shifts;
  slow_counts_t    after_shifts;
  slow_counts_t    last_shifts;
  cl_ctrl_read_t   ctrl;
  real             before_rate;
  real             after_rate;
  real             change;
  real             worst;

  // +CHAIN=<cells>, +SLOW_CLUSTER=<index>, +SLOW_PERCENT=<ready percent>
  if (!$value$plusargs("CHAIN=%d", cells) || cells == 0) cells = 1;
  per_weight = (Clusters >= RefillMax) ? RoomFenceLarge : RoomCells / cells;
  refill_start(cells, per_weight, RoomSlot, 1'b0);
  posted_at = cycle - 200;
  slowed    = refill_count - 1;
  void'($value$plusargs("SLOW_CLUSTER=%d", slowed));
  if (!$value$plusargs("SLOW_PERCENT=%d", percent)) percent = RoomSlowPercent;
  window = RoomSlowPeriods * whole_periods(1);
  check(slowed < refill_count && percent > 0 && percent < 100,
        $sformatf("+SLOW_CLUSTER=%0d of %0d clusters, +SLOW_PERCENT=%0d", slowed, refill_count,
                  percent));
  if (slowed >= refill_count || percent == 0 || percent >= 100) begin
    refill_finish();
    return;
  end
  u_link.log_start();

  // Every chain ready
  slow_sample(posted_at + RoomSlowWarm, first, first_shifts);
  slow_sample(first.at + window, middle, middle_shifts);
  refill_shares("before the slow-down", first, middle, 1'b0);
  room_exact("before the slow-down", cells, first.at, middle.at);
  report_link("before the slow-down", first, middle);
  refill_backlogged("before the slow-down", first, middle);

  // The slowed chains still answer well within the progress timeout
  cluster_op(slowed, CL_OP_SCAN_READY, percent);
  cluster_settle();
  slow_at = cycle;
  note($sformatf("cluster %0d chains ready in %0d%% of the cycles from cycle %0d, windows of %0d cycles",
                 slowed, percent, slow_at, window));
  slow_sample(slow_at + whole_periods(RoomSlowSettle), after, after_shifts);
  slow_sample(after.at + window, last, last_shifts);
  u_link.log_on = 1'b0;
  refill_shares("after the slow-down", after, last, 1'b0);
  room_exact("after the slow-down", cells, after.at, last.at, -1, slowed, slow_at);
  report_link("after the slow-down", after, last);
  refill_backlogged("after the slow-down", after, last);

  // Slices shifted a cycle at each cluster, beside the launch rate
  worst = 0.0;
  for (int c = 0; c < refill_count; c++) begin
    before_rate = ratio(middle_shifts[c] - first_shifts[c], middle.at - first.at);
    after_rate  = ratio(last_shifts[c] - after_shifts[c], last.at - after.at);
    change      = relative(after_rate, before_rate);
    $display("MEASURE scan rate cluster %0d = %.5f before, %.5f after, change %s%.2f%%%s, weight %0d, launch rates %.4f and %.4f, %0d and %0d SCAN_DATA packets",
             c, before_rate, after_rate, (after_rate < before_rate) ? "-" : "+", 100.0 * change,
             (c == int'(slowed)) ? $sformatf(", slowed to %0d%% ready", percent) :
                                   $sformatf(" (limit %.0f%%)", 100.0 * RateLimit),
             refill_weights[c], launch_rate(c, first.at, middle.at, before_packets),
             launch_rate(c, after.at, last.at, after_packets), before_packets, after_packets);
    if (c == int'(slowed)) begin
      check(after_rate > 0.0, $sformatf("slowed cluster %0d shifted nothing after the slow-down",
                                        c));
      continue;
    end
    if (change > worst) worst = change;
    check(change < RateLimit, $sformatf("cluster %0d shifted %.5f slices a cycle before cluster %0d slowed and %.5f after",
                                        c, before_rate, slowed, after_rate));
  end
  $display("MEASURE worst scan rate change = %.2f%% at S = %0d (limit %.0f%%), chains of %0d cells, cluster %0d ready in %0d%% of the cycles",
           100.0 * worst, slot_length, 100.0 * RateLimit, cells, slowed, percent);
  report_slips("slowed cluster", 1'b0);

  // A slow cluster is not a hung one
  read_cl_ctrl(slowed, ctrl);
  check(fence_rises[slowed] == 0 && ctrl.state == FENCE_ACTIVE && ctrl.causes == '0,
        $sformatf("slowed cluster %0d fenced %0d times, CL_CTRL %08h", slowed, fence_rises[slowed],
                  ctrl));
  refill_finish();
endtask
