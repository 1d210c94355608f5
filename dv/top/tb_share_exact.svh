// ============================================================================
// tb_share_exact.svh  Slot by slot comparison with the answer allowance
// ============================================================================

// ============================================================================
// Slot lengths and takes
// ============================================================================

// Cycles before a slot start in which its held slot can be placed
localparam int unsigned HeldLead = 5;

// Differences printed in full, the rest counted
localparam int unsigned ShownDifferences = 12;

// Length at the start of the log, and each accepted SLOT_CTRL write with
// the cycle of its access phase. The new length holds from the next cycle.
int unsigned     length_base;
longint unsigned length_write_at[$];
int unsigned     length_written[$];

// Cycle of the last APB access phase that ended, for dating SLOT_CTRL writes
longint unsigned apb_ready_at;

// Takes of DMA packets per cluster, dated at their choice, kept from the
// start of the log. Takes and launches of one cluster keep their order.
bit              takes_on;
longint unsigned take_at[MaxClusters][$];

initial begin
  length_base  = SlotReset;
  apb_ready_at = 0;
  takes_on     = 1'b0;
end

// PREADY is sampled between edges, where the design's outputs are settled
always @(negedge clk) begin
  if (group == GROUP_SHARE && pready === 1'b1) apb_ready_at = cycle;
end

always @(posedge clk) begin
  if (group == GROUP_SHARE) begin
    if (takes_on && hw_harness_pkg::sched_take_valid === 1'b1 &&
        int'(hw_harness_pkg::sched_take_cluster) < int'(Clusters)) begin
      take_at[hw_harness_pkg::sched_take_cluster].push_back(cycle - 1);
    end
  end
end

// Launch and take logs from now, with the length in force. No packet may
// be between its take and its launch, so it is called before any job.
function automatic void exact_log_start();
  u_link.log_start();
  foreach (take_at[c]) take_at[c].delete();
  takes_on    = 1'b1;
  length_base = slot_length;
  length_write_at.delete();
  length_written.delete();
endfunction

function automatic int unsigned length_at(longint unsigned at);
  int unsigned length;
  length = length_base;
  foreach (length_write_at[i]) if (at > length_write_at[i]) length = length_written[i];
  return length;
endfunction

// A write of SLOT_CTRL started at a slot start, dated by its
// access phase
task automatic exact_write_slot(input int unsigned length);
  longint unsigned start;
  longint unsigned next;
  logic [31:0]     value;
  start = cycle;
  while (!(u_link.last_launch != 0 &&
           (cycle - u_link.last_launch) % slot_length == 0) && cycle - start < 1_000) begin
    @(posedge clk);
  end
  next  = u_link.last_launch;
  start = cycle;
  host_write(HOST_APB, SlotCtrlAddr, 32'(length), "SLOT_CTRL");
  check(apb_ready_at >= start, $sformatf("no APB access phase seen for the SLOT_CTRL write at cycle %0d",
                                         start));
  length_write_at.push_back(apb_ready_at);
  length_written.push_back(length);
  u_link.slot_change(length);
  slot_length = length;

  // No slot may start within a cycle or two of the write
  while (next + 3 < apb_ready_at) next += length_at(next);
  note($sformatf("SLOT_CTRL %0d written in cycle %0d, next slot start %0d", length, apb_ready_at,
                 next));
  check(next > apb_ready_at + 2 || next + 1 < apb_ready_at,
        $sformatf("SLOT_CTRL written in cycle %0d, a slot starts at %0d", apb_ready_at, next));
  host_read(HOST_APB, SlotCtrlAddr, value, "SLOT_CTRL");
  check(value == 32'(length), $sformatf("SLOT_CTRL reads %08h after writing %0d", value, length));
endtask

// ============================================================================
// Slots seen
// ============================================================================

// Each slot with the two values of S that its placement can have seen,
// which differ only when a SLOT_CTRL write falls in its placement window
typedef struct {
  longint unsigned at;
  int              entry;
  int              cluster;
  bit              setup;
  int unsigned     first_s;
  int unsigned     second_s;
} exact_slot_t;

exact_slot_t exact_slots[$];

// S in force over a window of cycles, at each end
function automatic void placement_lengths(longint unsigned low, longint unsigned high,
                                          output int unsigned first_s,
                                          output int unsigned second_s);
  first_s  = length_at(low);
  second_s = length_at(high);
endfunction

// Slots of launch log entries first to last - 1, and the slots without a
// launch before entry last. A slot without a launch fits wholly before the
// next launch, so a slipped launch keeps its own slot.
task automatic exact_collect(input int unsigned first, input int unsigned last);
  longint unsigned start;
  longint unsigned next;
  int unsigned     launches[MaxClusters];
  int unsigned     take_index;
  exact_slot_t     slot;
  exact_slots.delete();
  foreach (launches[c]) launches[c] = 0;
  for (int unsigned i = 0; i < first; i++) launches[u_link.launch_cluster[i]]++;

  for (int unsigned i = first; i <= last; i++) begin
    if (i > first) begin
      start = u_link.launch_cycle[i-1];
      next  = start + length_at(start);
      while (next + length_at(next) <= u_link.launch_cycle[i]) begin
        slot = '{at: next, entry: -1, cluster: -1, setup: 1'b0, first_s: 0, second_s: 0};
        placement_lengths(next - HeldLead, next, slot.first_s, slot.second_s);
        exact_slots.push_back(slot);
        next += length_at(next);
      end
    end
    if (i == last) break;

    // A launch adds the S of its choice, found from its take where the
    // length has changed
    slot = '{at: u_link.launch_cycle[i], entry: int'(i), cluster: u_link.launch_cluster[i],
             setup: !u_link.launch_data[i], first_s: 0, second_s: 0};
    take_index = launches[slot.cluster]++;
    if (length_write_at.size() == 0) begin
      slot.first_s  = length_at(slot.at);
      slot.second_s = slot.first_s;
    end else if (take_index < take_at[slot.cluster].size()) begin
      placement_lengths(take_at[slot.cluster][take_index],
                        take_at[slot.cluster][take_index] + 1, slot.first_s, slot.second_s);
    end else begin
      check(1'b0, $sformatf("launch %0d of cluster %0d at cycle %0d has no take in the log",
                            take_index, slot.cluster, slot.at));
      placement_lengths(slot.at - 3 * SlotMax, slot.at, slot.first_s, slot.second_s);
    end
    exact_slots.push_back(slot);
  end
