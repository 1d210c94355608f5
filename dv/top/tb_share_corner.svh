// ============================================================================
// tb_share_corner.svh  Answer allowance corners against the exact model
// ============================================================================

// ============================================================================
// Set-up
// ============================================================================

// Clusters 0 to 3 at weights 1 to 4 unless a test sets its own, behind the
// 100-cycle memory, with chains of each cluster's own length
localparam int unsigned     CornerCount   = 4;
localparam longint unsigned CornerWarm    = 3_000;
localparam logic [31:0]     BlockSpacing  = 32'h0010_0000;

// Patterns a unit of weight for each chain length, so that every job
// outlasts its test
function automatic int unsigned corner_patterns(int unsigned cells);
  case (cells)
    1:       return 1_600;
    2:       return 800;
    3:       return 540;
    default: return 200;
  endcase
endfunction

// Pattern blocks are written by a process of their own, as the memory
// calls are
hw_ref_scan  block_run;
logic [31:0] block_base;
int unsigned block_calls = 0;
int unsigned block_returns = 0;

initial begin : block_process
  forever begin
    wait (block_calls != block_returns);
    for (int unsigned i = 0; i < block_run.total_slices(); i++) begin
      u_harness.u_mem.write64(block_base + 32'(8 * i), 64'(block_run.slice(i)));
    end
    block_returns++;
  end
end

