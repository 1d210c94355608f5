// ============================================================================
// tb_share_review.svh  Deficit cap and long repair chain loads
// ============================================================================

// ============================================================================
// Answers of the repair caches on the controller's inbound link
// ============================================================================

longint unsigned lrc_answer_cycle [Clusters];
status_e         lrc_answer_status[Clusters];
int unsigned     lrc_answers      [Clusters];

initial begin
  foreach (lrc_answers[c]) begin
    lrc_answers[c]       = 0;
    lrc_answer_cycle[c]  = 0;
    lrc_answer_status[c] = STATUS_OK;
  end
end

always @(posedge clk) begin
  head_t         head;
  compl_fields_t fields;
  int            cluster;
  if (rst_n && ctrl_in_flit.valid === 1'b1 && ctrl_in_flit.flit.ctrl.ftype[0] === 1'b1) begin
    head = head_t'(ctrl_in_flit.flit.payload);
    if (head.mtype == MSG_COMPL) begin
      fields  = compl_fields_t'(head.fields);
      cluster = int'(head.src.y) * int'(MeshX) + int'(head.src.x);
      if (fields.unit == UNIT_LRC && cluster < int'(Clusters)) begin
        lrc_answers[cluster]++;
        lrc_answer_cycle[cluster]  = cycle;
        lrc_answer_status[cluster] = fields.status;
      end
    end
  end
end

// ============================================================================
// Repair chain loads behind LRC commands
// ============================================================================

task automatic test_fence_lrc_load();
  localparam int unsigned Cluster = 11;
  localparam int unsigned ChainBits = Srams * RepairWordWidth;
  hw_path_packet   packets[$];
  hw_path_packet   reload;
  logic [31:0]     value;
  lrc_status_t     status;
  longint unsigned start;
  longint unsigned sent;
  int unsigned     answers;
  int unsigned     rises;
  bit              seen;

  fence_setup();
  set_progress_timeout(MinProgressTimeout);
  start = cycle;
  do begin
    read_cluster_reg(Cluster, cluster_reg(UNIT_LRC, CREG_LRC_STATUS), value);
    status = lrc_status_t'(value);
  end while (!(status.boot_done && status.chain_loaded) && cycle - start < 100_000);
  check(status.boot_done && status.chain_loaded,
        $sformatf("cluster %0d cache after boot: LRC_STATUS %08h", Cluster, value));

  // Two reloads back to back. The second waits in the scheduler for the
  // first's answer, and each answer waits for a whole load of the chain,
  // longer than the progress timeout. The LRC has no progress timer, so the
  // cluster stays ACTIVE.
  rises   = irq_rises;
  answers = lrc_answers[Cluster];
  sent    = cycle;
  packets.push_back(lrc_cmd_packet(Cluster, LRC_OP_RELOAD, STATUS_OK));
  packets.push_back(lrc_cmd_packet(Cluster, LRC_OP_RELOAD, STATUS_OK));
  run_packets(HOST_APB, packets);
  packets.delete();
  check(lrc_answers[Cluster] == answers + 2,
        $sformatf("%0d LRC answers on the link, want 2", lrc_answers[Cluster] - answers));
  $display("MEASURE two reloads of a %0d-bit chain answered %0d cycles after the first commit, PROGRESS_TIMEOUT %0d",
           ChainBits, lrc_answer_cycle[Cluster] - sent, MinProgressTimeout);
  check(lrc_answer_cycle[Cluster] - sent > 2 * ChainBits,
        "the reloads were answered sooner than two chain loads");
  check(fence_rises[Cluster] == 0 && irq_rises == rises,
        $sformatf("cluster %0d fenced while its cache reloaded the chain", Cluster));
  host_read(HOST_APB, REG_FENCE_STATUS, value, "FENCE_STATUS");
  check(value == 0, $sformatf("FENCE_STATUS %08h after the reloads", value));
  host_read(HOST_APB, cl_reg(REG_CL_CTRL, Cluster), value, "CL_CTRL");
  check(value[11:0] == '0, $sformatf("CL_CTRL[%0d] %08h after the reloads", Cluster, value));

  // A reload outstanding when the host fences the cluster. The LRC command
  // does not hold the drain, so the cluster is FENCED before the reload is
  // answered, and the answer is still OK.
  answers = lrc_answers[Cluster];
  rises   = irq_rises;
  reload  = lrc_cmd_packet(Cluster, LRC_OP_RELOAD, STATUS_OK);
  inject(HOST_APB, reload);
  start = cycle;
  while (repair_req[Cluster].shift !== 1'b1 && cycle - start < 10_000) @(posedge clk);
  check(repair_req[Cluster].shift === 1'b1, "the reload did not start a chain load");
  host_write(HOST_APB, cl_reg(REG_CL_CTRL, Cluster), 32'h2, "fence with a reload outstanding");
  wait_fence_irq(rises, 20_000, seen);
  check(seen, "no fence interrupt with a reload outstanding");
  finish_all(HOST_APB);
  check(lrc_answers[Cluster] == answers + 1 && lrc_answer_status[Cluster] == STATUS_OK,
        $sformatf("%0d LRC answers, last status %s, want one OK", lrc_answers[Cluster] - answers,
                  lrc_answer_status[Cluster].name()));
  $display("MEASURE reload outstanding at a host fence: FENCED at cycle %0d, reload answered at %0d",
           irq_rise, lrc_answer_cycle[Cluster]);
  check(seen && irq_rise < lrc_answer_cycle[Cluster],
        $sformatf("FENCED at cycle %0d, not before the reload's answer at %0d", irq_rise,
                  lrc_answer_cycle[Cluster]));
  check_fenced(Cluster, CauseHost, '0, "reload outstanding");
  check_credits_home(Cluster, 1'b1, "reload outstanding");
  clear_fence_irq();
  release_fence(Cluster, "reload outstanding");
  run_job_ok(Cluster, 1, "after the reloads");
  release_lock(HOST_APB);
endtask

// ============================================================================
// Deficit kept by a backlogged class that waits for credits
// ============================================================================

task automatic test_share_deficit_cap();
  localparam int unsigned Count = 4;
  localparam int unsigned Held = 0;
  localparam int unsigned Stall = 6_000;
  localparam int unsigned Watch = 4_000;
  localparam int unsigned LongTimeout = 65_535;
  localparam int unsigned Members[Count] = '{0, 5, 10, 15};
  share_job_t      jobs[Count];
  longint unsigned resumed;
  longint unsigned stopped;
  int unsigned     run;
  int unsigned     longest;
  int unsigned     held_packets;
  int unsigned     other_packets;
  int unsigned     held_before;
  int unsigned     first;
  bit              ended;

  check(Clusters == MaxClusters, "the sharing tests need the large build");
  claim(HOST_APB);
  patterns_init();
  log_init();

  // A timeout far longer than the stall, so that only the credits stop the
  // held cluster
  set_progress_timeout(LongTimeout);
  for (int k = 0; k < Count; k++) set_weight(Members[k], 1);
  for (int k = 0; k < Count; k++) begin
    jobs[k] = make_job(Members[k], 2);
    chains_for(jobs[k]);
  end
  cluster_settle();
  for (int k = 0; k < Count; k++) ring_init(Members[k]);
  for (int k = 0; k < Count; k++) post_job(jobs[k]);
  for (int k = 0; k < Count; k++) wait_data_packets(Members[k], WarmPackets);

  // The held cluster's chains stop, its NI fills and its credits stay out
  // while its job stays backlogged. Its deficit may grow by a quantum at
  // each visit, but at most 8 flits of it are kept when the next quantum
  // is added, so with weight 1 and 9-flit packets it sends one packet a
  // visit once its chains run again.
  stopped = cycle;
  cluster_op(Members[Held], CL_OP_SCAN_HOLD, 1);
  held_before = u_link.data_packets[Members[Held]];
  repeat (Stall) @(posedge clk);
  check(u_link.data_packets[Members[Held]] <= held_before + ScanQueuePackets,
        $sformatf("cluster %0d took %0d packets while its chains were held",
                  Members[Held], u_link.data_packets[Members[Held]] - held_before));
  u_link.order_on = 1'b1;
  cluster_op(Members[Held], CL_OP_SCAN_HOLD, 0);
  resumed = cycle;
  repeat (Watch) @(posedge clk);
  u_link.order_on = 1'b0;

  // Longest run of SCAN_DATA packets to the held cluster with no packet to
  // another cluster between them
  run           = 0;
  longest       = 0;
  held_packets  = 0;
  other_packets = 0;
  first         = 0;
  foreach (u_link.order_cluster[i]) begin
    if (u_link.order_cluster[i] == int'(Members[Held])) begin
      if (held_packets == 0) first = i;
      held_packets++;
      run++;
      if (run > longest) longest = run;
    end else begin
      other_packets++;
      run = 0;
    end
  end
  $display("MEASURE deficit cap: after a stall of %0d cycles, cluster %0d took %0d of %0d SCAN_DATA packets in %0d cycles, the first %0d cycles after the chains ran again, longest run %0d (target 1)",
           resumed - stopped, Members[Held], held_packets, held_packets + other_packets, Watch,
           (held_packets == 0) ? 0 : u_link.order_cycle[first] - resumed, longest);
  check(held_packets != 0, "the held cluster took no packet after its chains ran again");
  check(longest <= 1, $sformatf("cluster %0d took %0d SCAN_DATA packets in a row after its stall",
                                Members[Held], longest));
  check(fence_rises[Members[Held]] == 0, "the held cluster was fenced");

  // Every job runs to its end
  for (int k = 0; k < Count; k++) begin
    wait_job_end(jobs[k], 300_000, ended);
    if (ended) check_job_end(jobs[k], STATUS_OK, "deficit cap");
  end
  release_lock(HOST_APB);
endtask