endtask

// First launch of the cluster at or after entry from whose slot follows a
// launch of another cluster, so it starts the cluster's turn
function automatic int exact_turn_start(int unsigned cluster, int unsigned from);
  for (int unsigned i = (from == 0) ? 1 : from; i < u_link.launch_cluster.size(); i++) begin
    if (u_link.launch_cluster[i] == int'(cluster) && u_link.launch_cluster[i-1] != int'(cluster) &&
        u_link.launch_cycle[i] - u_link.launch_cycle[i-1] == length_at(u_link.launch_cycle[i-1])) begin
      return int'(i);
    end
  end
  return -1;
endfunction

// First entry launched at or after a cycle, or the log's size
function automatic int unsigned entry_at(longint unsigned at);
  foreach (u_link.launch_cycle[i]) if (u_link.launch_cycle[i] >= at) return i;
  return u_link.launch_cycle.size();
endfunction

// ============================================================================
// Clusters compared
// ============================================================================

// Clusters 0 to exact_count - 1, each with its weight and, where the
// allowance is modelled, its tracker. Held slots of a cluster between
// relax_from and relax_to may also be for want of a credit or answer room.
// A cluster that is room_bound may also be held for want of its own answer
// room in any slot (see room_can_bind).
int unsigned     exact_count;
int unsigned     exact_weight[MaxClusters];
hw_ref_allowance exact_tracker[MaxClusters];
longint unsigned relax_from[MaxClusters];
longint unsigned relax_to[MaxClusters];
bit              room_bound[MaxClusters];