// One block for each chain length, long enough for the longest job on it,
// placed BlockSpacing apart from PatternBase
task automatic corner_blocks(input int unsigned cells[MaxClusters],
                             input int unsigned patterns[MaxClusters], output logic [31:0] bases[MaxClusters]);
  int unsigned longest;
  int unsigned ticket;
  int unsigned blocks;
  blocks = 0;
  for (int unsigned c = 0; c < CornerCount; c++) begin
    bases[c] = '0;
    for (int unsigned d = 0; d < c; d++) if (cells[d] == cells[c]) bases[c] = bases[d];
    if (bases[c] != '0) continue;
    longest = 0;
    for (int unsigned d = 0; d < CornerCount; d++) begin
      if (cells[d] == cells[c] && patterns[d] > longest) longest = patterns[d];
    end
    check(8 * (longest + 1) * cells[c] <= BlockSpacing,
          $sformatf("a block of %0d patterns of %0d cells is larger than its space", longest,
                    cells[c]));
    block_run = new(cells[c], longest, '0, path.cluster_endpoint(0), path.controller_endpoint());
    block_run.fill_random(85);
    block_run.compute_results();
    check(block_run.fail_patterns == 0,
          $sformatf("scan reference: %0d failing patterns in the block", block_run.fail_patterns));
    bases[c]   = PatternBase + BlockSpacing * blocks;
    block_base = bases[c];
    ticket     = ++block_calls;
    wait (block_returns >= ticket);
    note($sformatf("pattern block of %0d slices of chains of %0d cells at %08h",
                   block_run.total_slices(), cells[c], bases[c]));
    blocks++;
  end
endtask

// Weights, chains and one long job on each cluster whose post bit is set,
// with the slot length given. The logs start before any job is posted.
task automatic corner_start(input int unsigned cells[MaxClusters],
                            input int unsigned weights[MaxClusters],
                            input int unsigned slot, input logic [CornerCount-1:0] post,
                            output longint unsigned posted_at);
  logic [31:0] bases[MaxClusters];
  int unsigned patterns[MaxClusters];

  refill_count      = CornerCount;
  refill_weight_sum = 0;
  foreach (patterns[c]) patterns[c] = 0;
  for (int unsigned c = 0; c < CornerCount; c++) begin
    refill_weights[c] = weights[c];
    refill_weight_sum += weights[c];
    patterns[c] = corner_patterns(cells[c]) * weights[c];
  end

  claim(HOST_APB);
  if (slot != slot_length) write_slot(slot);
  u_link.grid_restart();
  mem_latency(MemoryLatency);
  corner_blocks(cells, patterns, bases);
  log_init();
  host_write(HOST_APB, REG_IRQ_ENABLE, 32'(1 << IRQ_FENCE), "IRQ_ENABLE");
  for (int unsigned c = 0; c < CornerCount; c++) set_weight(c, weights[c]);
  for (int unsigned c = 0; c < CornerCount; c++) begin
    refill_jobs[c]           = make_job(c, patterns[c]);
    refill_jobs[c].length    = cells[c];
    refill_jobs[c].cost      = RefillCosts[weights[c]-1];
    refill_jobs[c].data_addr = bases[c];
    chains_for(refill_jobs[c]);
  end
  cluster_settle();
  for (int unsigned c = 0; c < CornerCount; c++) ring_init(c);
  exact_log_start();
  for (int unsigned c = 0; c < CornerCount; c++) if (post[c]) post_job(refill_jobs[c]);
  posted_at = cycle;
  note($sformatf("chains of %0d, %0d, %0d and %0d cells at weights %0d, %0d, %0d and %0d, S = %0d, jobs posted at cycle %0d",
                 cells[0], cells[1], cells[2], cells[3], weights[0], weights[1], weights[2],
                 weights[3], slot, posted_at));
endtask

// Clusters and their jobs for the comparison
task automatic corner_clusters(input int unsigned cells[MaxClusters]);
  int unsigned weights[MaxClusters];
  int unsigned patterns[MaxClusters];
  foreach (weights[c]) begin
    weights[c]  = refill_weights[c];
    patterns[c] = refill_jobs[c].patterns;
  end
  exact_clusters(CornerCount, weights, cells, patterns);
endtask

// Whole rounds from now
task automatic wait_rounds(input int unsigned rounds);
  repeat (rounds * refill_weight_sum * slot_length) @(posedge clk);
endtask

// Packets of one cluster in the compared slots from cycle from to cycle
// to, against the S that its slots added: each packet takes 4k and the
// allowance ahead of a slot stays below 4k, so the two differ by less than
// one packet. A cluster whose own answer room can run short may send fewer,
// so for it the figure is only a ceiling.
task automatic check_rate(input string what, input int unsigned cluster, input int unsigned cells,
                          input longint unsigned from, input longint unsigned to);
  int unsigned slots;
  int unsigned packets;
  int unsigned added;
  int unsigned entries;
  int unsigned length;
  real         expected;
  real         error;
  slots   = 0;
  packets = 0;
  added   = 0;
  length  = 0;
  entries = allowance_entries(cells, 1, 0);
  foreach (slot_owner[s]) begin
    if (slot_owner[s] != int'(cluster) || exact_slots[s].at < from || exact_slots[s].at >= to) continue;
    slots++;
    packets += slot_sent[s];
    added   += exact_slots[s].first_s;
    length   = exact_slots[s].first_s;
  end
  expected = real'(added) / real'(AllowanceQuarters * entries);
  if (expected > real'(slots)) expected = real'(slots);
  error = real'(packets) - expected;
  if (error < 0.0 && !room_bound[cluster]) error = -error;
  $display("MEASURE allowance rate cluster %0d, %s: %0d packets in %0d slots (%.2f rounds), expected %.2f from w * S / 4k = %0d * %0d / %0d a round, %s",
           cluster, what, packets, slots, real'(slots) / real'(refill_weights[cluster]), expected,
           refill_weights[cluster], length, AllowanceQuarters * entries,
           room_bound[cluster] ? "at most 1 above, own answer room can bind" : "within 1");
  check(slots != 0, $sformatf("%s: no slot of cluster %0d compared", what, cluster));
  check(error < 1.0, $sformatf("%s: cluster %0d sent %0d packets in %0d slots, the allowance gives %.2f",
                               what, cluster, packets, slots, expected));
endtask

// ============================================================================
// Slot length written while traffic runs
// ============================================================================

localparam int unsigned CornerRounds = 40;

task automatic test_share_allow_slot();
  int unsigned     cells[MaxClusters];
  int unsigned     weights[MaxClusters];
  longint unsigned posted_at;
  longint unsigned marks[4];
  string           names[3];

  foreach (cells[c]) begin
    cells[c]   = 1;
    weights[c] = c + 1;
  end
  corner_start(cells, weights, SlotReset, 4'hF, posted_at);
  while (cycle - posted_at < CornerWarm) @(posedge clk);

  // S of 13, 15 and 13 again, each for whole rounds
  marks[0] = cycle;
  wait_rounds(CornerRounds);
  exact_write_slot(SlotMax);
  marks[1] = length_write_at[$] + 1;
  wait_rounds(CornerRounds);
  exact_write_slot(SlotReset);
  marks[2] = length_write_at[$] + 1;
  wait_rounds(CornerRounds);
  marks[3] = cycle;
  names = '{"S = 13", "S = 15", "S = 13 again"};

  corner_clusters(cells);
  compare_window("slot length 13, 15 and 13", marks[0], marks[3]);
  for (int k = 0; k < 3; k++) begin
    for (int unsigned c = 0; c < CornerCount; c++) check_rate(names[k], c, cells[c], marks[k], marks[k+1]);
  end
  report_slips("slot length rewritten", 1'b0);
  refill_finish();
endtask

// ============================================================================
// Chains of 1, 2, 3 and 16 cells
// ============================================================================

localparam int unsigned MixSlot   = 12;
localparam int unsigned MixRounds = 120;

task automatic test_share_allow_mix();
  int unsigned     cells[MaxClusters];
  int unsigned     weights[MaxClusters];
  int unsigned     total;
  longint unsigned posted_at;
  longint unsigned from;
  longint unsigned to;
  link_sample_t    first;
  link_sample_t    last;
  real             share;
  real             target;

  foreach (cells[c]) begin
    cells[c]   = 16;
    weights[c] = c + 1;
  end
  cells[0] = 1;
  cells[1] = 2;
  cells[2] = 3;
  corner_start(cells, weights, MixSlot, 4'hF, posted_at);
  while (cycle - posted_at < CornerWarm) @(posedge clk);
  sample_link(first);
  from = cycle;
  wait_rounds(MixRounds);
  to = cycle;
  sample_link(last);

  corner_clusters(cells);
  compare_window("chains of 1, 2, 3 and 16 cells", from, to);

  // Slots by weight, whole turns apart, and no held slot where the
  // allowance never holds and the cluster's own answer room cannot bind
  total = 0;
  for (int unsigned c = 0; c < CornerCount; c++) total += owned_slots[c];
  for (int unsigned c = 0; c < CornerCount; c++) begin
    share  = ratio(owned_slots[c], total);
    target = real'(weights[c]) / real'(refill_weight_sum);
    $display("MEASURE slot share cluster %0d = %.4f target %.4f, %0d of %0d slots, %0d held, chains of %0d cells",
             c, share, target, owned_slots[c], total, owned_held[c], cells[c]);
    check(owned_slots[c] + weights[c] >= target * real'(total) &&
          real'(owned_slots[c]) <= target * real'(total) + real'(weights[c]),
          $sformatf("cluster %0d had %0d of %0d slots at weight %0d", c, owned_slots[c], total,
                    weights[c]));
    check_rate($sformatf("chains of %0d cells", cells[c]), c, cells[c], from, to);
    if (allowance_entries(cells[c], 1, 0) <= 3 && !room_bound[c]) begin
      check(owned_held[c] == 0,
            $sformatf("cluster %0d on chains of %0d cells held %0d slots at S = %0d", c, cells[c],
                      owned_held[c], slot_length));
    end
  end
  refill_shares("chains of 1, 2, 3 and 16 cells", first, last, 1'b0);
  report_slips("chains of 1, 2, 3 and 16 cells", 1'b0);
  refill_finish();
endtask

// ============================================================================
// Credits bound for a while
// ============================================================================

// Cluster 0 on chains of 1 cell among clusters on chains of 16. Its chains
// are ready one cycle in 100 for a while, so its credits come back about
// one packet in 800 cycles and many of its slots are held with a packet
// within its allowance, which leaves the allowance as it was. Its two
// uncredited packets hold all 16 of its own answer entries meanwhile, and
// the others keep theirs, so none of their slots is excused for the wait.
// At weight 1 its slots are a round apart, which leaves time for a credit
// and the DMA's take of its answers between them once its chains are ready
// again.
// +OTHER_CHAIN=<cells> puts the other clusters on chains of that length,
// where chains of 1 cell make their own answer room tight as well.
localparam int unsigned     WaitCluster = 0;
localparam int unsigned     WaitPeriod  = 100;
localparam longint unsigned WaitHold    = 4_000;
localparam int unsigned     WaitTimeout = 16_384;

task automatic test_share_allow_wait();
  int unsigned     cells[MaxClusters];
  int unsigned     weights[MaxClusters];
  longint unsigned posted_at;
  longint unsigned from;
  longint unsigned low_at;
  longint unsigned high_at;
  longint unsigned to;
  longint unsigned resumed_at;
  int unsigned     run;
  int unsigned     expected;
  int unsigned     longest;
  int unsigned     value;
  int unsigned     cost;
  int unsigned     highest;
  int              start;
  int unsigned     others;

  if (!$value$plusargs("OTHER_CHAIN=%d", others) || others == 0) others = 16;
  foreach (cells[c]) begin
    cells[c]   = others;
    weights[c] = c + 1;
  end
  cells[WaitCluster] = 1;
  corner_start(cells, weights, SlotReset, 4'hF, posted_at);
  host_write(HOST_APB, REG_PROGRESS_TIMEOUT, WaitTimeout, "PROGRESS_TIMEOUT");
  while (cycle - posted_at < CornerWarm) @(posedge clk);
  from = cycle;
  wait_rounds(CornerRounds / 2);

  low_at = cycle;
  cluster_op(WaitCluster, CL_OP_SCAN_PATTERN, 1, WaitPeriod);
  repeat (WaitHold) @(posedge clk);
  high_at = cycle;
  cluster_op(WaitCluster, CL_OP_SCAN_PATTERN, 0, 0);
  wait_rounds(CornerRounds);
  to = cycle;

  // Slots held within the allowance are allowed from the lowered ready to
  // the cluster's first launch after it is raised again
  resumed_at = to;
  foreach (u_link.launch_cycle[i]) begin
    if (u_link.launch_cycle[i] > high_at && u_link.launch_cluster[i] == int'(WaitCluster)) begin
      resumed_at = u_link.launch_cycle[i];
      break;
    end
  end
  corner_clusters(cells);
  relax_from[WaitCluster] = low_at;
  relax_to[WaitCluster]   = resumed_at;
  compare_window("credits bound for a while", from, to);

  // The highest allowance of the cluster, and its first run of packets
  // once its chains are ready again against the run that the allowance
  // ahead of it gives. Where the slots before have not yet pinned the
  // allowance down, the run must lie between those of its lowest and
  // highest values left, because a higher allowance never gives a shorter
  // run.
  cost    = AllowanceQuarters * allowance_entries(cells[WaitCluster], 1, 0);
  highest = 0;
  start   = -1;
  foreach (slot_owner[s]) begin
    if (slot_owner[s] != int'(WaitCluster)) continue;
    if (slot_value[s] > int'(highest)) highest = slot_value[s];
    if (start < 0 && exact_slots[s].at >= resumed_at) start = s;
  end
  check(start >= 0 && slot_lowest[start] >= 0,
        $sformatf("no slot of cluster %0d with its allowance followed after cycle %0d",
                  WaitCluster, resumed_at));
  if (!(start >= 0 && slot_lowest[start] >= 0)) begin
    refill_finish();
    return;
  end
  value    = slot_lowest[start];
  expected = 0;
  while (value + slot_length >= cost) begin
    value = value + slot_length - cost;
    expected++;
  end
  value   = slot_highest[start];
  longest = 0;
  while (value + slot_length >= cost) begin
    value = value + slot_length - cost;
    longest++;
  end
  run = 0;
  for (int s = start; s < slot_owner.size(); s++) begin
    if (slot_owner[s] != int'(WaitCluster)) continue;
    if (!slot_sent[s]) break;
    run++;
  end
  $display("MEASURE credit wait: cluster %0d held %0d slots with its packet within the allowance, highest allowance %0d, first run after the chains are ready %0d packets from allowance %0d to %0d, the rule gives %0d to %0d, S = %0d, 4k = %0d",
           WaitCluster, owned_waits[WaitCluster], highest, run, slot_lowest[start],
           slot_highest[start], expected, longest, slot_length, cost);
  check(owned_waits[WaitCluster] != 0,
        $sformatf("cluster %0d held no slot for want of a credit", WaitCluster));
  check(highest < cost, $sformatf("the allowance of cluster %0d reached %0d, 4k is %0d", WaitCluster,
                                  highest, cost));
  check(run >= expected && run <= longest,
        $sformatf("cluster %0d sent %0d packets in a row from allowance %0d to %0d, the rule gives %0d to %0d",
                  WaitCluster, run, slot_lowest[start], slot_highest[start], expected, longest));
  report_slips("credits bound for a while", 1'b0);
  refill_finish();
endtask

// ============================================================================
// A job end and a new job on the same cluster
// ============================================================================

// Cluster 3 on chains of 1 cell runs a job of 9 data packets and then a
// long one, among clusters on chains of 16 cells that the allowance never
// holds. Its first data packets are read after its admission, so its turns
// at a job start can be passed, which the slot model does not follow.
// Every slot without a launch is taken as its held slot instead, and each
// job is followed from admission.
localparam int unsigned NewJobCluster  = 3;
localparam int unsigned NewJobPatterns = 71;

task automatic test_share_allow_new_job();
  int unsigned     cells[MaxClusters];
  int unsigned     weights[MaxClusters];
  int unsigned     packets[2];
  int unsigned     patterns[2];
  share_job_t      jobs[2];
  longint unsigned posted_at;
  longint unsigned from;
  bit              ended;

  foreach (cells[c]) begin
    cells[c]   = 16;
    weights[c] = c + 1;
  end
  cells[NewJobCluster]   = 1;
  weights[NewJobCluster] = 2;
  corner_start(cells, weights, SlotReset, 4'h7, posted_at);
  while (cycle - posted_at < CornerWarm) @(posedge clk);
  from = cycle;

  // Both jobs in the ring at once, so the second is admitted as soon as the
  // first has ended
  jobs[0] = refill_jobs[NewJobCluster];
  jobs[0].patterns = NewJobPatterns;
  jobs[1] = refill_jobs[NewJobCluster];
  post_job(jobs[0]);
  post_job(jobs[1]);
  refill_jobs[NewJobCluster] = jobs[1];
  wait_job_end(jobs[0], 100_000, ended);
  if (ended) check_job_end(jobs[0], STATUS_OK, "first job");
  wait_rounds(CornerRounds);

  corner_clusters(cells);
  for (int k = 0; k < 2; k++) begin
    patterns[k] = jobs[k].patterns;
    packets[k]  = ((patterns[k] + 1) * cells[NewJobCluster] + 7) / 8;
  end
  follow_jobs("job end and new job", NewJobCluster, entry_at(from),
              u_link.launch_cycle.size() - 1, packets, patterns);
  report_slips("job end and new job", 1'b0);
  refill_finish();
endtask
