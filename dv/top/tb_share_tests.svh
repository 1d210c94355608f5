// ============================================================================
// tb_share_tests.svh  Weighted sharing and isolation measurements
// ============================================================================

// ============================================================================
// Measured set-up
// ============================================================================

localparam int unsigned ShareCount = 8;

// Eight clusters spread over the mesh, the farthest ones among the heaviest
localparam int unsigned ShareClusters[ShareCount] = '{0, 5, 10, 15, 3, 6, 9, 12};
localparam int unsigned ShareWeights[ShareCount]  = '{1, 2, 3, 4, 1, 2, 3, 4};
localparam int unsigned TurnedWeights[ShareCount] = '{4, 3, 2, 1, 4, 3, 2, 1};

// The second job carries the capture fault
localparam int unsigned FaultySlot = 1;

// Share, rate and fence targets
localparam longint unsigned FairWindow    = 200_000;
localparam real             ShareLimit    = 0.03;
localparam real             RateLimit     = 0.02;
localparam longint unsigned FenceLimit    = 2048;
localparam int unsigned     ReadsInFlight = 16;

// Slot grid registers and their limits
localparam logic [RegAddrWidth-1:0] SlotCtrlAddr   = 12'h11C;
localparam logic [RegAddrWidth-1:0] SlotStatusAddr = 12'h120;
localparam logic [RegAddrWidth-1:0] SlotIdleAddr   = 12'h124;
localparam int unsigned             SlotReset      = 13;
localparam int unsigned             SlotMin        = 9;
localparam int unsigned             SlotMax        = 15;

// Warm-up: every measured cluster has had this many SCAN_DATA packets
localparam int unsigned     WarmPackets = 16;
localparam longint unsigned WarmCycles  = 2_000;

typedef longint unsigned link_counts_t[MaxClusters];
typedef longint unsigned gap_counts_t[LinkGapBins+1];

typedef struct {
  gap_counts_t     gaps;
  gap_counts_t     stalls;
  link_counts_t    flits;
  link_counts_t    payload;
  link_counts_t    packets;
  int unsigned     setups;
  longint unsigned busy;
  longint unsigned idle;
  longint unsigned sendable;
  longint unsigned starved;
  longint unsigned at;
} link_sample_t;

share_job_t share_jobs[ShareCount];

// ============================================================================
// Slot grid
// ============================================================================

// Slot length in force. A length given with +SLOT=<cycles> is written before
// the jobs start, and the test then prints its figures without judging those
// whose limits hold only at the reset length.
int unsigned slot_length;
int unsigned slot_request;
bit          slot_swept;

task automatic slot_init();
  slot_length  = SlotReset;
  slot_request = 0;
  slot_swept   = $value$plusargs("SLOT=%d", slot_request) && slot_request != 0;
endtask

// Slot length at reset, read from SLOT_CTRL, sets the monitor's grid
task automatic slot_start();
  logic [31:0] value;
  host_read(HOST_APB, SlotCtrlAddr, value, "SLOT_CTRL");
  if (value[3:0] >= SlotMin) slot_length = value[3:0];
  u_link.slot_change(slot_length);
  u_link.grid_restart();
endtask