// Results of the last comparison, slot by slot: the owner, whether it
// carried a packet, the owner's allowance ahead of it where it was pinned
// down (-1 elsewhere), and the lowest and highest values left ahead of it
// (-1 without a tracker)
int              slot_owner[$];
bit              slot_sent[$];
int              slot_value[$];
int              slot_lowest[$];
int              slot_highest[$];

// Counts of the last comparison
int unsigned     exact_differences;
int unsigned     owned_slots[MaxClusters];
int unsigned     owned_held[MaxClusters];
int unsigned     owned_exact[MaxClusters];
int unsigned     owned_waits[MaxClusters];
int              synced_at[MaxClusters];

// Answer entries of each cluster (Interface Specification, section 10.3)
localparam int unsigned OwnAnswerEntries = 16;

// Whether a cluster on chains of the given length can run short of its own
// answer room. Its entries hold n = floor(16 / k) packets of count k, so a
// packet is short only while the n packets before it are uncredited or
// their answers untaken. The allowance leaves at most S - 1 quarters after
// a packet, so consecutive packets are at least m own slots apart, m being
// floor(4k / S) or 1. Where n * m is at least the weight, the
// first of those n packets lies a whole round or more back, which leaves
// time for its credit and the DMA's take of its answers, and the cluster is
// judged exactly. Counts of 0 or 1 are taken never to run short, as four
// uncredited packets then reserve at most 4 entries.
function automatic bit room_can_bind(int unsigned cells, int unsigned weight,
                                     int unsigned slot);
  int unsigned count;
  int unsigned held;
  int unsigned spacing;
  count = allowance_entries(cells, 1, 0);
  if (cells >= 8 || count <= 1) return 1'b0;
  held    = OwnAnswerEntries / count;
  spacing = AllowanceQuarters * count / slot;
  if (spacing == 0) spacing = 1;
  return held * spacing < weight;
endfunction

function automatic void exact_clusters(int unsigned count, int unsigned weights[MaxClusters],
                                       int unsigned cells[MaxClusters],
                                       int unsigned patterns[MaxClusters]);
  exact_count = count;
  foreach (exact_tracker[c]) begin
    exact_tracker[c] = null;
    relax_from[c]    = 0;
    relax_to[c]      = 0;
    room_bound[c]    = 1'b0;
  end
  for (int unsigned c = 0; c < count; c++) begin
    exact_weight[c]  = weights[c];
    exact_tracker[c] = new(cells[c], patterns[c]);
    room_bound[c]    = room_can_bind(cells[c], weights[c], slot_length);
  end
endfunction

function automatic string outcome_text(int prediction);
  case (prediction)
    1:       return "a packet";
    0:       return "a held slot";
    default: return "a packet or a held slot";
  endcase
endfunction

function automatic string seen_slot_text(exact_slot_t slot);
  if (slot.cluster < 0) return "no launch";
  return $sformatf("a %s of cluster %0d", slot.setup ? "SCAN_SETUP" : "packet", slot.cluster);
endfunction

function automatic string length_text(exact_slot_t slot);
  if (slot.first_s == slot.second_s) return $sformatf("S %0d", slot.first_s);
  return $sformatf("S %0d or %0d", slot.first_s, slot.second_s);
endfunction

task automatic exact_difference(input string what, input int unsigned index,
                                input exact_slot_t slot, input int cluster,
                                input string expected);
  exact_differences++;
  if (exact_differences > ShownDifferences) return;
  note($sformatf("%s: slot %0d at cycle %0d, cluster %0d: expected %s, seen %s", what, index,
                 slot.at, cluster, expected, seen_slot_text(slot)));
endtask

