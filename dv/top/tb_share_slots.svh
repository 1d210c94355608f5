// ============================================================================
// tb_share_slots.svh  Slot sequence against the model and ready phases
// ============================================================================

// ============================================================================
// Slots seen at the hand-over
// ============================================================================

// Payload of the two packets that the controller NI can hold, and one flit
// at each end for the edge on which the link count is sampled
localparam int unsigned SlotPayloadTolerance = 2 * 8 + 2;

typedef struct {
  int              owner;
  bit              launched;
  int unsigned     payload;
  longint unsigned at;
} slot_seen_t;

slot_seen_t seen_slots[$];
hw_ref_slot slot_model;

// Slots of the last comparison charged to each cluster: its launches, and
// the slots without a launch that the model gives it, which are counted
// apart, and of them the held slots
int unsigned     compared_slots;
int unsigned     charged_slots[MaxClusters];
int unsigned     unfilled_slots[MaxClusters];
int unsigned     held_slots[MaxClusters];
longint unsigned held_cycles[$];

// Slots of launch log entries first to last - 1. A gap of m slots between
// two launches holds m - 1 slots without a launch, idle or empty. With
// to_last the slots without a launch before entry last are taken too.
function automatic void collect_slots(int unsigned first, int unsigned last, bit to_last);
  longint unsigned gap;
  seen_slots.delete();
  for (int unsigned i = first; i < last + int'(to_last); i++) begin
    if (i > first) begin
      gap = u_link.launch_cycle[i] - u_link.launch_cycle[i-1];
      for (longint unsigned s = 1; s < gap / slot_length; s++) begin
        seen_slots.push_back('{owner: -1, launched: 1'b0, payload: 0,
                               at: u_link.launch_cycle[i-1] + s * slot_length});
      end
    end
    if (i == last) break;
    seen_slots.push_back('{owner: u_link.launch_cluster[i], launched: 1'b1,
                           payload: u_link.launch_data[i] ? u_link.launch_flits[i] - 1 : 0,
                           at: u_link.launch_cycle[i]});
  end
endfunction

// First launch of the cluster after another cluster's, at or after entry from
function automatic int turn_start(int unsigned cluster, int unsigned from);
  for (int unsigned i = (from == 0) ? 1 : from; i < u_link.launch_cluster.size(); i++) begin
    if (u_link.launch_cluster[i] == int'(cluster) && u_link.launch_cluster[i-1] != int'(cluster)) begin
      return int'(i);
    end
  end
  return -1;
endfunction

function automatic string seen_text(int unsigned index);
  if (index >= seen_slots.size()) return "none";
  if (!seen_slots[index].launched) return "no launch";
  return $sformatf("%0d", seen_slots[index].owner);
endfunction

function automatic bit slot_matches(int unsigned index);
  slot_ref_t want;
  want = slot_model.slots[index];
  if (want.owner < 0 || want.idle) return !seen_slots[index].launched;
  if (want.open && !seen_slots[index].launched) return 1'b1;
  return seen_slots[index].launched && seen_slots[index].owner == want.owner &&
         seen_slots[index].payload == want.payload;
endfunction

// ============================================================================
// Comparison with the model
// ============================================================================

