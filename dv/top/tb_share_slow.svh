// ============================================================================
// tb_share_slow.svh  Credit-bound cluster among backlogged clusters
// ============================================================================

// ============================================================================
// Slowed cluster
// ============================================================================

// Cluster 15 at weight 4 has its chains ready in one cycle of 16, so its
// scan host takes a packet every 128 cycles against the 65 of its share at
// S = 13, and it fills about 2 of the 4 slots of a turn.
localparam int unsigned SlowSlot        = 3;
localparam int unsigned SlowReadyHigh   = 1;
localparam int unsigned SlowReadyPeriod = 16;

localparam longint unsigned SlowFenceWindow = 200_000;
localparam longint unsigned SlowClearWindow = 10_000;

// Patterns that keep the slowed cluster backlogged for the given cycles
function automatic int unsigned slow_patterns(longint unsigned cycles);
  real         slices;
  int unsigned patterns;
  slices   = real'(cycles) * 1.1 * real'(SlowReadyHigh) / real'(SlowReadyPeriod);
  patterns = $rtoi(slices / real'(ShareLength)) + 1;
  if (patterns < 2) patterns = 2;
  if (patterns > SharePatterns) patterns = SharePatterns;
  return patterns;
endfunction

// Jobs of share_fair, which all end together at full share, and a shorter
// one for the slowed cluster
task automatic start_slow(input longint unsigned cycles);
  int unsigned patterns[ShareCount];
  for (int k = 0; k < ShareCount; k++) patterns[k] = 5 * ShareWeights[k] - 1;
  patterns[SlowSlot] = slow_patterns(cycles);
  cluster_op(ShareClusters[SlowSlot], CL_OP_SCAN_PATTERN, SlowReadyHigh, SlowReadyPeriod);
  note($sformatf("cluster %0d ready in %0d of %0d cycles, job of %0d patterns",
                 ShareClusters[SlowSlot], SlowReadyHigh, SlowReadyPeriod, patterns[SlowSlot]));
  start_share(ShareWeights, patterns);
endtask

// ============================================================================
// Turn starts and the idle slot count
// ============================================================================

// Log index of the next first launch of a turn of the lowest measured
// cluster. The slowed cluster's turn has then been chosen and started, and
// its next one is 16 slots away, so the count read now is settled.
task automatic wait_turn_start(output int index);
  int unsigned     lowest;
  int unsigned     seen;
  longint unsigned start;
  lowest = first_share_cluster();
  seen   = u_link.launch_cluster.size();
  start  = cycle;
  index  = -1;
  while (index < 0 && cycle - start < 10_000) begin
    @(negedge clk);
    for (int unsigned i = (seen == 0) ? 1 : seen; i < u_link.launch_cluster.size(); i++) begin
      if (index < 0 && u_link.launch_cluster[i] == int'(lowest) &&
          u_link.launch_cluster[i-1] != int'(lowest)) begin
        index = int'(i);
      end
    end
    seen = u_link.launch_cluster.size();
  end
  check(index >= 0, $sformatf("no turn of cluster %0d started within 10,000 cycles", lowest));
endtask

task automatic read_idle_slots(output logic [31:0] value);
  host_read(HOST_APB, REG_SLOT_IDLE, value, "SLOT_IDLE");
  check(value[31:16] == '0, $sformatf("SLOT_IDLE %08h, bits [31:16] not zero", value));
endtask

function automatic int unsigned idle_slots_between(logic [31:0] first, logic [31:0] last);
  return int'(last[15:0]) - int'(first[15:0]);
endfunction

// Launch log index and cycle of a turn start, and the idle slot count read
// after it
typedef struct {
  int              index;
  longint unsigned at;
  logic [31:0]     count;
  longint unsigned read_at;
} slow_mark_t;

slow_mark_t marks[$];

// With clear, SLOT_CTRL is written with its own value before the read
task automatic mark_turn(output slow_mark_t mark, input bit clear = 1'b0);
  wait_turn_start(mark.index);
  mark.at = (mark.index >= 0) ? u_link.launch_cycle[mark.index] : cycle;
  if (clear) write_slot(slot_length);
  read_idle_slots(mark.count);
  mark.read_at = cycle;
endtask

// A window of at least the given cycles in whole rounds, with the count read
// at every turn start of cluster 0 and the link sampled at the first and
// the last. With clear the count is cleared at the first.
task automatic mark_window(input longint unsigned cycles, output link_sample_t first,
                           output link_sample_t last, input bit clear = 1'b0);
  slow_mark_t      mark;
  longint unsigned start;
  marks.delete();
  mark_turn(mark, clear);
  marks.push_back(mark);
  sample_link(first);
  start = cycle;
  while (mark.index >= 0 && cycle - start < cycles) begin
    mark_turn(mark);
    marks.push_back(mark);
  end
  sample_link(last);
endtask

// Slots of each measured cluster, filled or idle, against its weight share.
// The slowed cluster must have exactly the model's slots.
task automatic check_slot_shares(input string what, input int unsigned weights[ShareCount]);
  int unsigned weight_sum;
  int unsigned expected;
  real         share;
  real         target;
  real         error;
  weight_sum = 0;
  for (int k = 0; k < ShareCount; k++) weight_sum += weights[k];
  for (int k = 0; k < ShareCount; k++) begin
    share  = ratio(charged_slots[ShareClusters[k]], compared_slots);
    target = real'(weights[k]) / real'(weight_sum);
    error  = relative(share, target);
    $display("MEASURE slot share cluster %0d = %.4f target %.4f error %.2f%% (limit %.0f%%), %0d slots of %0d, %0d of them idle, weight %0d, %s",
             ShareClusters[k], share, target, 100.0 * error, 100.0 * ShareLimit,
             charged_slots[ShareClusters[k]], compared_slots, unfilled_slots[ShareClusters[k]],
             weights[k], what);
    check(error <= ShareLimit, $sformatf("%s: cluster %0d slot share %.4f, target %.4f", what,
                                         ShareClusters[k], share, target));
  end
  expected = slot_model.slots_of(ShareClusters[SlowSlot], 0, compared_slots);
  check(charged_slots[ShareClusters[SlowSlot]] == expected,
        $sformatf("%s: cluster %0d had %0d slots, filled or idle, the model gives %0d", what,
                  ShareClusters[SlowSlot], charged_slots[ShareClusters[SlowSlot]], expected));
endtask

// Flit rate of every measured cluster against the slots of its weight
task automatic report_rates(input string what, input link_sample_t first,
                            input link_sample_t last, input int unsigned weights[ShareCount]);
  int unsigned weight_sum;
  real         rate;
  real         full;
  weight_sum = 0;
  for (int k = 0; k < ShareCount; k++) weight_sum += weights[k];
  for (int k = 0; k < ShareCount; k++) begin
    rate = ratio(last.flits[ShareClusters[k]] - first.flits[ShareClusters[k]], last.at - first.at);
    full = real'(weights[k] * MaxPacketFlits) / real'(weight_sum * slot_length);
    $display("MEASURE flit rate cluster %0d = %.5f, %.5f with every slot of its weight filled (%.1f%%), %s",
             ShareClusters[k], rate, full, 100.0 * rate / full, what);
  end
endtask

// Slots without a launch between the first and the last mark, from the slot
// sequence, against the held slots that the scheduler counted, in total and
// round by round. The idle runs of a fenced cluster are not counted.
task automatic check_idle_count(input string what, input bit bound);
  int unsigned     slow;
  int unsigned     counted;
  int unsigned     held;
  int unsigned     other;
  int unsigned     in_round;
  int unsigned     read_round;
  int unsigned     bad_rounds;
  int unsigned     next;
  longint unsigned longest_read;
  string           text;

  slow    = ShareClusters[SlowSlot];
  counted = idle_slots_between(marks[0].count, marks[$].count);
  held    = 0;
  other   = 0;
  for (int k = 0; k < ShareCount; k++) begin
    held += held_slots[ShareClusters[k]];
    if (k != SlowSlot) other += unfilled_slots[ShareClusters[k]];
  end

  // Round by round
  bad_rounds   = 0;
  longest_read = 0;
  next         = 0;
  for (int m = 1; m < marks.size(); m++) begin
    in_round = 0;
    while (next < held_cycles.size() && held_cycles[next] < marks[m].at) begin
      if (held_cycles[next] >= marks[m-1].at) in_round++;
      next++;
    end
    read_round = idle_slots_between(marks[m-1].count, marks[m].count);
    if (marks[m].read_at - marks[m].at > longest_read) longest_read = marks[m].read_at - marks[m].at;
    if (in_round == read_round) continue;
    bad_rounds++;
    if (bad_rounds > 4) continue;
    text = "";
    foreach (held_cycles[h]) begin
      if (held_cycles[h] >= marks[m-1].at && held_cycles[h] < marks[m].at) begin
        text = {text, $sformatf(" %0d", held_cycles[h])};
      end
    end
    note($sformatf("%s: round from cycle %0d to %0d, SLOT_IDLE %0d to %0d read at cycles %0d and %0d, held slots at cycles%s",
                   what, marks[m-1].at, marks[m].at, marks[m-1].count, marks[m].count,
                   marks[m-1].read_at, marks[m].read_at, text));
  end

  $display("MEASURE idle slots of cluster %0d = %0d of its %0d slots, %0d of them held (slot sequence), %0d held slots counted in SLOT_IDLE (%0d to %0d), %0d idle slots of other clusters, %s",
           slow, unfilled_slots[slow], charged_slots[slow], held_slots[slow], counted,
           marks[0].count, marks[$].count, other, what);
  $display("MEASURE SLOT_IDLE read at %0d turn starts, %0d rounds differ from the slot sequence, longest read %0d cycles after its turn start, %s",
           marks.size(), bad_rounds, longest_read, what);
  check(marks[$].count[15:0] != 16'hFFFF, $sformatf("%s: SLOT_IDLE saturated", what));
  check(counted == held && bad_rounds == 0,
        $sformatf("%s: SLOT_IDLE counted %0d held slots, the slot sequence shows %0d, %0d rounds differ",
                  what, counted, held, bad_rounds));
  if (bound) begin
    check(held > 0, $sformatf("%s: cluster %0d left no slot idle, so it was never held", what,
                              slow));
  end
endtask

// ============================================================================
// Shares with the slowed cluster
// ============================================================================

task automatic test_share_slow();
  link_sample_t first;
  link_sample_t last;

  start_slow(longint'(FairWindow) + 20_000);

  u_link.log_start();
  mark_window(FairWindow, first, last);
  u_link.log_on = 1'b0;

  compare_slots("credit-bound", ShareWeights, marks[0].index, marks[$].index, -1, -1, SlowSlot,
                1'b1);
  check_slot_shares("credit-bound", ShareWeights);
  check_idle_count("credit-bound", 1'b1);
  report_rates("credit-bound", first, last, ShareWeights);
  report_link("credit-bound", first, last);
  check_backlogged("credit-bound", first, last);
  report_slips("credit-bound", !slot_swept);

  // An accepted SLOT_CTRL write clears the count, which then counts again
  u_link.log_start();
  mark_window(SlowClearWindow, first, last, 1'b1);
  u_link.log_on = 1'b0;
  $display("MEASURE SLOT_IDLE after a write of SLOT_CTRL at a turn start = %0d, %0d after %0d rounds",
           marks[0].count, marks[$].count, marks.size() - 1);
  check(marks[0].count == 0, $sformatf("SLOT_IDLE reads %0d after the write of SLOT_CTRL",
                                       marks[0].count));
  compare_slots("after the clear", ShareWeights, marks[0].index, marks[$].index, -1, -1,
                SlowSlot, 1'b1);
  check_idle_count("after the clear", 1'b1);
  check_backlogged("after the clear", first, last);
  report_slips("after the clear", !slot_swept);

  finish_share(600_000);
  release_lock(HOST_APB);
endtask

// ============================================================================
// The slowed cluster stops and is fenced
// ============================================================================

task automatic test_share_slow_fence();
  link_sample_t    first;
  link_sample_t    middle;
  link_sample_t    after;
  link_sample_t    last;
  longint unsigned window;
  longint unsigned stop_at;
  longint unsigned fence_time;
  int unsigned     stopped;
  int unsigned     rises;
  real             before_rate;
  real             after_rate;
  real             change;
  real             worst;
  bit              seen;

  stopped = ShareClusters[SlowSlot];
  if (!$value$plusargs("WINDOW=%d", window)) window = 100_000;
  start_slow(window + 20_000);
  host_write(HOST_APB, REG_IRQ_ENABLE, 32'(1 << IRQ_FENCE), "IRQ_ENABLE");

  // Credit-bound window
  u_link.log_start();
  mark_window(window, first, middle);
  compare_slots("before the stop", ShareWeights, marks[0].index, marks[$].index, -1, -1,
                SlowSlot, 1'b1);
  check_slot_shares("before the stop", ShareWeights);
  check_idle_count("before the stop", 1'b1);
  report_rates("before the stop", first, middle, ShareWeights);
  check_backlogged("before the stop", first, middle);

  // Chains held not ready. The hold's cycle is read once the harness has
  // applied it, which can come after this process in the same falling edge.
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

  // Rates of the others from the fence on
  mark_window(SlowFenceWindow, after, last);
  u_link.log_on = 1'b0;
  report_link("after the fence", after, last);
  check_backlogged("after the fence", after, last, SlowSlot);
  worst = 0.0;
  for (int k = 0; k < ShareCount; k++) begin
    if (k == SlowSlot) continue;
    before_rate = ratio(middle.flits[ShareClusters[k]] - first.flits[ShareClusters[k]],
                        middle.at - first.at);
    after_rate  = ratio(last.flits[ShareClusters[k]] - after.flits[ShareClusters[k]],
                        last.at - after.at);
    change      = relative(after_rate, before_rate);
    $display("MEASURE rate cluster %0d = %.5f before, %.5f after, change %.2f%% (limit %.0f%%)",
             ShareClusters[k], before_rate, after_rate, 100.0 * change, 100.0 * RateLimit);
    if (change > worst) worst = change;
    if (slot_swept) continue;
    check(change < RateLimit, $sformatf("cluster %0d rate %.5f before and %.5f after the fence",
                                        ShareClusters[k], before_rate, after_rate));
  end
  $display("MEASURE worst rate change = %.2f%% at S = %0d (limit %.0f%%), %0d cycles before the stop, %0d after the fence",
           100.0 * worst, slot_length, 100.0 * RateLimit, middle.at - first.at,
           last.at - after.at);
  report_slips("credit-bound fence", !slot_swept);

  // Idle runs of 4 in place of each turn, none of them counted
  compare_slots("after the fence", ShareWeights, marks[0].index, marks[$].index, SlowSlot, -1,
                -1, 1'b1);
  check_idle_count("after the fence", 1'b0);
  check(last.flits[stopped] - after.flits[stopped] == 0,
        $sformatf("%0d flits sent to fenced cluster %0d", last.flits[stopped] -
                  after.flits[stopped], stopped));
  check_fenced(stopped, CauseProgress, 4'(1 << UNIT_SCAN), "slowed cluster");
  check_credits_home(stopped, 1'b1, "slowed cluster");
  clear_fence_irq();

  finish_share(800_000, SlowSlot, STATUS_FENCED);
  release_lock(HOST_APB);
endtask