// One slot of a tracked cluster. A SCAN_SETUP starts a job only where the
// tracker waits for one.
task automatic exact_track(input string what, input int unsigned index, input exact_slot_t slot,
                           input int unsigned cluster);
  hw_ref_allowance tracker;
  int              prediction;
  bit              judged;
  bit              sent;
  string           earlier;
  tracker    = exact_tracker[cluster];
  sent       = slot.cluster >= 0;
  judged     = !room_bound[cluster] &&
               !(slot.at >= relax_from[cluster] && slot.at < relax_to[cluster]);
  prediction = tracker.predict(slot.first_s, slot.second_s);
  earlier    = tracker.text();
  if (sent && slot.setup != (tracker.packet == AllowanceSetup) && tracker.packet != AllowanceNumber) begin
    exact_difference(what, index, slot, cluster, tracker.packet == AllowanceSetup ?
                     "its SCAN_SETUP" : "a SCAN_DATA packet");
  end
  if (!tracker.observe(slot.first_s, slot.second_s, sent, judged)) begin
    exact_difference(what, index, slot, cluster,
                     $sformatf("%s (allowance %s, %s)", outcome_text(prediction), earlier,
                               length_text(slot)));
  end
  owned_slots[cluster]++;
  if (!sent) owned_held[cluster]++;
  if (prediction >= 0 && judged) owned_exact[cluster]++;
  if (!sent && prediction == 1) owned_waits[cluster]++;
  if (synced_at[cluster] < 0 && tracker.pinned()) synced_at[cluster] = int'(index);
endtask

// ============================================================================
// Comparison with the round robin and the allowance
// ============================================================================