task automatic read_slot_status(output int unsigned slips, output int unsigned length);
  logic [31:0] value;
  host_read(HOST_APB, SlotStatusAddr, value, "SLOT_STATUS");
  slips  = value[15:0];
  length = value[19:16];
  check(value[31:20] == '0, $sformatf("SLOT_STATUS %08h, bits [31:20] not zero", value));
endtask

// An accepted write: the grid takes the new length and the count restarts
task automatic write_slot(input int unsigned length);
  logic [31:0] value;
  host_write(HOST_APB, SlotCtrlAddr, 32'(length), "SLOT_CTRL");
  u_link.slot_change(length);
  slot_length = length;
  host_read(HOST_APB, SlotCtrlAddr, value, "SLOT_CTRL");
  check(value == 32'(length), $sformatf("SLOT_CTRL reads %08h after writing %0d", value, length));
endtask

// Slips counted by the scheduler against launches off the monitor's grid.
// A launch off the grid has slipped, so the count is never below the
// monitor's. Where none may slip, both must be zero.
// The register is sampled some cycles into the read, and the launches that
// slip meanwhile are not in it, so the count is held against the monitor's
// figure from before the read.
task automatic report_slips(input string what, input bit none_allowed);
  int unsigned     slips;
  int unsigned     length;
  longint unsigned off_grid_before;
  string           text;
  off_grid_before = u_link.off_grid;
  read_slot_status(slips, length);
  text = "";
  foreach (u_link.off_grid_at[i]) text = {text, $sformatf(" %0d", u_link.off_grid_at[i])};
  if (text != "") note($sformatf("launches off the grid at cycles%s", text));
  $display("MEASURE slips = %0d at S = %0d (SLOT_STATUS), %0d of %0d launches off the grid (%0d before the read), launch gaps %0d to %0d, %s",
           slips, slot_length, u_link.off_grid, u_link.launches, off_grid_before,
           u_link.min_launch_gap, u_link.max_launch_gap, what);
  check(length == slot_length, $sformatf("%s: SLOT_STATUS shows a last slot of %0d cycles, S is %0d",
                                         what, length, slot_length));
  check(slips >= off_grid_before,
        $sformatf("%s: %0d slips counted, %0d launches off the grid before the read", what, slips,
                  off_grid_before));
  if (none_allowed) begin
    check(slips == 0 && u_link.off_grid == 0,
          $sformatf("%s: %0d slips counted and %0d launches off the grid at S = %0d", what, slips,
                    u_link.off_grid, slot_length));
  end
  report_held(what);
endtask

// Held slots of classes short of a credit or answer room
task automatic report_held(input string what);
  logic [31:0] value;
  host_read(HOST_APB, SlotIdleAddr, value, "SLOT_IDLE");
  $display("MEASURE held slots = %0d at S = %0d (SLOT_IDLE), %s", value[15:0], slot_length, what);
  check(value[31:16] == '0, $sformatf("%s: SLOT_IDLE %08h, bits [31:16] not zero", what, value));
endtask

// The swept length, written before any job
task automatic slot_sweep();
  if (!slot_swept) return;
  check(slot_request >= SlotMin && slot_request <= SlotMax,
        $sformatf("+SLOT=%0d outside %0d to %0d", slot_request, SlotMin, SlotMax));
  write_slot(slot_request);
  u_link.grid_restart();
  $display("MEASURE slot length S = %0d (reset value %0d), figures measured and not judged",
           slot_length, SlotReset);
endtask

// Counts of the link monitor between clock edges
task automatic sample_link(output link_sample_t sample);
  @(negedge clk);

  // SCAN flits alone, so host reads of a cluster do not count in its share
  foreach (sample.flits[c]) sample.flits[c] = u_link.flits[c] - u_link.ctrl_flits[c];
  sample.payload   = u_link.payload;
  foreach (sample.packets[c]) sample.packets[c] = u_link.data_packets[c];
  sample.setups    = 0;
  foreach (u_link.setups[c]) sample.setups += u_link.setups[c];
  sample.gaps      = u_link.gaps;
  sample.stalls    = u_link.stalls;
  sample.busy      = u_link.busy_cycles;
  sample.idle      = u_link.idle_cycles;
  sample.sendable  = u_link.idle_sendable;
  sample.starved   = u_link.idle_credit_stall;
  sample.at        = cycle;
endtask

function automatic real ratio(longint unsigned part, longint unsigned whole);
  return (whole == 0) ? 0.0 : real'(part) / real'(whole);
endfunction

function automatic real relative(real value, real target);
  real difference;
  difference = value - target;
  if (difference < 0.0) difference = -difference;
  return (target == 0.0) ? 0.0 : difference / target;
endfunction

// Patterns that keep a cluster backlogged for the given flits at full link
// rate, at least two and at most the pattern block
function automatic int unsigned patterns_for(real flits);
  real         windows;
  int unsigned patterns;
  windows  = flits * 1.15 / (real'(ShareLength) * 9.0 / 8.0);
  patterns = int'(windows) + 1;
  if (patterns < 2) patterns = 2;
  if (patterns > SharePatterns) patterns = SharePatterns;
  return patterns;
endfunction

// Weights, log ring, one job for each measured cluster and the warm-up
task automatic start_share(input int unsigned weights[ShareCount],
                           input int unsigned patterns[ShareCount]);
  int unsigned     ready;
  longint unsigned start;
  logic [31:0]     value;

  check(Clusters == MaxClusters, "the sharing tests need the large build");
  claim(HOST_APB);
  slot_sweep();
  patterns_init();
  log_init();
  for (int k = 0; k < ShareCount; k++) set_weight(ShareClusters[k], weights[k]);
  for (int k = 0; k < ShareCount; k++) begin
    share_jobs[k] = make_job(ShareClusters[k], patterns[k], k == FaultySlot);
    chains_for(share_jobs[k]);
  end
  cluster_settle();
  for (int k = 0; k < ShareCount; k++) ring_init(ShareClusters[k]);
  for (int k = 0; k < ShareCount; k++) post_job(share_jobs[k]);

  // Every job admitted and streaming
  start = cycle;
  do begin
    repeat (100) @(posedge clk);
    ready = 0;
    for (int k = 0; k < ShareCount; k++) begin
      if (u_link.data_packets[ShareClusters[k]] >= WarmPackets) ready++;
    end
  end while (ready < ShareCount && cycle - start < 100_000);
  check(ready == ShareCount, $sformatf("%0d of %0d clusters streaming %0d cycles after the jobs",
                                       ready, ShareCount, cycle - start));
  host_read(HOST_APB, REG_JOB_STATUS, value, "JOB_STATUS");
  check(value[12:0] == 13'(ShareCount * JobCost) && value[20:16] == 5'(ShareCount) &&
        value[28:24] == 0, $sformatf("JOB_STATUS %08h, expected %0d jobs admitted of cost %0d",
                                     value, ShareCount, ShareCount * JobCost));
  repeat (WarmCycles) @(posedge clk);
  note($sformatf("warm-up done at cycle %0d", cycle));
endtask

// Shares of the flits to the measured clusters against weight over sum
task automatic check_shares(input string what, input link_sample_t first,
                            input link_sample_t last, input int unsigned weights[ShareCount],
                            input bit judged = 1'b1);
  longint unsigned counts[ShareCount];
  longint unsigned total;
  int unsigned     weight_sum;
  real             share;
  real             target;
  real             error;
  total      = 0;
  weight_sum = 0;
  for (int k = 0; k < ShareCount; k++) begin
    counts[k] = last.flits[ShareClusters[k]] - first.flits[ShareClusters[k]];
    total += counts[k];
    weight_sum += weights[k];
  end
  note($sformatf("%s: %0d flits to the measured clusters in %0d cycles", what, total,
                 last.at - first.at));
  for (int k = 0; k < ShareCount; k++) begin
    share  = ratio(counts[k], total);
    target = real'(weights[k]) / real'(weight_sum);
    error  = relative(share, target);
    $display("MEASURE share cluster %0d = %.4f target %.4f error %.1f%% (limit %.0f%%) weight %0d, %s",
             ShareClusters[k], share, target, 100.0 * error, 100.0 * ShareLimit, weights[k],
             what);
    if (!judged) continue;
    check(error <= ShareLimit, $sformatf("%s: cluster %0d share %.4f, target %.4f, error %.1f%%",
                                         what, ShareClusters[k], share, target, 100.0 * error));
  end
endtask

// Link use over a window, and where the idle cycles fell
task automatic report_link(input string what, input link_sample_t first,
                           input link_sample_t last);
  longint unsigned cycles;
  cycles = last.at - first.at;
  $display("MEASURE link utilisation = %.4f flits per cycle over %0d cycles, %s",
           ratio(last.busy - first.busy, cycles), cycles, what);
  $display("MEASURE idle link cycles = %0d of %0d: %0d with an open packet's VC out of credit, %0d with some SCAN VC free to send, %s",
           last.idle - first.idle, cycles, last.starved - first.starved,
           last.sendable - first.sendable, what);
  gap_text(first, last);
endtask

// SCAN payload over a window in which every measured cluster is backlogged
// with SCAN_DATA packets: 8 payload flits in every slot. The window may cut
// one packet of each cluster at each end, which is the tolerance.
task automatic check_payload(input string what, input link_sample_t first,
                             input link_sample_t last);
  longint unsigned cycles;
  longint unsigned payload;
  longint          expected;
  longint          difference;
  longint          tolerance;
  cycles  = last.at - first.at;
  payload = 0;
  foreach (last.payload[c]) payload += last.payload[c] - first.payload[c];
  expected   = longint'(real'(cycles) * 8.0 / real'(slot_length));
  difference = longint'(payload) - expected;
  tolerance  = 2 * 8 * ShareCount;
  report_link(what, first, last);
  $display("MEASURE scan payload rate = %.4f target %.4f (8 flits every %0d cycles), %0d flits against %0d, tolerance %0d, %s",
           ratio(payload, cycles), 8.0 / real'(slot_length), slot_length, payload, expected,
           tolerance, what);
  if (slot_swept) return;
  check(difference <= tolerance && difference >= -tolerance,
        $sformatf("%s: %0d SCAN payload flits in %0d cycles, 8 every %0d cycles gives %0d", what,
                  payload, cycles, slot_length, expected));
endtask

// Idle cycles from each tail to the next head, as a histogram
task automatic gap_text(input link_sample_t first, input link_sample_t last);
  string           text;
  longint unsigned heads;
  longint unsigned idle;
  heads = 0;
  idle  = 0;
  text  = "";
  foreach (last.gaps[g]) begin
    heads += last.gaps[g] - first.gaps[g];
    idle += (last.gaps[g] - first.gaps[g]) * g;
    if (last.gaps[g] != first.gaps[g]) begin
      text = {text, $sformatf(" %0d:%0d", g, last.gaps[g] - first.gaps[g])};
      if (g == LinkGapBins) text = {text, " or longer"};
    end
  end
  $display("MEASURE packet gaps: %0d heads, mean %.2f idle cycles after the previous tail, by length%s",
           heads, ratio(idle, heads), text);
  heads = 0;
  idle  = 0;
  text  = "";
  foreach (last.stalls[g]) begin
    heads += last.stalls[g] - first.stalls[g];
    idle += (last.stalls[g] - first.stalls[g]) * g;
    if (last.stalls[g] != first.stalls[g]) begin
      text = {text, $sformatf(" %0d:%0d", g, last.stalls[g] - first.stalls[g])};
      if (g == LinkGapBins) text = {text, " or longer"};
    end
  end
  $display("MEASURE packet stalls: %0d tails, mean %.2f idle cycles between head and tail, by length%s",
           heads, ratio(idle, heads), text);
endtask

// Every measured job still running at the end of a window, but the one of
// a fenced slot
task automatic check_backlogged(input string what, input link_sample_t first,
                                input link_sample_t last, input int skip = -1);
  job_end_t image;
  check(last.setups == first.setups, $sformatf("%s: %0d SCAN_SETUP packets in the window", what,
                                               last.setups - first.setups));
  for (int k = 0; k < ShareCount; k++) begin
    if (k == skip) continue;
    read_job_end(share_jobs[k], image);
    check(!image.done, $sformatf("%s: cluster %0d job ended inside the window", what,
                                 ShareClusters[k]));
  end
endtask

// Most reads in flight, from the memory model and PDMA_STATUS
task automatic check_reads_in_flight();
  logic [31:0] value;
  host_read(HOST_APB, REG_PDMA_STATUS, value, "PDMA_STATUS");
  $display("MEASURE reads_outstanding_max = %0d (target %0d), PDMA_STATUS most reads %0d",
           u_harness.u_mem.reads_outstanding_max, ReadsInFlight, value[12:8]);
  check(u_harness.u_mem.reads_outstanding_max == ReadsInFlight && value[12:8] == 5'(ReadsInFlight),
        $sformatf("most reads in flight %0d in memory, %0d in PDMA_STATUS, expected %0d",
                  u_harness.u_mem.reads_outstanding_max, value[12:8], ReadsInFlight));
endtask

// Every job ends with its expected status, then credits and fences are quiet
task automatic finish_share(input longint unsigned limit, input int skip = -1,
                            input status_e skip_status = STATUS_FENCED);
  bit ended;
  for (int k = 0; k < ShareCount; k++) begin
    wait_job_end(share_jobs[k], limit, ended);
    if (!ended) continue;
    check_job_end(share_jobs[k], (k == skip) ? skip_status : STATUS_OK, "share job");
  end
  check_fault_log(share_jobs[FaultySlot], 1);
  note($sformatf("all measured jobs ended by cycle %0d", cycle));
endtask

// ============================================================================
// Shares of eight clusters over 200,000 cycles
// ============================================================================

task automatic test_share_fair();
  int unsigned  patterns[ShareCount];
  link_sample_t first;
  link_sample_t last;
  logic [31:0]  value;

  // Each job outlasts the window at full link rate, and all end together
  for (int k = 0; k < ShareCount; k++) begin
    patterns[k] = 5 * ShareWeights[k] - 1;
  end
  start_share(ShareWeights, patterns);

  sample_link(first);
  u_link.log_start();
  repeat (FairWindow) @(posedge clk);
  sample_link(last);
  u_link.log_on = 1'b0;
  check_shares("fair", first, last, ShareWeights);
  check_payload("fair", first, last);
  compare_slots("fair", ShareWeights, 0, u_link.launch_cycle.size() - 1, -1, -1);
  check_backlogged("fair", first, last);
  check_reads_in_flight();
  report_slips("fair", !slot_swept);

  finish_share(600_000);
  host_read(HOST_APB, REG_FENCE_STATUS, value, "FENCE_STATUS");
  check(value == 0, $sformatf("FENCE_STATUS %08h after the fair run", value));
  host_read(HOST_APB, REG_IRQ_STATUS, value, "IRQ_STATUS");
  check(value[IRQ_FENCE] == 1'b0, $sformatf("fence interrupt set, IRQ_STATUS %08h", value));
  for (int k = 0; k < ShareCount; k++) begin
    check(fence_rises[ShareClusters[k]] == 0, $sformatf("cluster %0d was fenced",
                                                         ShareClusters[k]));
  end
  release_lock(HOST_APB);
endtask

// ============================================================================
// Register reads beside the measurement
// ============================================================================

// With +POLL=<cycles> a host reads NI_ID of a running cluster at that period
// through the completion queue, so CTRL packets share the link with the
// SCAN stream. Every read is matched to its answer by tag.
localparam logic [TagWidth-1:0]     ReadTag        = 8'hC0;
localparam int unsigned             ReadTags       = 64;
localparam logic [RegAddrWidth-1:0] HostWeightAddr = 12'h10C;

int unsigned     poll_period;
bit              poll_run;
bit              poll_busy;
int unsigned     poll_sent;
int unsigned     poll_answered;
longint unsigned poll_bound;
longint unsigned poll_longest;
longint unsigned poll_commit_at[int];

// Completion entries, each one the single answer of an outstanding read
task automatic poll_answers(input int unsigned cluster, input longint unsigned allowed);
  logic [31:0]     value;
  logic [31:0]     info;
  logic [31:0]     data;
  logic [31:0]     id;
  cq_info_t        decoded;
  int              tag;
  longint unsigned latency;
  id = ni_id_value(cluster);
  host_read(HOST_APB, REG_CQ_STATUS, value, "CQ_STATUS");
  for (int i = 0; i < int'(value[5:0]); i++) begin
    host_read(HOST_APB, REG_CQ_INFO, info, "CQ_INFO");
    host_read(HOST_APB, REG_CQ_FIELDS, data, "CQ_FIELDS");
    host_write(HOST_APB, REG_CQ_POP, 32'h0, "CQ_POP");
    decoded = info;
    tag     = int'(decoded.tag);
    if (!poll_commit_at.exists(tag)) begin
      fail($sformatf("completion entry info %08h fields %08h answers no outstanding read of cluster %0d",
                     info, data, cluster));
      continue;
    end
    latency = cycle - poll_commit_at[tag];
    poll_commit_at.delete(tag);
    poll_answered++;
    if (latency > poll_longest) poll_longest = latency;
    check(decoded.mtype == MSG_RD_DATA && decoded.cluster == ClusterWidth'(cluster) &&
          data[11:0] == id[11:0],
          $sformatf("register read of cluster %0d answered info %08h fields %08h", cluster,
                    info, data));
    check(latency <= allowed, $sformatf("read tag %02h of cluster %0d answered %0d cycles after its commit, bound %0d",
                                        tag, cluster, latency, allowed));
  end
endtask

task automatic poll_reads(input int unsigned cluster);
  reg_cmd_fields_t     fields;
  logic [63:0]         head;
  logic [31:0]         value;
  inj_commit_t         commit;
  logic [TagWidth-1:0] tag;
  longint unsigned     next;
  poll_busy = 1'b1;
  next      = cycle;
  while (poll_run) begin
    while (cycle < next && poll_run) @(posedge clk);
    next += poll_period;
    host_read(HOST_APB, REG_INJ_STATUS, value, "INJ_STATUS");
    if (!value[0]) begin
      tag         = ReadTag + TagWidth'(poll_sent % ReadTags);
      fields      = '0;
      fields.addr = cluster_reg(UNIT_REGS, CREG_NI_ID);
      head        = path.head_word(cluster, MSG_REG_RD, 1, tag, fields);
      commit        = '0;
      commit.length = 4'd1;
      commit.vnet   = VNET_CTRL;
      if (poll_commit_at.exists(int'(tag))) begin
        fail($sformatf("read tag %02h of cluster %0d, committed at cycle %0d, unanswered %0d reads later",
                       tag, cluster, poll_commit_at[int'(tag)], ReadTags));
      end
      host_write(HOST_APB, REG_INJ_DATA, head[31:0], "INJ_DATA[0]");
      host_write(HOST_APB, REG_INJ_DATA + 4, head[63:32], "INJ_DATA[1]");
      host_write(HOST_APB, REG_INJ_COMMIT, 32'(commit), "INJ_COMMIT");
      poll_commit_at[int'(tag)] = cycle;
      poll_sent++;
    end

    // The queue is visited once a period, so an answer can be seen a period late
    poll_answers(cluster, poll_bound + poll_period);
  end
  poll_busy = 1'b0;
endtask

task automatic poll_start(input int unsigned cluster);
  logic [31:0] timeout;
  logic [31:0] host_weight;
  int unsigned weights;
  poll_sent     = 0;
  poll_answered = 0;
  poll_longest  = 0;
  poll_busy     = 1'b0;
  poll_commit_at.delete();
  poll_run      = $value$plusargs("POLL=%d", poll_period) && poll_period != 0;
  if (!poll_run) return;

  // Answer bound. A chosen read is answered within PROGRESS_TIMEOUT or its
  // cluster is fenced, and a second read waits for the first one's answer
  // and then for the host class's turn, at most a round of slots.
  host_read(HOST_APB, REG_PROGRESS_TIMEOUT, timeout, "PROGRESS_TIMEOUT");
  host_read(HOST_APB, HostWeightAddr, host_weight, "HOST_WEIGHT");
  weights = int'(host_weight[3:0]);
  for (int k = 0; k < ShareCount; k++) weights += ShareWeights[k];
  poll_bound = 2 * longint'(timeout[15:0]) + longint'(weights) * SlotMax;

  $display("MEASURE host reads of cluster %0d every %0d cycles beside the SCAN stream, answer bound %0d cycles",
           cluster, poll_period, poll_bound);
  fork
    poll_reads(cluster);
  join_none
endtask

// Reads still in flight when polling stops get the bound to be answered
task automatic poll_stop(input int unsigned cluster);
  longint unsigned stop_at;
  int unsigned     in_flight;
  if (!poll_run) return;
  poll_run = 1'b0;
  wait (!poll_busy);
  stop_at   = cycle;
  in_flight = poll_commit_at.num();
  while (poll_commit_at.num() != 0 && cycle - stop_at <= poll_bound) begin
    poll_answers(cluster, poll_bound + poll_period);
    repeat (8) @(posedge clk);
  end
  $display("MEASURE host reads: %0d sent, %0d answered exactly once, %0d in flight at the stop, %0d unanswered %0d cycles after it, longest answer %0d cycles (bound %0d)",
           poll_sent, poll_answered, in_flight, poll_commit_at.num(), cycle - stop_at,
           poll_longest, poll_bound);
  check(poll_sent > 0, "no host read sent");
  foreach (poll_commit_at[tag]) begin
    fail($sformatf("read tag %02h of cluster %0d committed at cycle %0d has no answer at cycle %0d",
                   tag, cluster, poll_commit_at[tag], cycle));
  end
  check(poll_answered == poll_sent && poll_commit_at.num() == 0,
        $sformatf("host reads: %0d sent, %0d answered", poll_sent, poll_answered));
endtask

// ============================================================================
// Packets of a cluster open at its fence
// ============================================================================

int unsigned     open_handed;
longint unsigned open_in_mesh;
int unsigned     open_arriving;
longint unsigned open_at;
bit              open_seen;
bit              open_done;

// SCAN packets of the cluster handed to the controller NI or launched, whose
// tail has not yet reached the cluster's port
function automatic void count_open(int unsigned cluster);
  open_handed = 0;
  foreach (u_link.handed_head[i]) begin
    if (u_link.cluster_of_head(head_t'(u_link.handed_head[i].payload)) == int'(cluster)) begin
      open_handed++;
    end
  end
  open_in_mesh  = u_link.scan_sent[cluster] - u_link.scan_arrived[cluster];
  open_arriving = 0;
  for (int v = 0; v < int'(NumVcs); v++) begin
    if (u_link.arrival_key[cluster][v] >= 0) open_arriving++;
  end
endfunction

// Taken at the falling edge after the fence level is first seen high
task automatic watch_open(input int unsigned cluster, input int unsigned rises);
  longint unsigned start;
  start = cycle;
  do @(negedge clk);
  while (fence_rises[cluster] == rises && cycle - start < 40_000);
  open_seen = (fence_rises[cluster] != rises);
  open_at   = cycle;
  count_open(cluster);
  open_done = 1'b1;
endtask

task automatic open_watch_start(input int unsigned cluster);
  open_seen = 1'b0;
  open_done = 1'b0;
  fork
    watch_open(cluster, fence_rises[cluster]);
  join_none
endtask

task automatic check_open_at_fence(input int unsigned cluster);
  wait (open_done);
  $display("MEASURE open at the fence: cluster %0d at cycle %0d, %0d SCAN packets in the controller NI, %0d in the mesh, %0d arriving at its port",
           cluster, open_at, open_handed, open_in_mesh, open_arriving);
  check(open_seen, $sformatf("fence of cluster %0d not seen within 40,000 cycles", cluster));
  check(open_handed + open_in_mesh + open_arriving > 0,
        $sformatf("no SCAN packet of cluster %0d open in the NI or mesh when its fence rose at cycle %0d",
                  cluster, open_at));
endtask

// ============================================================================
// One cluster stops accepting
// ============================================================================

task automatic test_share_isolation();
  int unsigned     patterns[ShareCount];
  int unsigned     stopped_slot;
  int unsigned     stopped;
  int unsigned     rises;
  longint unsigned window;
  longint unsigned stop_at;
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
  bit              mid_turn;
  int unsigned     mid_packets;
  int unsigned     before_end;
  int unsigned     after_begin;
  int              fence_entry;
  int unsigned     fenced_turn;
  bit              slow;
  int unsigned     slow_percent;

  // The heaviest cluster stops, and its share becomes idle link time. With
  // +MID_TURN=<packets> the host fences it after that many packets of its
  // turn instead. With +SLOW=<percent> its chains are ready only in that
  // share of the cycles, so its credits cover part of each turn and it holds
  // the rest. Its share is then printed and not judged, and the model takes
  // it as bound in the window before the stop.
  stopped_slot = 3;
  stopped      = ShareClusters[stopped_slot];
  mid_turn     = $value$plusargs("MID_TURN=%d", mid_packets) && mid_packets != 0;
  slow         = $value$plusargs("SLOW=%d", slow_percent) && slow_percent != 0;
  if (!$value$plusargs("WINDOW=%d", window)) window = 100_000;
  for (int k = 0; k < ShareCount; k++) begin
    patterns[k] = patterns_for(real'(ShareWeights[k]) / 20.0 * real'(2 * window + 6_000));
  end
  start_share(ShareWeights, patterns);
  if (slow) cluster_op(stopped, CL_OP_SCAN_READY, slow_percent);
  host_write(HOST_APB, REG_IRQ_ENABLE, 32'(1 << IRQ_FENCE), "IRQ_ENABLE");
  poll_start(ShareClusters[0]);

  sample_link(first);
  u_link.log_start();
  repeat (window) @(posedge clk);
  sample_link(middle);
  before_end = u_link.launch_cycle.size();
  check_shares("before the stop", first, middle, ShareWeights, !slow);
  report_link("before the stop", first, middle);

  // The stop: chains held not ready from the next edge, or the host's fence
  rises = irq_rises;
  if (mid_turn) begin
    open_watch_start(stopped);
    fence_mid_turn(stopped, mid_packets, stop_at);
    note($sformatf("cluster %0d fenced by the host from cycle %0d", stopped, stop_at));
  end else begin
    // The hold's cycle is read once the harness has applied it, which can
    // come after this process in the same falling edge
    stop_at = u_harness.hold_cycle[stopped];
    cluster_op(stopped, CL_OP_SCAN_HOLD, 1);
    do @(negedge clk);
    while (u_harness.hold_cycle[stopped] == stop_at);
    stop_at = u_harness.hold_cycle[stopped];
    note($sformatf("cluster %0d stops accepting at cycle %0d", stopped, stop_at));
  end
  wait_fence_irq(rises, 20_000, seen);
  check(seen, $sformatf("cluster %0d not fenced 20,000 cycles after it stopped", stopped));
  fence_time = irq_rise - stop_at;
  $display("MEASURE fence time cluster %0d = %0d cycles target %0d (stop to interrupt bit 1), drain started after %0d",
           stopped, fence_time, FenceLimit, fence_rise[stopped] - stop_at);
  check(fence_time <= FenceLimit, $sformatf("cluster %0d fenced %0d cycles after it stopped",
                                            stopped, fence_time));
  if (mid_turn) check_open_at_fence(stopped);

  // Rates of the others over an equal window from the fence on
  sample_link(after);
  after_begin = u_link.launch_cycle.size();
  repeat (window) @(posedge clk);
  sample_link(last);
  u_link.log_on = 1'b0;
  report_link("after the fence", after, last);
  worst = 0.0;
  for (int k = 0; k < ShareCount; k++) begin
    if (k == stopped_slot) continue;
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
  $display("MEASURE worst rate change = %.2f%% at S = %0d (limit %.0f%%)", 100.0 * worst,
           slot_length, 100.0 * RateLimit);
  report_slips("isolation", !slot_swept);

  // Slot sequence: the two windows apart, or through the fence in mid-turn
  if (mid_turn) begin
    fence_entry = last_launch_of(stopped, fenced_turn);
    $display("MEASURE fence in mid-turn: cluster %0d fenced after %0d of the %0d packets of its turn",
             stopped, fenced_turn, ShareWeights[stopped_slot]);
    check(fenced_turn >= 1 && fenced_turn < ShareWeights[stopped_slot],
          $sformatf("cluster %0d fenced after %0d packets of its turn, not in mid-turn", stopped,
                    fenced_turn));
    check(u_link.last_take[stopped] < fence_rise[stopped],
          $sformatf("cluster %0d packet taken at cycle %0d, its fence rose at %0d", stopped,
                    u_link.last_take[stopped], fence_rise[stopped]));
    compare_slots("through the fence", ShareWeights, 0, u_link.launch_cycle.size() - 1,
                  stopped_slot, fence_entry);
  end else begin
    compare_slots("before the stop", ShareWeights, 0, before_end - 1, -1, -1,
                  slow ? int'(stopped_slot) : -1);
    compare_slots("after the fence", ShareWeights, after_begin, u_link.launch_cycle.size() - 1,
                  stopped_slot, -1);
  end
  poll_stop(ShareClusters[0]);
  check(last.flits[stopped] - after.flits[stopped] == 0,
        $sformatf("%0d flits sent to fenced cluster %0d", last.flits[stopped] -
                  after.flits[stopped], stopped));
  if (mid_turn) check_fenced(stopped, CauseHost, '0, "cluster fenced in mid-turn");
  else check_fenced(stopped, CauseProgress, 4'(1 << UNIT_SCAN), "stopped cluster");
  check_credits_home(stopped, 1'b1, "stopped cluster");
  clear_fence_irq();

  finish_share(800_000, stopped_slot, STATUS_FENCED);
  release_lock(HOST_APB);
endtask

// ============================================================================
// Weights changed while traffic runs
// ============================================================================

task automatic test_share_weights();
  int unsigned     patterns[ShareCount];
  link_sample_t    first;
  link_sample_t    middle;
  link_sample_t    second;
  link_sample_t    last;
  longint unsigned first_window;
  longint unsigned second_window;
  real             flits;

  first_window  = 50_000;
  second_window = 100_000;
  for (int k = 0; k < ShareCount; k++) begin
    flits = real'(ShareWeights[k]) / 20.0 * real'(first_window + 6_000) +
            real'(TurnedWeights[k]) / 20.0 * real'(second_window + 2_000);
    patterns[k] = patterns_for(flits);
  end
  start_share(ShareWeights, patterns);

  sample_link(first);
  repeat (first_window) @(posedge clk);
  sample_link(middle);
  check_shares("first weights", first, middle, ShareWeights);

  // New weights take effect at each class's next quantum
  for (int k = 0; k < ShareCount; k++) set_weight(ShareClusters[k], TurnedWeights[k]);
  repeat (2_000) @(posedge clk);
  sample_link(second);
  repeat (second_window) @(posedge clk);
  sample_link(last);
  check_shares("turned weights", second, last, TurnedWeights);
  check_backlogged("turned weights", second, last);
  report_slips("weights", !slot_swept);

  finish_share(800_000);
  release_lock(HOST_APB);
endtask