// The model of the measured clusters, every one backlogged with 9-flit
// SCAN_DATA packets. A fenced or bound slot of -1 names none.
function automatic void slot_model_new(input int unsigned weights[ShareCount],
                                       input int fenced_slot, input int bound_slot);
  slot_model = new(Clusters, slot_length);
  for (int k = 0; k < ShareCount; k++) begin
    slot_model.set_weight(ShareClusters[k], weights[k]);
    slot_model.set_endless(ShareClusters[k], MaxPacketFlits, 1'b1);
  end
  if (bound_slot >= 0) slot_model.set_bound(ShareClusters[bound_slot], 1'b1);
  if (fenced_slot >= 0) slot_model.add_event(0, ShareClusters[fenced_slot], SLOT_EVENT_FENCE);
endfunction

function automatic int unsigned first_share_cluster();
  int unsigned lowest;
  lowest = ShareClusters[0];
  for (int k = 1; k < ShareCount; k++) begin
    if (ShareClusters[k] < lowest) lowest = ShareClusters[k];
  end
  return lowest;
endfunction

// Launch log entries [from, last) against the model, which starts with
// the first turn of the lowest measured cluster in that range. Entry last
// marks the end of the link's payload count. With fence_entry at 0 or above,
// the stopped cluster is fenced after the choice of that entry's packet.
// The cluster of bound_slot may leave any slot of its turns idle. With
// whole_rounds, entry last starts a turn of that cluster too, and the
// comparison ends with the slot before it.
task automatic compare_slots(input string what, input int unsigned weights[ShareCount],
                             input int unsigned from, input int unsigned last,
                             input int fenced_slot, input int fence_entry,
                             input int bound_slot = -1, input bit whole_rounds = 1'b0);
  int              sync;
  int unsigned     count;
  int unsigned     mismatches;
  int              first_bad;
  int unsigned     model_payload;
  int unsigned     seen_payload;
  longint          link_payload;
  longint          difference;
  int unsigned     turn_min[MaxClusters];
  int unsigned     turn_max[MaxClusters];
  int unsigned     run;
  string           text;

  sync = turn_start(first_share_cluster(), from);
  check(sync >= 0 && last < u_link.launch_cycle.size() && int'(last) > sync,
        $sformatf("%s: no turn of cluster %0d to start the slot comparison (entries %0d to %0d)",
                  what, first_share_cluster(), from, last));
  if (!(sync >= 0 && last < u_link.launch_cycle.size() && int'(last) > sync)) return;

  // Model from the turn start, with the fence placed among its choices
  slot_model_new(weights, (fence_entry >= 0) ? -1 : fenced_slot, bound_slot);
  if (fence_entry >= 0) begin
    slot_model.add_event(longint'(fence_entry - sync + 1), ShareClusters[fenced_slot],
                         SLOT_EVENT_FENCE);
  end
  slot_model.begin_turn(first_share_cluster());
  collect_slots(sync, last, whole_rounds);
  count = seen_slots.size();
  slot_model.run(count);
  check(slot_model.slots.size() >= count,
        $sformatf("%s: the model gave %0d slots for %0d seen", what, slot_model.slots.size(),
                  count));
  if (slot_model.slots.size() < count) count = slot_model.slots.size();

  // Slot by slot, each charged to the model's owner
  mismatches = 0;
  first_bad  = -1;
  compared_slots = count;
  foreach (charged_slots[c]) begin
    charged_slots[c]  = 0;
    unfilled_slots[c] = 0;
    held_slots[c]     = 0;
  end
  held_cycles.delete();
  for (int unsigned s = 0; s < count; s++) begin
    if (!slot_matches(s)) begin
      mismatches++;
      if (first_bad < 0) first_bad = int'(s);
    end
    if (seen_slots[s].launched) begin
      charged_slots[seen_slots[s].owner]++;
    end else if (slot_matches(s) && slot_model.slots[s].owner >= 0) begin
      charged_slots[slot_model.slots[s].owner]++;
      unfilled_slots[slot_model.slots[s].owner]++;
      if (slot_model.slots[s].open) begin
        held_slots[slot_model.slots[s].owner]++;
        held_cycles.push_back(seen_slots[s].at);
      end
    end
  end
  if (first_bad >= 0) begin
    text = "";
    for (int s = first_bad - 4; s < first_bad + 8; s++) begin
      if (s < 0 || s >= int'(count)) continue;
      text = {text, $sformatf(" [%0d at %0d: model %s, seen %s]", s, seen_slots[s].at,
                              slot_model.slot_text(s), seen_text(s))};
    end
    note($sformatf("%s: slots around the first difference:%s", what, text));
  end

  // Payload at the hand-over and on the link. An open slot that was filled
  // has been checked to carry the model's payload.
  model_payload = slot_model.payload_of(0, count);
  for (int unsigned s = 0; s < count; s++) begin
    if (slot_model.slots[s].open && seen_slots[s].launched) begin
      model_payload += slot_model.slots[s].payload;
    end
  end
  seen_payload  = 0;
  for (int unsigned s = 0; s < count; s++) seen_payload += seen_slots[s].payload;
  link_payload = longint'(u_link.launch_link_payload[last]) -
                 longint'(u_link.launch_link_payload[sync]);
  difference   = link_payload - longint'(model_payload);

  // Slots a turn of each measured cluster, the last turn left out as cut
  foreach (turn_min[c]) begin
    turn_min[c] = 0;
    turn_max[c] = 0;
  end
  run = 0;
  for (int unsigned s = 0; s < count; s++) begin
    run++;
    if (s + 1 < count && seen_slots[s+1].launched == seen_slots[s].launched &&
        seen_slots[s+1].owner == seen_slots[s].owner) begin
      continue;
    end
    if (s + 1 < count && seen_slots[s].launched) begin
      if (turn_min[seen_slots[s].owner] == 0 || run < turn_min[seen_slots[s].owner]) begin
        turn_min[seen_slots[s].owner] = run;
      end
      if (run > turn_max[seen_slots[s].owner]) turn_max[seen_slots[s].owner] = run;
    end
    run = 0;
  end
  text = "";
  for (int k = 0; k < ShareCount; k++) begin
    text = {text, $sformatf(" %0d:%0d-%0d(w%0d)", ShareClusters[k],
                            turn_min[ShareClusters[k]], turn_max[ShareClusters[k]], weights[k])};
  end

  $display("MEASURE slot sequence, %s: %0d slots from cycle %0d to %0d against the reference model, %0d differ%s",
           what, count, seen_slots[0].at, seen_slots[count-1].at, mismatches,
           (first_bad >= 0) ? $sformatf(", first at slot %0d", first_bad) : "");
  $display("MEASURE slots a turn, %s:%s", what, text);
  $display("MEASURE slot payload, %s: %0d flits handed over, model %0d, link %0d (difference %0d, tolerance %0d)",
           what, seen_payload, model_payload, link_payload, difference, SlotPayloadTolerance);
  check(mismatches == 0,
        $sformatf("%s: %0d of %0d slots differ from the reference model, first at slot %0d",
                  what, mismatches, count, first_bad));
  check(seen_payload == model_payload,
        $sformatf("%s: %0d payload flits handed over in %0d slots, the model gives %0d", what,
                  seen_payload, count, model_payload));
  check(difference <= longint'(SlotPayloadTolerance) &&
        difference >= -longint'(SlotPayloadTolerance),
        $sformatf("%s: link payload %0d flits over %0d slots, the model gives %0d", what,
                  link_payload, count, model_payload));
endtask

// Index of the stopped cluster's last launch in the log, and the packets of
// its turn launched up to it
function automatic int last_launch_of(int unsigned cluster, output int unsigned turn);
  int last;
  last = -1;
  for (int i = u_link.launch_cluster.size() - 1; i >= 0 && last < 0; i--) begin
    if (u_link.launch_cluster[i] == int'(cluster)) last = i;
  end
  turn = 0;
  for (int i = last; i >= 0 && u_link.launch_cluster[i] == int'(cluster); i--) turn++;
  return last;
endfunction

// Host fence written right after the given take of the cluster's turn. The
// write takes less than a slot, so the fence rises before the next take. The
// monitor dates a take at its choice, a cycle before the take leaves the
// scheduler.
task automatic fence_mid_turn(input int unsigned cluster, input int unsigned packets,
                              output longint unsigned stop_at);
  longint unsigned start;
  start = cycle;
  do @(negedge clk);
  while (!(u_link.take_run_cluster == int'(cluster) && u_link.take_run_length == packets &&
           u_link.take_run_at + 2 >= cycle) && cycle - start < 20_000);
  check(cycle - start < 20_000, $sformatf("no take %0d of a turn of cluster %0d to fence after",
                                          packets, cluster));
  stop_at = cycle;
  host_write(HOST_APB, cl_reg(REG_CL_CTRL, cluster), 32'h2, "host fence in mid-turn");
endtask

// ============================================================================
// One cluster whose packets become ready at every phase of the slot
// ============================================================================

// A lone cluster's credits come back at a fixed distance from its launches,
// which would tie its takes to one phase of the slot. Its chains are ready
// at random in half of the cycles, so each packet's credit, and with it the
// next take, comes at any phase. The cluster is short of credits and holds
// its turn between them, so its held slots sit beside these takes.
localparam int unsigned ReadyCluster = 10;
localparam int unsigned ReadyPercent = 50;

task automatic test_pace_ready_phase();
  share_job_t job;
  bit         ended;
  string      text;
  int unsigned missing;
  logic [31:0] value;

  check(Clusters == MaxClusters, "the slot tests need the large build");
  claim(HOST_APB);
  slot_sweep();
  patterns_init();
  log_init();
  if (!slot_swept) u_link.phase_start();
  job = make_job(ReadyCluster, 2);
  start_job(job);
  cluster_op(ReadyCluster, CL_OP_SCAN_READY, ReadyPercent);
  wait_job_end(job, 400_000, ended);
  if (ended) check_job_end(job, STATUS_OK, "ready phases");
  report_slips("ready phases", !slot_swept);
  host_read(HOST_APB, SlotIdleAddr, value, "SLOT_IDLE");
  check(value != '0, "no held slot was placed, so none was judged beside the takes");
  if (slot_swept) begin
    release_lock(HOST_APB);
    return;
  end
  u_link.phase_on = 1'b0;

  // Every phase reached by a take that found the lane idle
  missing = 0;
  text    = "";
  for (int p = 0; p < int'(slot_length); p++) begin
    text = {text, $sformatf(" %0d:%0d/%0d", p, u_link.idle_take_phases[p], u_link.take_phases[p])};
    if (u_link.idle_take_phases[p] == 0) missing++;
  end
  $display("MEASURE takes by phase of the slot (lane idle/all):%s", text);
  text = "";
  foreach (u_link.launch_delays[d]) begin
    if (u_link.launch_delays[d] != 0) text = {text, $sformatf(" %0d:%0d", d, u_link.launch_delays[d])};
  end
  $display("MEASURE cycles from a take with the lane idle to its launch:%s", text);
  $display("MEASURE launches on the grid from reset: %0d of %0d at phase 0, %0d launched after their slot",
           u_link.phase_launches - u_link.off_phase, u_link.phase_launches,
           u_link.late_launches);
  check(missing == 0, $sformatf("%0d phases of the slot had no take with the lane idle", missing));
  check(u_link.phase_launches > 0 && u_link.off_phase == 0,
        $sformatf("%0d of %0d launches off the grid from reset", u_link.off_phase,
                  u_link.phase_launches));
  check(u_link.late_launches == 0,
        $sformatf("%0d packets taken 4 or more cycles before a slot launched after it",
                  u_link.late_launches));
  release_lock(HOST_APB);
endtask