// Launch log entries [from, to) against the slot model, from the turn of
// cluster first at entry from. Every compared cluster is backlogged and may
// hold any slot of its turn, so the slot model gives each slot's owner, and
// the tracker of that owner whether the slot carries a packet. A fenced
// cluster of 0 or above has runs of idle slots. Trackers go on from the
// state in which the last comparison left them.
task automatic compare_exact(input string what, input int unsigned first, input int unsigned from,
                             input int unsigned to, input int fenced = -1);
  hw_ref_slot  model;
  slot_ref_t   want;
  exact_slot_t slot;
  string       text;

  exact_collect(from, to);
  check(exact_slots.size() != 0, $sformatf("%s: no slot between entries %0d and %0d", what, from,
                                           to));
  if (exact_slots.size() == 0) return;
  model = new(Clusters, slot_length);
  for (int unsigned c = 0; c < exact_count; c++) begin
    model.set_weight(c, exact_weight[c]);
    model.set_endless(c, MaxPacketFlits, 1'b1);
    model.set_bound(c, 1'b1);
  end
  if (fenced >= 0) model.add_event(0, fenced, SLOT_EVENT_FENCE);
  model.begin_turn(first);
  model.run(exact_slots.size());
  check(model.slots.size() >= exact_slots.size(),
        $sformatf("%s: the slot model gave %0d slots for %0d seen", what, model.slots.size(),
                  exact_slots.size()));

  exact_differences = 0;
  slot_owner.delete();
  slot_sent.delete();
  slot_value.delete();
  slot_lowest.delete();
  slot_highest.delete();
  foreach (owned_slots[c]) begin
    owned_slots[c] = 0;
    owned_held[c]  = 0;
    owned_exact[c] = 0;
    owned_waits[c] = 0;
    synced_at[c]   = (exact_tracker[c] != null && exact_tracker[c].pinned()) ? 0 : -1;
  end
  foreach (exact_slots[s]) begin
    if (s >= model.slots.size()) break;
    slot = exact_slots[s];
    want = model.slots[s];
    slot_owner.push_back(want.owner);
    slot_sent.push_back(slot.cluster >= 0);
    slot_value.push_back((want.owner >= 0 && want.owner < int'(MaxClusters) &&
                          exact_tracker[want.owner] != null &&
                          exact_tracker[want.owner].pinned()) ?
                         int'(exact_tracker[want.owner].value()) : -1);
    slot_lowest.push_back(-1);
    slot_highest.push_back(-1);
    if (want.owner >= 0 && want.owner < int'(MaxClusters) && exact_tracker[want.owner] != null) begin
      slot_lowest[$] = int'(exact_tracker[want.owner].value());
      foreach (exact_tracker[want.owner].candidate[v]) begin
        if (exact_tracker[want.owner].candidate[v]) slot_highest[$] = v;
      end
    end

    // Idle or empty slots of the model carry nothing, and an open slot
    // carries nothing or a packet of its owner
    if (want.owner < 0 || want.idle) begin
      if (slot.cluster >= 0) begin
        exact_difference(what, s, slot, want.owner, want.idle ? "an idle slot" : "an empty slot");
      end
    end else if (slot.cluster >= 0 && slot.cluster != want.owner) begin
      exact_difference(what, s, slot, want.owner,
                       $sformatf("a packet of cluster %0d or a held slot", want.owner));
    end else if (want.owner < int'(MaxClusters) && exact_tracker[want.owner] != null) begin
      exact_track(what, s, slot, want.owner);
    end
  end

  text = "";
  for (int unsigned c = 0; c < exact_count; c++) begin
    text = {text, $sformatf(" %0d:%0d/%0d/%0d", c, owned_slots[c], owned_held[c], owned_exact[c])};
  end
  $display("MEASURE exact allowance, %s: %0d slots from cycle %0d to %0d, %0d differ, slots/held/judged exactly by cluster%s",
           what, exact_slots.size(), exact_slots[0].at, exact_slots[$].at, exact_differences,
           text);
  text = "";
  for (int unsigned c = 0; c < exact_count; c++) begin
    if (exact_tracker[c] == null || owned_slots[c] == 0) continue;
    text = {text, $sformatf(" %0d:%s", c, (synced_at[c] < 0) ? "never" :
                            $sformatf("slot %0d", synced_at[c]))};
    text = {text, $sformatf(" (allowance %s%s)", exact_tracker[c].text(),
                            room_bound[c] ? ", own answer room may bind" : "")};
  end
  $display("MEASURE exact allowance, %s: pinned down from%s", what, text);
  check(exact_differences == 0,
        $sformatf("%s: %0d slots differ from the round robin and the answer allowance", what,
                  exact_differences));
endtask

// Comparison from the first turn start of a compared cluster at or after
// cycle from to the last launch before cycle to, every tracker starting
// from any value
task automatic compare_window(input string what, input longint unsigned from,
                              input longint unsigned to, input int fenced = -1);
  int          start;
  int          found;
  int unsigned first;
  int unsigned last;
  start = -1;
  first = 0;
  for (int unsigned c = 0; c < exact_count; c++) begin
    if (int'(c) == fenced) continue;
    found = exact_turn_start(c, entry_at(from));
    if (found >= 0 && (start < 0 || found < start)) begin
      start = found;
      first = c;
    end
  end
  last = entry_at(to);
  if (last >= u_link.launch_cycle.size()) last = u_link.launch_cycle.size() - 1;
  check(start >= 0 && int'(last) > start,
        $sformatf("%s: no turn start between cycles %0d and %0d to start the comparison", what,
                  from, to));
  if (!(start >= 0 && int'(last) > start)) return;
  for (int unsigned c = 0; c < exact_count; c++) begin
    if (exact_tracker[c] != null) exact_tracker[c].lose();
  end
  compare_exact(what, first, start, last, fenced);
endtask

// The measured clusters of the refill and answer room tests, all on chains
// of one length. Beyond 8 clusters a cluster whose packet has not landed is
// passed, which the slot model does not follow. A slowed cluster may hold
// slots for a credit or answer room from the cycle given on.
task automatic room_exact(input string what, input int unsigned cells, input longint unsigned from,
                          input longint unsigned to, input int fenced = -1,
                          input int slowed = -1, input longint unsigned slowed_at = 0);
  int unsigned weights[MaxClusters];
  int unsigned lengths[MaxClusters];
  int unsigned patterns[MaxClusters];
  if (refill_count > RefillMax) begin
    $display("MEASURE exact allowance, %s: not compared, %0d clusters pass their turns while the staging slots bind",
             what, refill_count);
    return;
  end
  foreach (weights[c]) begin
    weights[c]  = refill_weights[c];
    lengths[c]  = cells;
    patterns[c] = refill_jobs[c].patterns;
  end
  exact_clusters(refill_count, weights, lengths, patterns);
  if (slowed >= 0) begin
    relax_from[slowed] = slowed_at;
    relax_to[slowed]   = '1;
  end
  if (length_write_at.size() == 0) length_base = slot_length;
  compare_window(what, from, to, fenced);
endtask

// ============================================================================
// One cluster followed from admission
// ============================================================================

// Slots of one cluster among clusters that the allowance never holds and
// whose credits and answer room do not bind, so every slot without a
// launch is the cluster's held slot. Each of its two jobs is followed from
// admission, where the allowance is 0 and the first slot must carry the
// SCAN_SETUP, to its last data packet. The cluster then has no slot until
// the next SCAN_SETUP.
task automatic follow_jobs(input string what, input int unsigned cluster, input int unsigned from,
                           input int unsigned to, input int unsigned packets[2],
                           input int unsigned patterns[2]);
  exact_slot_t slot;
  int          job;
  bit          in_job;
  int unsigned sent;
  int unsigned cells;
  int unsigned job_slots[2];
  int unsigned job_held[2];
  string       job_end[2];

  cells = exact_tracker[cluster].cells;
  exact_collect(from, to);
  exact_differences    = 0;
  owned_slots[cluster] = 0;
  owned_held[cluster]  = 0;
  owned_exact[cluster] = 0;
  owned_waits[cluster] = 0;
  synced_at[cluster]   = 0;
  job    = -1;
  in_job = 1'b0;
  sent   = 0;
  foreach (job_slots[k]) begin
    job_slots[k] = 0;
    job_held[k]  = 0;
    job_end[k]   = "not reached";
  end

  foreach (exact_slots[s]) begin
    slot = exact_slots[s];
    if (slot.cluster >= 0 && slot.cluster != int'(cluster)) continue;

    // A SCAN_SETUP admits the next job with a cleared allowance
    if (slot.cluster == int'(cluster) && slot.setup) begin
      if (in_job || job >= 1) begin
        exact_difference(what, s, slot, cluster, "no SCAN_SETUP while a job runs or after the second");
        continue;
      end
      job++;
      exact_tracker[cluster] = new(cells, patterns[job]);
      exact_tracker[cluster].admit();
      in_job = 1'b1;
      sent   = 0;
    end
    if (!in_job) begin
      exact_difference(what, s, slot, cluster,
                       "a launch of another cluster, the cluster having no job packet");
      continue;
    end

    exact_track(what, s, slot, cluster);
    job_slots[job]++;
    if (slot.cluster < 0) job_held[job]++;
    if (slot.cluster == int'(cluster) && !slot.setup) begin
      sent++;
      if (sent == packets[job]) begin
        in_job       = 1'b0;
        job_end[job] = exact_tracker[cluster].text();
      end
    end
  end

  for (int k = 0; k < 2; k++) begin
    $display("MEASURE exact allowance, %s: job %0d of cluster %0d, %0d slots, %0d held, allowance %s after its last data packet",
             what, k, cluster, job_slots[k], job_held[k], job_end[k]);
  end
  $display("MEASURE exact allowance, %s: %0d slots from cycle %0d to %0d, %0d differ",
           what, exact_slots.size(), exact_slots[0].at, exact_slots[$].at, exact_differences);
  check(job == 1, $sformatf("%s: %0d SCAN_SETUP packets of cluster %0d, expected 2", what, job + 1,
                            cluster));
  check(exact_differences == 0,
        $sformatf("%s: %0d slots differ from the answer allowance from admission", what,
                  exact_differences));
endtask
