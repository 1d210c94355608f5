// ============================================================================
// tb_pdma.sv  Pattern DMA unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_pdma #(
    parameter int unsigned MeshX = 2,
    parameter int unsigned MeshY = 2
);

  import hw_pkg::*;
  import hw_reg_pkg::*;
  import hw_ref_pkg::*;

  localparam int unsigned Clusters = MeshX * MeshY;
  localparam longint unsigned DefaultWatchdog = 400_000;
  localparam logic [31:0] RingRegion = 32'h0010_0000;
  localparam logic [31:0] RingStride = 32'h0001_0000;
  localparam logic [31:0] DataRegion = 32'h1000_0000;
  localparam logic [31:0] DataStride = 32'h0100_0000;
  localparam logic [31:0] LogRegion = 32'h0080_0000;
  localparam int unsigned EventAnswers = ClusterAnswerEntries;

  // ==========================================================================
  // Clock, reset and the unit
  // ==========================================================================

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  always #5 clk_i = !clk_i;

  reg_req_t                                        reg_req;
  reg_rsp_t                                        reg_rsp;
  host_e                                           lock_owner;
  axi_req_t                                        axi_req;
  axi_rsp_t                                        axi_rsp;
  logic       [    Clusters-1:0]                   job_valid;
  logic       [    Clusters-1:0][JobCostWidth-1:0] job_cost;
  logic       [    Clusters-1:0]                   job_admit;
  logic       [    Clusters-1:0]                   job_stop;
  logic       [    Clusters-1:0]                   pkt_valid;
  pdma_pkt_t  [    Clusters-1:0]                   pkt_info;
  logic                                            take_valid;
  logic       [ClusterWidth-1:0]                   take_cluster;
  logic                                            flit_valid;
  logic                                            flit_ready;
  pkt_flit_t                                       flit;
  logic                                            event_valid;
  logic                                            event_ready;
  // Weights at reset value, because the takes below go in turn
  logic       [    Clusters-1:0][ WeightWidth-1:0] cl_weight = '{default: WeightWidth'(1)};
  job_event_t                                      job_event;
  logic       [     NumIrqs-1:0]                   irq_event;

  hw_pdma #(
      .MeshX(MeshX),
      .MeshY(MeshY)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .reg_req_i     (reg_req),
      .reg_rsp_o     (reg_rsp),
      .lock_owner_i  (lock_owner),
      .axi_req_o     (axi_req),
      .axi_rsp_i     (axi_rsp),
      .job_valid_o   (job_valid),
      .job_cost_o    (job_cost),
      .job_admit_i   (job_admit),
      .job_stop_o    (job_stop),
      .pkt_valid_o   (pkt_valid),
      .pkt_info_o    (pkt_info),
      .take_valid_i  (take_valid),
      .take_cluster_i(take_cluster),
      .flit_valid_o  (flit_valid),
      .flit_ready_i  (flit_ready),
      .flit_o        (flit),
      .event_valid_i (event_valid),
      .event_ready_o (event_ready),
      .event_i       (job_event),
      .irq_event_o   (irq_event),
      .cl_weight_i   (cl_weight)
  );

  hw_axi_mem #(
      .ReadLatency (100),
      .WriteLatency(20),
      .Seed        (7)
  ) u_mem (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp)
  );

  // ==========================================================================
  // Failure bookkeeping
  // ==========================================================================

  string           test_name;
  string           full_name;
  string           phase = "start";
  int unsigned     failures = 0;
  longint unsigned cycle = 0;
  longint unsigned watchdog = DefaultWatchdog;

  // The first failure ends the test, so its line is the final one in both simulators
  function automatic void fail(string reason);
    failures++;
    if (failures > 1) return;
    $display("FAIL %s: %s: %s", full_name, phase, reason);
    $error("%s: %s", phase, reason);
    $finish;
  endfunction

  string logged_phase = "";

  always @(posedge clk_i) begin
    if (phase != logged_phase) begin
      $display("pdma phase: %s at cycle %0d", phase, cycle);
      logged_phase = phase;
    end
  end

  always @(posedge clk_i) begin
    cycle++;
    if (cycle > watchdog) fail($sformatf("watchdog expired after %0d cycles", watchdog));
  end

  // ==========================================================================
  // Reference state
  // ==========================================================================

  hw_ref_pdma             model;

  // Every job written to a ring since reset, in ring order
  hw_ref_pdma_job         ring_jobs        [MaxClusters] [$];
  int unsigned            staged           [MaxClusters];
  int unsigned            status_next      [MaxClusters];
  int unsigned            offer_next       [MaxClusters];
  int unsigned            fetch_next       [MaxClusters];
  logic            [31:0] data_next        [MaxClusters];

  // Interrupt pulses seen and the bounds the model allows
  int unsigned            done_pulses;
  int unsigned            error_pulses;
  int unsigned            done_min;
  int unsigned            done_max;
  int unsigned            error_min;
  int unsigned            error_max;

  // Figures
  int unsigned            packets_streamed;
  longint unsigned        flits_streamed;
  int unsigned            events_taken;
  int unsigned            log_checked;
  // Takes of a data packet, once the staging buffer has filled, that left the
  // next packet ready and that left none, and takes that left none before
  int unsigned            ready_hits;
  int unsigned            withdrawn_takes;
  int unsigned            ready_misses;
  int unsigned            fill_misses;
  // Cycle from which the staging buffer has filled, for the count of misses
  longint unsigned        staging_filled;

  function automatic logic [31:0] ring_base(int unsigned cluster);
    return RingRegion + RingStride * cluster;
  endfunction

  function automatic void clear_books();
    for (int c = 0; c < MaxClusters; c++) begin
      ring_jobs[c].delete();
      staged[c]      = 0;
      status_next[c] = 0;
      offer_next[c]  = 0;
      fetch_next[c]  = 0;
      data_next[c]   = DataRegion + DataStride * c;
    end
    model.reset();
  endfunction

  // ==========================================================================
  // Scheduler model
  // ==========================================================================

  typedef struct {
    int unsigned     cluster;
    int unsigned     packet;
    hw_ref_pdma_job  job;
    longint unsigned taken;
    longint unsigned deadline;
    int unsigned     flits;
  } taken_t;

  typedef struct {
    longint unsigned due;
    job_event_t      answer;
  } pending_t;

  // Controls for the tests
  bit              take_enable;
  bit              take_mask          [MaxClusters];
  int              error_take_cluster;
  int unsigned     budget;
  bit              budget_written;
  int unsigned     flit_ready_percent;
  int unsigned     answer_delay_min;
  int unsigned     answer_delay_max;
  bit              fence_request      [MaxClusters];

  // Model state
  job_state_e      sched_state        [MaxClusters];
  hw_ref_pdma_job  sched_job          [MaxClusters];
  int unsigned     sched_next         [MaxClusters];
  int unsigned     inflight           [MaxClusters];
  bit              stopped            [MaxClusters];
  bit              admitted           [MaxClusters];
  bit              fenced             [MaxClusters];
  bit              end_queued         [MaxClusters];
  int unsigned     end_taken          [MaxClusters];
  bit              setup_check        [MaxClusters];
  bit              ready_probe        [MaxClusters];
  longint unsigned last_due           [MaxClusters];
  pending_t        pending            [MaxClusters] [$];
  int unsigned     ready_q            [          $];
  int unsigned     admitted_cost;
  taken_t          taken_q            [          $];
  longint unsigned last_tail_edge;
  job_event_t      event_q            [          $];
  int unsigned     answers_queued     [MaxClusters];
  int unsigned     answers_reserved   [MaxClusters];
  int unsigned     answers_pending    [MaxClusters];
  int unsigned     take_rr;
  bit              chosen;
  int unsigned     chosen_cluster;
  bit              offer_valid_q      [MaxClusters];
  pdma_pkt_t       offer_info_q       [MaxClusters];
  int unsigned     random_state;
  longint unsigned edges = 0;

  function automatic void sched_reset();
    for (int c = 0; c < MaxClusters; c++) begin
      sched_state[c] = JOB_NONE;
      sched_job[c]   = null;
      sched_next[c]  = 0;
      inflight[c]    = 0;
      stopped[c]     = 1'b0;
      admitted[c]    = 1'b0;
      end_queued[c]  = 1'b0;
      end_taken[c]   = 0;
      setup_check[c] = 1'b0;
      ready_probe[c] = 1'b0;
      last_due[c]    = 0;
      pending[c].delete();
      answers_queued[c]   = 0;
      answers_reserved[c] = 0;
      answers_pending[c]  = 0;
    end
    ready_q.delete();
    taken_q.delete();
    event_q.delete();
    admitted_cost    = 0;
    last_tail_edge   = 0;
    take_rr          = 0;
    chosen           = 1'b0;
    chosen_cluster   = 0;
    for (int c = 0; c < MaxClusters; c++) begin
      offer_valid_q[c] = 1'b0;
      offer_info_q[c]  = '0;
    end
  endfunction

  // Own generator, so a seed draws the same back-pressure in every simulator
  function automatic bit chance(int unsigned percent);
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return (random_state % 100) < percent;
  endfunction

  function automatic int unsigned answer_room(int unsigned cluster);
    int unsigned used;
    used = answers_queued[cluster] + answers_reserved[cluster] + answers_pending[cluster];
    return (used >= EventAnswers) ? 0 : EventAnswers - used;
  endfunction

  function automatic job_event_t end_event(int unsigned cluster, status_e status,
                                           job_cause_e cause);
    job_event_t ending;
    ending         = '0;
    ending.kind    = JOB_EVENT_END;
    ending.cluster = ClusterWidth'(cluster);
    ending.tag     = TagWidth'(sched_job[cluster].index);
    ending.mtype   = MSG_NONE;
    ending.status  = status;
    ending.cause   = cause;
    return ending;
  endfunction

  function automatic void drop_ready(int unsigned cluster);
    foreach (ready_q[i]) begin
      if (ready_q[i] == cluster) begin
        ready_q.delete(i);
        return;
      end
    end
  endfunction

  // A ready job that can never run ends at once
  function automatic void end_now(int unsigned cluster, status_e status, job_cause_e cause);
    drop_ready(cluster);
    event_q.push_back(end_event(cluster, status, cause));
    end_queued[cluster]  = 1'b1;
    sched_state[cluster] = JOB_ENDING;
  endfunction

  function automatic job_event_t answer_event(hw_ref_pdma_job job, msg_type_e mtype,
                                              logic [FieldsWidth-1:0] fields);
    job_event_t answer;
    answer         = '0;
    answer.kind    = JOB_EVENT_ANSWER;
    answer.cluster = ClusterWidth'(job.cluster);
    answer.mtype   = mtype;
    answer.tag     = TagWidth'(job.index);
    answer.fields  = fields;
    return answer;
  endfunction

  // Answer count of packet 0 (SCAN_SETUP) to the last, by the rule of the
  // Interface Specification, section 14.3. With L of 8 or more it counts the
  // window ends k >= 1 among the packet's slices, from slice numbers alone.
  function automatic int unsigned spec_answers(hw_ref_pdma_job job, int unsigned packet);
    int unsigned length;
    int unsigned first;
    int unsigned last;
    int unsigned total;
    int unsigned ends;
    if (packet == 0) return 1;
    length = job.chain_length();
    if (length < 8) begin
      case (length)
        1: return 8;
        2: return 4;
        3: return 3;
        default: return 2;
      endcase
    end
    total = (job.patterns() + 1) * length;
    first = 8 * (packet - 1);
    last  = (first + 8 > total) ? total - 1 : first + 7;
    ends  = (last + 1) / length - first / length;
    if (first <= length - 1 && length - 1 <= last) ends--;
    return ends;
  endfunction

  function automatic pdma_pkt_t expected_info(hw_ref_pdma_job job, int unsigned packet);
    pdma_pkt_t info;
    info         = job.packet_info(packet);
    info.answers = 4'(spec_answers(job, packet));
    return info;
  endfunction

  // The cluster's answers to a packet that has been streamed whole
  function automatic void answer_packet(taken_t done);
    int unsigned    patterns     [$];
    compl_fields_t  error_fields;
    pending_t       entry;
    int unsigned    delay;
    job_event_t     answers      [$];
    hw_ref_pdma_job job;
    int unsigned    count;
    job   = done.job;
    count = expected_info(job, done.packet).answers;
    answers_reserved[done.cluster] -= int'(count);
    error_fields        = '0;
    error_fields.unit   = UNIT_SCAN;
    error_fields.status = STATUS_ERROR;
    if (done.packet == 0) begin
      if (job.compl_error_after == 0 || job.setup_compl_ok) begin
        if (job.setup_compl_ok) error_fields.status = STATUS_OK;
        answers.push_back(answer_event(job, MSG_COMPL, error_fields));
        job.setup_compls++;
      end
    end else if (job.compl_error_after == int'(done.packet)) begin
      answers.push_back(answer_event(job, MSG_COMPL, error_fields));
    end else begin
      job.packet_results(done.packet, patterns);
      foreach (patterns[i]) begin
        answers.push_back(answer_event(job, MSG_SCAN_RESULT, job.plan[patterns[i]]));
      end
    end
    if (answers.size() > count) begin
      fail($sformatf(
           "%s packet %0d causes %0d answers over its reservation",
           job.describe(),
           done.packet,
           answers.size()
           ));
    end

    // Exact counts match what the scan host model sends
    if (done.packet != 0 && job.chain_length() >= 8 && job.deliver == job.patterns() &&
        job.compl_error_after != int'(done.packet) && answers.size() != count) begin
      fail($sformatf(
           "%s packet %0d causes %0d answers, its exact count is %0d",
           job.describe(),
           done.packet,
           answers.size(),
           count
           ));
    end
    foreach (answers[i]) begin
      delay     = $urandom_range(answer_delay_max, answer_delay_min);
      entry.due = edges + delay;
      if (entry.due < last_due[done.cluster]) entry.due = last_due[done.cluster];
      last_due[done.cluster] = entry.due;
      entry.answer           = answers[i];
      pending[done.cluster].push_back(entry);
      answers_pending[done.cluster]++;
    end
  endfunction

  // Inputs of the unit change at the falling edge, from what it shows in the
  // cycle. A packet chosen in one cycle is taken in the next, and its cluster
  // is not chosen again in that cycle.
  always @(negedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_admit = '0;
      take_valid = 1'b0;
      take_cluster = '0;
      chosen = 1'b0;
      flit_ready = 1'b0;
      event_valid = 1'b0;
      job_event = '0;
    end else begin : drive
      int unsigned cluster;
      bit          found;
      bit          error_beat;

      // Oldest ready job, when it fits the budget
      job_admit = '0;
      if (ready_q.size() != 0) begin
        cluster = ready_q[0];
        if (job_valid[cluster] && admitted_cost + sched_job[cluster].desc.ctrl.cost <= budget) begin
          job_admit[cluster] = 1'b1;
        end
      end

      // Take of the choice before
      take_valid   = chosen;
      take_cluster = ClusterWidth'(chosen_cluster);

      // One choice, round robin, at most two packets streaming. A cluster held
      // for an error is chosen after its first two packets only in the cycle
      // of an error response.
      found      = 1'b0;
      error_beat = axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r.resp[1];
      if (take_enable && taken_q.size() + int'(take_valid) < 2) begin
        for (int i = 0; i < Clusters && !found; i++) begin
          cluster = (take_rr + i) % Clusters;
          if (sched_state[cluster] == JOB_ADMITTED && !stopped[cluster] && !fenced[cluster] &&
              take_mask[cluster] && pkt_valid[cluster] && !job_stop[cluster] &&
              !(take_valid && chosen_cluster == cluster) &&
              (error_take_cluster != int'(cluster) || sched_next[cluster] < 2 || error_beat) &&
              sched_next[cluster] < sched_job[cluster].packets() &&
              answer_room(cluster) >= pkt_info[cluster].answers) begin
            found          = 1'b1;
            chosen_cluster = cluster;
            take_rr        = (cluster + 1) % Clusters;
          end
        end
      end
      chosen = found;

      flit_ready  = chance(flit_ready_percent);

      event_valid = (event_q.size() != 0);
      job_event   = (event_q.size() != 0) ? event_q[0] : '0;
    end
  end

  // ==========================================================================
  // Monitor
  // ==========================================================================

  typedef enum int unsigned {
    ACCESS_DESC,
    ACCESS_DATA,
    ACCESS_LOG,
    ACCESS_STATUS
  } access_e;

  typedef struct {
    access_e        kind;
    hw_ref_pdma_job job;
    int unsigned    block;
    logic [7:0]     len;
    bit             error;
  } access_t;

  typedef struct {
    logic [31:0] addr;
    logic [7:0]  len;
  } address_t;

  typedef struct {
    logic [AxiDataWidth-1:0]   data;
    logic [AxiDataWidth/8-1:0] strb;
    logic                      last;
  } beat_t;

  typedef struct {
    logic [31:0]    addr;
    pdma_log_t      record;
    hw_ref_pdma_job job;
  } log_write_t;

  access_t         read_q           [$];
  address_t        aw_q             [$];
  beat_t           w_q              [$];
  access_t         b_q              [$];
  log_write_t      log_q            [$];
  bit              ar_held;
  longint unsigned quiet_since;

  // Log records expected and not yet on the AW channel, and the loose
  // following of the log near a full record buffer
  int unsigned     log_unissued;
  bit              log_loose;
  int unsigned     loose_failing;
  int unsigned     loose_writes;
  int unsigned     loose_tail_start;
  int unsigned     loose_drop_start;

  function automatic bit in_log_ring(logic [31:0] addr);
    return addr >= model.log.base && addr < model.log.base + LogRecordBytes * model.log.size;
  endfunction

  // The job of ring position index, among those not yet ended
  function automatic hw_ref_pdma_job ring_job_at(int unsigned cluster, logic [31:0] addr);
    for (int unsigned s = status_next[cluster]; s < ring_jobs[cluster].size(); s++) begin
      if (ring_jobs[cluster][s].desc_addr == addr) return ring_jobs[cluster][s];
    end
    return null;
  endfunction

  // Which descriptor or pattern block a read is for
  function automatic bit classify_read(logic [31:0] addr, logic [7:0] len, bit accept,
                                       output access_t access);
    access.error = 1'b0;
    access.len   = len;
    access.block = 0;
    access.job   = null;
    for (int unsigned c = 0; c < Clusters; c++) begin
      logic [31:0] base;
      base = model.rings[c].base;
      if (addr >= base && addr < base + DescBytes * model.rings[c].size) begin
        access.kind = ACCESS_DESC;
        access.job  = ring_job_at(c, addr);
        if (access.job == null) begin
          fail($sformatf("descriptor read at %08h of ring %0d holds no pending job", addr, c));
          return 1'b0;
        end
        if (len != PdmaDescBeats || addr[4:0] != '0)
          fail($sformatf("descriptor read at %08h of %0d beats", addr, len + 1));
        if (accept) begin
          if (access.job.serial == fetch_next[c]) begin
            fetch_next[c]++;
          end else if (access.job.serial + 1 != fetch_next[c]) begin
            fail($sformatf(
                 "descriptor of %s read out of ring order, next is job %0d",
                 access.job.describe(),
                 fetch_next[c]
                 ));
          end
        end
        return 1'b1;
      end
      for (int unsigned s = 0; s < ring_jobs[c].size(); s++) begin
        hw_ref_pdma_job job;
        job = ring_jobs[c][s];
        if (addr >= job.data_base && addr < job.data_base + SlotBytes * job.data_packets()) begin
          access.kind  = ACCESS_DATA;
          access.job   = job;
          access.block = (addr - job.data_base) / SlotBytes;
          return 1'b1;
        end
      end
    end
    fail($sformatf("read at %08h of %0d beats outside every ring and pattern", addr, len + 1));
    return 1'b0;
  endfunction

  // A new read is checked when its valid rises, its form when it is taken
  function automatic void check_data_read(access_t access, logic [31:0] addr, bit accept);
    hw_ref_pdma_job job;
    job = access.job;
    if (!job.offered())
      fail($sformatf("pattern read at %08h for malformed %s", addr, job.describe()));
    if (!accept) begin
      if (job.ended)
        fail($sformatf("pattern read at %08h after the end of %s", addr, job.describe()));
      // One cycle is allowed for the error to reach the read issue
      if ((job.error == JOB_CAUSE_AXI_DATA || job.error == JOB_CAUSE_AXI_LOG) &&
          edges >= job.error_cycle + 2) begin
        fail(
            $sformatf(
            "pattern read at %08h for %s after its %s error", addr, job.describe(), job.error.name()
            ));
      end
      return;
    end
    if (addr[5:0] != '0 || access.len != PdmaDataBeats) begin
      fail($sformatf("pattern read at %08h of %0d beats", addr, access.len + 1));
    end
    if (access.block != job.blocks_read) begin
      fail($sformatf(
           "%s block %0d read, block %0d expected", job.describe(), access.block, job.blocks_read));
    end
    job.blocks_read++;
  endfunction

  // AXI reads: a new address, and the data coming back
  function automatic void watch_reads();
    access_t access;
    bit      raised;

    raised = axi_req.ar_valid && !ar_held;
    if (raised && classify_read(axi_req.ar.addr, axi_req.ar.len, 1'b0, access)) begin
      if (access.kind == ACCESS_DATA) check_data_read(access, axi_req.ar.addr, 1'b0);
    end
    if (axi_req.ar_valid && axi_rsp.ar_ready) begin
      if (classify_read(axi_req.ar.addr, axi_req.ar.len, 1'b1, access)) begin
        if (access.kind == ACCESS_DATA) check_data_read(access, axi_req.ar.addr, 1'b1);
        read_q.push_back(access);
      end
    end
    ar_held = axi_req.ar_valid && !axi_rsp.ar_ready;

    if (axi_rsp.r_valid && axi_req.r_ready) begin
      if (read_q.size() == 0) begin
        fail("R beat with no read outstanding");
        return;
      end
      // PDMA_COUNTS counts every R beat that carries an error
      if (axi_rsp.r.resp != 2'b00) begin
        model.count_axi_error();
        if (!read_q[0].error && read_q[0].kind == ACCESS_DATA) begin
          if (read_q[0].job.error == JOB_CAUSE_NONE) read_q[0].job.error_cycle = edges;
          read_q[0].job.note_error(JOB_CAUSE_AXI_DATA);
        end
        read_q[0].error = 1'b1;
      end
      if (axi_rsp.r.last) begin
        access = read_q.pop_front();
        if (access.error) begin
          if (access.kind == ACCESS_DESC && !access.job.desc_error) begin
            fail($sformatf("error on the descriptor read of %s, none planted", access.job.describe()
                 ));
          end
        end
      end
    end
  endfunction

  // The job whose status a write at addr carries
  function automatic hw_ref_pdma_job status_job(logic [31:0] addr);
    for (int unsigned c = 0; c < Clusters; c++) begin
      if (status_next[c] < ring_jobs[c].size() &&
          ring_jobs[c][status_next[c]].status_addr() == addr) begin
        return ring_jobs[c][status_next[c]];
      end
    end
    return null;
  endfunction

  function automatic void job_written(hw_ref_pdma_job job);
    model.job_end(job);
    status_next[job.cluster]++;
    if (job.status_error) begin
      error_min += 1;
      error_max += 1;
    end else begin
      done_min += job.irq_done();
      done_max += job.irq_done();
      error_min += (job.end_status == STATUS_ERROR);
      error_max += (job.end_status == STATUS_ERROR);
    end
  endfunction

  // AXI writes: answers first, then new addresses, then address and data paired
  function automatic void watch_writes();
    access_t        access;
    address_t       address;
    beat_t          beat;
    log_write_t     entry;
    hw_ref_pdma_job job;

    // A status address taken in the cycle of a log answer counts as too early
    if (axi_req.aw_valid && axi_rsp.aw_ready) begin
      address.addr = axi_req.aw.addr;
      address.len  = axi_req.aw.len;
      aw_q.push_back(address);
      if (in_log_ring(address.addr) && log_unissued != 0) log_unissued--;
      job = status_job(address.addr);
      if (job != null) begin
        if (!job.ended) fail($sformatf("status of %s written before its end", job.describe()));
        if (job.log_open != 0) begin
          fail($sformatf(
               "status of %s written with %0d log writes unanswered", job.describe(), job.log_open
               ));
        end
      end
    end

    if (axi_rsp.b_valid && axi_req.b_ready) begin
      if (b_q.size() == 0) begin
        fail("B answer with no write outstanding");
        return;
      end
      access = b_q.pop_front();
      if (axi_rsp.b.resp != 2'b00) model.count_axi_error();
      if (access.kind == ACCESS_LOG && access.job == null) begin
        if (axi_rsp.b.resp != 2'b00) fail("error answer on a log write not planted");
      end else if (access.kind == ACCESS_LOG) begin
        access.job.log_open--;
        if (axi_rsp.b.resp != 2'b00) begin
          if (access.job.error == JOB_CAUSE_NONE) access.job.error_cycle = edges;
          access.job.note_error(JOB_CAUSE_AXI_LOG);
        end
      end else begin
        if (axi_rsp.b.resp != 2'b00 && !access.job.status_error) begin
          fail($sformatf("error on the status write of %s, none planted", access.job.describe()));
        end
        job_written(access.job);
      end
    end

    if (axi_req.w_valid && axi_rsp.w_ready) begin
      beat.data = axi_req.w.data;
      beat.strb = axi_req.w.strb;
      beat.last = axi_req.w.last;
      w_q.push_back(beat);
    end

    while (aw_q.size() != 0 && w_q.size() != 0) begin
      address = aw_q.pop_front();
      beat    = w_q.pop_front();
      if (address.len != 0 || !beat.last) begin
        fail($sformatf("write at %08h of %0d beats", address.addr, address.len + 1));
      end
      if (log_q.size() != 0 && log_q[0].addr == address.addr) begin
        entry = log_q.pop_front();
        if (beat.strb != PdmaLogStrobe || beat.data != AxiDataWidth'(entry.record)) begin
          fail($sformatf(
               "log record at %08h is %032h strobe %04h, want %032h",
               address.addr,
               beat.data,
               beat.strb,
               entry.record
               ));
        end
        log_checked++;
        access.kind = ACCESS_LOG;
        access.job  = entry.job;
        b_q.push_back(access);
        continue;
      end
      if (log_loose && log_q.size() == 0 && in_log_ring(address.addr)) begin
        if (beat.strb != PdmaLogStrobe) begin
          fail($sformatf("log record at %08h with strobe %04h", address.addr, beat.strb));
        end
        loose_writes++;
        access.kind = ACCESS_LOG;
        access.job  = null;
        b_q.push_back(access);
        continue;
      end
      job = status_job(address.addr);
      if (job == null) begin
        fail($sformatf(
             "write at %08h is neither the next log record (%s) nor a due status",
             address.addr,
             (log_q.size() != 0) ? $sformatf(
                 "%08h", log_q[0].addr
             ) : "none"
             ));
        return;
      end
      if (beat.strb != PdmaStatusStrobe || beat.data[63:0] != job.status_beat()) begin
        fail($sformatf(
             "status of %s is %016h strobe %04h, want %016h",
             job.describe(),
             beat.data[63:0],
             beat.strb,
             job.status_beat()
             ));
      end
      access.kind = ACCESS_STATUS;
      access.job  = job;
      b_q.push_back(access);
    end
  endfunction

  // Job events taken by the unit
  function automatic void watch_events();
    job_event_t          taken;
    hw_ref_pdma_job      job;
    scan_result_fields_t result;
    log_write_t          entry;
    int unsigned         cluster;
    if (!(event_valid && event_ready)) return;
    taken   = event_q.pop_front();
    cluster = taken.cluster;
    job     = sched_job[cluster];
    events_taken++;
    if (taken.kind == JOB_EVENT_END) begin
      job.take_end(taken.status, taken.cause);
      sched_state[cluster] = JOB_NONE;
      sched_job[cluster]   = null;
      end_queued[cluster]  = 1'b0;
      end_taken[cluster]   = 2;
      return;
    end
    answers_queued[cluster]--;
    if (!job.take_answer(taken, result)) return;

    // Near a full record buffer the unit may write or drop the record, so
    // the log is followed loosely until the next quiet point
    if (log_loose || log_unissued >= PdmaLogBuffer - 1) begin
      if (!log_loose) begin
        log_loose        = 1'b1;
        loose_failing    = 0;
        loose_writes     = 0;
        loose_tail_start = model.log.tail;
        loose_drop_start = model.log.dropped;
      end
      model.log.seq = model.log.seq + 1;
      loose_failing++;
      return;
    end
    if (model.log.add(job, result, entry.addr, entry.record)) begin
      entry.job = job;
      log_q.push_back(entry);
      job.log_open++;
      log_unissued++;
    end
  endfunction

  // Packet flits in the order taken, on time and back to back
  function automatic void watch_flits();
    taken_t    front;
    pkt_flit_t want;
    if (taken_q.size() == 0) begin
      if (flit_valid) fail("flit offered with no packet taken");
      return;
    end
    front = taken_q[0];
    if (!flit_valid) begin
      if (front.flits != 0) begin
        fail($sformatf(
             "%s packet %0d stalls after %0d flits", front.job.describe(), front.packet, front.flits
             ));
      end else if (edges >= front.deadline) begin
        fail($sformatf(
             "%s packet %0d: no head by cycle %0d",
             front.job.describe(),
             front.packet,
             front.deadline
             ));
      end
      return;
    end
    if (!flit_ready) return;
    want = front.job.flit(front.packet, front.flits);
    if (flit != want) begin
      fail($sformatf(
           "%s packet %0d flit %0d is %0b%0b %016h, want %0b%0b %016h",
           front.job.describe(),
           front.packet,
           front.flits,
           flit.head,
           flit.tail,
           flit.payload,
           want.head,
           want.tail,
           want.payload
           ));
    end
    flits_streamed++;
    taken_q[0].flits++;
    if (!flit.tail) return;
    void'(taken_q.pop_front());
    inflight[front.cluster]--;
    packets_streamed++;
    last_tail_edge = edges;
    if (taken_q.size() != 0) begin
      taken_q[0].deadline = ((taken_q[0].taken > edges) ? taken_q[0].taken : edges) + 2;
    end
    answer_packet(front);
  endfunction

  // The next job of a ring that reaches the scheduler
  function automatic hw_ref_pdma_job next_offer(int unsigned cluster);
    while (offer_next[cluster] < ring_jobs[cluster].size()) begin
      hw_ref_pdma_job job;
      job = ring_jobs[cluster][offer_next[cluster]];
      offer_next[cluster]++;
      if (job.offered()) return job;
    end
    return null;
  endfunction

  // Offers, admissions, stops, takes and packet information, one cluster
  function automatic void watch_cluster(int unsigned c);
    hw_ref_pdma_job job;
    pdma_pkt_t      want;
    taken_t         entry;

    // Fence from the test
    if (fence_request[c] && !fenced[c]) begin
      fenced[c] = 1'b1;
      if (sched_state[c] == JOB_READY) end_now(c, STATUS_FENCED, JOB_CAUSE_NONE);
      else if (sched_state[c] == JOB_ADMITTED) sched_state[c] = JOB_ENDING;
    end else if (!fence_request[c]) begin
      fenced[c] = 1'b0;
    end

    // The cycle of the end event's take, then the cycle after it
    if (end_taken[c] == 2) begin
      end_taken[c] = 1;
      return;
    end
    if (end_taken[c] == 1) begin
      end_taken[c] = 0;
      if (job_valid[c]) fail($sformatf("job_valid[%0d] high in the cycle after its end", c));
      return;
    end

    if (ready_probe[c]) begin
      ready_probe[c] = 1'b0;
      if (cycle < staging_filled) begin
        fill_misses += !pkt_valid[c];
      end else if (pkt_valid[c]) begin
        ready_hits++;
      end else begin
        ready_misses++;
        $display(
            "pdma staging: cluster %0d packet %0d not ready the cycle after the take of packet %0d, cycle %0d",
            c, sched_next[c], sched_next[c] - 1, cycle);
      end
    end

    if (setup_check[c]) begin
      setup_check[c] = 1'b0;
      want = expected_info(sched_job[c], 0);
      if (!pkt_valid[c] || pkt_info[c] != want) begin
        fail($sformatf(
             "%s: SCAN_SETUP not offered the cycle after admission (valid %0b info %p)",
             sched_job[c].describe(),
             pkt_valid[c],
             pkt_info[c]
             ));
      end
    end

    // New job
    if (sched_state[c] == JOB_NONE) begin
      if (pkt_valid[c]) fail($sformatf("pkt_valid[%0d] with no admitted job", c));
      if (job_stop[c]) fail($sformatf("job_stop[%0d] with no job", c));
      if (!job_valid[c]) return;
      job = next_offer(c);
      if (job == null) begin
        fail($sformatf("job_valid[%0d] with no well-formed descriptor pending", c));
        return;
      end
      if (status_next[c] != job.serial) begin
        fail($sformatf(
             "%s offered before the status write of job %0d was answered",
             job.describe(),
             status_next[c]
             ));
      end
      if (job_cost[c] != job.desc.ctrl.cost) begin
        fail($sformatf("%s offered with cost %0d", job.describe(), job_cost[c]));
      end
      sched_job[c]   = job;
      sched_state[c] = JOB_READY;
      sched_next[c]  = 0;
      stopped[c]     = 1'b0;
      admitted[c]    = 1'b0;
      if (fenced[c]) end_now(c, STATUS_FENCED, JOB_CAUSE_NONE);
      else if (job.desc.ctrl.cost > budget) end_now(c, STATUS_ERROR, JOB_CAUSE_OVER_BUDGET);
      else ready_q.push_back(c);
      return;
    end

    job = sched_job[c];
    if (sched_state[c] == JOB_READY && !job_valid[c]) begin
      fail($sformatf("%s withdrawn before admission", job.describe()));
    end
    if (job_valid[c] && job_cost[c] != job.desc.ctrl.cost) begin
      fail($sformatf("%s cost changed to %0d", job.describe(), job_cost[c]));
    end

    if (job_admit[c]) begin
      if (!job_valid[c]) fail($sformatf("%s admitted without job_valid", job.describe()));
      drop_ready(c);
      sched_state[c] = JOB_ADMITTED;
      admitted[c]    = 1'b1;
      admitted_cost += job.desc.ctrl.cost;
      setup_check[c] = 1'b1;
    end

    if (job_stop[c]) begin
      if (stopped[c]) fail($sformatf("%s stopped twice", job.describe()));
      if (pkt_valid[c]) fail($sformatf("%s: job_stop with pkt_valid high", job.describe()));
      if (sched_state[c] != JOB_READY && sched_next[c] >= job.packets()) begin
        fail($sformatf("%s: job_stop after its last packet was taken", job.describe()));
      end
      stopped[c] = 1'b1;
      if (sched_state[c] == JOB_READY) end_now(c, STATUS_OK, JOB_CAUSE_NONE);
      else if (sched_state[c] == JOB_ADMITTED) sched_state[c] = JOB_ENDING;
    end else if (stopped[c] && pkt_valid[c]) begin
      fail($sformatf("%s offers a packet after its stop", job.describe()));
    end

    if (pkt_valid[c] && sched_state[c] == JOB_READY && !job_admit[c]) begin
      fail($sformatf("%s offers a packet before admission", job.describe()));
    end
    if (pkt_valid[c] && !stopped[c] && sched_next[c] >= job.packets() && !job_admit[c]) begin
      fail($sformatf("%s offers a packet past its last", job.describe()));
    end

    if (take_valid && take_cluster == c) begin
      if (stopped[c]) fail($sformatf("%s taken in or after the cycle of its stop", job.describe()));
      if (offer_valid_q[c] && !pkt_valid[c]) withdrawn_takes++;
      want = expected_info(job, sched_next[c]);
      if (!offer_valid_q[c] || offer_info_q[c] != want) begin
        fail($sformatf(
             "%s packet %0d taken with valid %0b info %p offered, want %p",
             job.describe(),
             sched_next[c],
             offer_valid_q[c],
             offer_info_q[c],
             want
             ));
      end
      entry.cluster  = c;
      entry.packet   = sched_next[c];
      entry.job      = job;
      entry.taken    = edges;
      entry.deadline = ((edges > last_tail_edge) ? edges : last_tail_edge) + 2;
      entry.flits    = 0;
      taken_q.push_back(entry);
      answers_reserved[c] += want.answers;
      inflight[c]++;
      if (sched_next[c] >= 1 && sched_next[c] < job.data_packets()) ready_probe[c] = 1'b1;
      sched_next[c]++;
      if (sched_next[c] == job.packets()) sched_state[c] = JOB_ENDING;
    end
  endfunction

  // Answers that have come back, then ends of jobs with nothing left
  function automatic void finish_jobs();
    for (int unsigned c = 0; c < Clusters; c++) begin
      while (pending[c].size() != 0 && pending[c][0].due <= edges) begin
        event_q.push_back(pending[c].pop_front().answer);
        answers_pending[c]--;
        answers_queued[c]++;
      end
    end
    for (int unsigned c = 0; c < Clusters; c++) begin
      if (sched_state[c] != JOB_ENDING || end_queued[c] || inflight[c] != 0) continue;
      if (chosen && chosen_cluster == c) continue;
      if (fenced[c]) begin
        answers_pending[c] -= pending[c].size();
        pending[c].delete();
      end
      if (pending[c].size() != 0) continue;
      event_q.push_back(end_event(c, fenced[c] ? STATUS_FENCED : STATUS_OK, JOB_CAUSE_NONE));
      end_queued[c] = 1'b1;
      if (admitted[c]) admitted_cost -= sched_job[c].desc.ctrl.cost;
      admitted[c] = 1'b0;
    end
  endfunction

  // A lower budget ends every ready job above it
  function automatic void check_budget();
    if (!budget_written) return;
    budget_written = 1'b0;
    for (int unsigned c = 0; c < Clusters; c++) begin
      if (sched_state[c] == JOB_READY && sched_job[c].desc.ctrl.cost > budget) begin
        end_now(c, STATUS_ERROR, JOB_CAUSE_OVER_BUDGET);
      end
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_reset();
      read_q.delete();
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      log_q.delete();
      ar_held      = 1'b0;
      quiet_since  = cycle;
      log_unissued = 0;
      log_loose    = 1'b0;
    end else begin
      edges++;
      watch_writes();
      watch_reads();
      watch_events();
      watch_flits();
      for (int unsigned c = 0; c < Clusters; c++) watch_cluster(c);
      for (int unsigned c = 0; c < Clusters; c++) begin
        offer_valid_q[c] = pkt_valid[c];
        offer_info_q[c]  = pkt_info[c];
      end
      check_budget();
      finish_jobs();
      if (axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid || axi_rsp.r_valid ||
          axi_rsp.b_valid || read_q.size() != 0 || b_q.size() != 0 || event_q.size() != 0 ||
          taken_q.size() != 0) begin
        quiet_since = cycle;
      end
    end
  end

  // ==========================================================================
  // Interrupts, reset and unknown values
  // ==========================================================================

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (job_valid !== '0 || pkt_valid !== '0 || job_stop !== '0)
        fail("job outputs high in reset");
      if (flit_valid !== 1'b0 || event_ready !== 1'b0) fail("flit or event handshake in reset");
      if (irq_event !== '0) fail("interrupt event in reset");
    end else begin
      if ($isunknown({job_valid, job_stop, pkt_valid, flit_valid, event_ready, irq_event})) begin
        fail("control output unknown");
      end
      if (flit_valid && $isunknown(flit)) fail("flit unknown");
      if (event_valid && !event_ready) begin
        fail($sformatf(
             "job event %s of cluster %0d (%s) offered and not taken in its cycle, %0d log records unwritten",
             job_event.kind.name(),
             job_event.cluster,
             job_event.mtype.name(),
             log_unissued
             ));
      end
      if ((irq_event & ~(8'h1 << IRQ_JOB_DONE | 8'h1 << IRQ_JOB_ERROR)) != '0) begin
        fail($sformatf("interrupt events %02h outside bits 4 and 5", irq_event));
      end
      done_pulses += irq_event[IRQ_JOB_DONE];
      error_pulses += irq_event[IRQ_JOB_ERROR];
    end
  end

  a_flit_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flit_valid && !flit_ready |=> flit_valid && $stable(
      flit
  ))
  else fail("flit dropped or changed before flit_ready");

  // ==========================================================================
  // Register host
  // ==========================================================================

  // One process drives the register bus, and callers hand it their access.
  // A task is copied into every call site by Verilator, so the bus sequence
  // stays in one place and a call site is only a handshake.
  logic                           call_write;
  logic        [RegAddrWidth-1:0] call_addr;
  logic        [            31:0] call_wdata;
  host_e                          call_host;
  bit                             call_now;
  logic        [            31:0] call_data;
  logic                           call_error;
  int unsigned                    call_seq = 0;
  int unsigned                    call_done = 0;

  task automatic reg_access(logic write, logic [RegAddrWidth-1:0] address, logic [31:0] wdata,
                            host_e host, output logic [31:0] data, output logic error);
    wait (call_done == call_seq);
    call_write = write;
    call_addr  = address;
    call_wdata = wdata;
    call_host  = host;
    call_seq++;
    wait (call_done == call_seq);
    data  = call_data;
    error = call_error;
  endtask

  // The request is on the bus for one cycle and its answer is read in the next
  initial begin
    reg_req = '0;
    forever begin
      wait (call_seq != call_done);
      if (!call_now) @(posedge clk_i);
      call_now = 1'b0;
      reg_req       <= '0;
      reg_req.valid <= 1'b1;
      reg_req.write <= call_write;
      reg_req.host  <= call_host;
      reg_req.addr  <= call_addr;
      reg_req.wdata <= call_wdata;
      @(posedge clk_i);
      reg_req <= '0;
      @(posedge clk_i);
      call_data  = reg_rsp.rdata;
      call_error = reg_rsp.error;
      call_done  = call_seq;
    end
  end

  function automatic string reg_name(logic [RegAddrWidth-1:0] address);
    int unsigned cluster;
    case (model.decode(
        address, cluster
    ))
      PDMA_REG_STATUS:      return "PDMA_STATUS";
      PDMA_REG_CTRL:        return "PDMA_CTRL";
      PDMA_REG_COUNTS:      return "PDMA_COUNTS";
      PDMA_REG_JOBS:        return "PDMA_JOBS";
      PDMA_REG_LOG_BASE:    return "LOG_BASE";
      PDMA_REG_LOG_SIZE:    return "LOG_SIZE";
      PDMA_REG_LOG_HEAD:    return "LOG_HEAD";
      PDMA_REG_LOG_TAIL:    return "LOG_TAIL";
      PDMA_REG_LOG_DROPPED: return "LOG_DROPPED";
      PDMA_REG_RING_BASE:   return $sformatf("RING_BASE[%0d]", cluster);
      PDMA_REG_RING_SIZE:   return $sformatf("RING_SIZE[%0d]", cluster);
      PDMA_REG_RING_TAIL:   return $sformatf("RING_TAIL[%0d]", cluster);
      PDMA_REG_RING_CTRL:   return $sformatf("RING_CTRL[%0d]", cluster);
      default:              return $sformatf("%03h", address);
    endcase
  endfunction

  function automatic logic [RegAddrWidth-1:0] ring_reg(logic [RegAddrWidth-1:0] base,
                                                       int unsigned cluster);
    return base + RegAddrWidth'(RingRegStride * cluster);
  endfunction

  // An access checked against the model, which takes it at the same time.
  // It runs in a process of its own, for the same reason as the bus.
  logic                           check_write;
  logic        [RegAddrWidth-1:0] check_addr;
  logic        [            31:0] check_wdata;
  host_e                          check_host;
  logic        [            31:0] check_rmask;
  int unsigned                    check_calls = 0;
  int unsigned                    check_returns = 0;

  initial begin
    forever begin
      wait (check_calls != check_returns);
      do_reg_checked(check_write, check_addr, check_wdata, check_host, check_rmask);
      check_returns++;
    end
  end

  task automatic reg_checked(logic write, logic [RegAddrWidth-1:0] address, logic [31:0] wdata,
                             host_e host, input logic [31:0] rmask = '1);
    int unsigned ticket;
    while (check_returns != check_calls) wait (check_returns == check_calls);
    check_write = write;
    check_addr  = address;
    check_wdata = wdata;
    check_host  = host;
    check_rmask = rmask;
    ticket      = ++check_calls;
    wait (check_returns >= ticket);
  endtask

  task automatic do_reg_checked(logic write, logic [RegAddrWidth-1:0] address, logic [31:0] wdata,
                                host_e host, logic [31:0] rmask);
    pdma_answer_t        want;
    logic         [31:0] data;
    logic                error;
    want = model.access(host, lock_owner, write, address, wdata);
    reg_access(write, address, wdata, host, data, error);
    if (want.error_known && error !== want.error) begin
      fail($sformatf(
           "%s %s of %s by %s answered error %0b, want %0b",
           write ? "write" : "read",
           write ? $sformatf(
               "%08h", wdata
           ) : "",
           reg_name(
               address
           ),
           host.name(),
           error,
           want.error
           ));
    end
    if (!write && ((data ^ want.rdata) & want.rmask & rmask) != 0) begin
      fail($sformatf(
           "%s reads %08h, want %08h under mask %08h",
           reg_name(
               address
           ),
           data,
           want.rdata,
           want.rmask & rmask
           ));
    end
  endtask

  task automatic reg_write(logic [RegAddrWidth-1:0] address, logic [31:0] wdata);
    reg_checked(1'b1, address, wdata, lock_owner);
  endtask

  task automatic reg_read(logic [RegAddrWidth-1:0] address, output logic [31:0] data);
    logic error;
    reg_access(1'b0, address, '0, (cycle % 2) ? HOST_JTAG : HOST_APB, data, error);
    if (error !== 1'b0) fail($sformatf("read of %s answered error", reg_name(address)));
  endtask

  // ==========================================================================
  // Steps
  // ==========================================================================

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk_i);
  endtask

  task automatic fabric_reset(int unsigned cycles);
    @(negedge clk_i);
    rst_ni = 1'b0;
    repeat (cycles) @(negedge clk_i);
    clear_books();
    rst_ni = 1'b1;
  endtask

  task automatic setup_ring(int unsigned cluster, int unsigned size);
    reg_write(ring_reg(REG_RING_BASE, cluster), ring_base(cluster));
    reg_write(ring_reg(REG_RING_SIZE, cluster), size);
    reg_write(ring_reg(REG_RING_CTRL, cluster), 32'h1);
  endtask

  task automatic setup_log(int unsigned size);
    reg_write(REG_LOG_BASE, LogRegion);
    reg_write(REG_LOG_SIZE, size);
  endtask

  // A job written at the next free ring position, not yet published
  function automatic hw_ref_pdma_job new_job(
      int unsigned cluster, int unsigned chain_length, int unsigned patterns, int unsigned cost,
      bit irq = 1'b0, bit stop = 1'b0, int unsigned fail_percent = 20);
    hw_ref_pdma_job  job;
    hw_ref_pdma_ring ring;
    int unsigned     index;
    ring = model.rings[cluster];
    index = (ring.tail + staged[cluster]) % ring.size;
    job = new(
        cluster,
        index,
        ring_jobs[cluster].size(),
        MeshX,
        ring.desc_addr(
            index
        ),
        data_next[cluster],
        chain_length,
        patterns,
        cost,
        irq,
        stop,
        fail_percent
    );
    data_next[cluster] += SlotBytes * job.data_packets() + SlotBytes;
    staged[cluster]++;
    ring_jobs[cluster].push_back(job);
    return job;
  endfunction

  // Memory image of a job, once its form and faults are set
  function automatic void do_store_job(hw_ref_pdma_job job);
    for (int unsigned w = 0; w < 4; w++)
    u_mem.write32(job.desc_addr + 4 * w, pdma_desc_word(job.desc, w));
    for (int unsigned w = 0; w < 4; w++)
    u_mem.write32(job.desc_addr + 16 + 4 * w, job.spare_words[w]);
    foreach (job.slices[i]) u_mem.write64(job.data_base + 8 * i, job.slices[i]);
    if (!job.offered()) job.end_unoffered();
  endfunction

  task automatic publish(int unsigned cluster);
    hw_ref_pdma_ring ring;
    ring = model.rings[cluster];
    reg_write(ring_reg(REG_RING_TAIL, cluster), (ring.tail + staged[cluster]) % ring.size);
    staged[cluster] = 0;
  endtask

  // A job stored and published at once
  task automatic run_job(hw_ref_pdma_job job);
    store_job(job);
    publish(job.cluster);
  endtask

  task automatic wait_ended(int unsigned cluster, int unsigned count, string what);
    longint unsigned start;
    start = cycle;
    while (status_next[cluster] < count) begin
      @(posedge clk_i);
      if (cycle - start > 200_000)
        fail($sformatf(
             "%s: ring %0d ended %0d of %0d jobs", what, cluster, status_next[cluster], count));
    end
  endtask

  function automatic bit rings_idle();
    for (int unsigned c = 0; c < Clusters; c++) begin
      if (model.rings[c].pending() || sched_state[c] != JOB_NONE) return 1'b0;
    end
    return u_mem.reads_outstanding == 0 && u_mem.writes_outstanding == 0;
  endfunction

  // Nothing moves for 50 cycles and no ring has work
  task automatic wait_idle(string what);
    longint unsigned start;
    start = cycle;
    while (!(rings_idle() && cycle - quiet_since >= 50)) begin
      @(posedge clk_i);
      if (cycle - start > 300_000) fail($sformatf("%s: unit not idle", what));
    end
  endtask

  // Every register at a quiet point
  task automatic do_check_regs();
    logic [31:0] data;
    reg_checked(1'b0, REG_PDMA_STATUS, '0, HOST_APB);
    reg_checked(1'b0, REG_PDMA_COUNTS, '0, HOST_JTAG);
    reg_checked(1'b0, REG_PDMA_JOBS, '0, HOST_APB);
    reg_checked(1'b0, REG_LOG_BASE, '0, HOST_APB);
    reg_checked(1'b0, REG_LOG_SIZE, '0, HOST_JTAG);
    reg_checked(1'b0, REG_LOG_HEAD, '0, HOST_APB);
    reg_checked(1'b0, REG_LOG_TAIL, '0, HOST_APB);
    reg_checked(1'b0, REG_LOG_DROPPED, '0, HOST_JTAG);
    for (int unsigned c = 0; c < Clusters; c++) begin
      hw_ref_pdma_ring        ring;
      logic            [31:0] mask;
      ring = model.rings[c];
      // A stopped ring with jobs left may hold a descriptor already fetched
      mask = (ring.head == ring.tail) ? '1 : ~32'(1 << 10);
      reg_checked(1'b0, ring_reg(REG_RING_BASE, c), '0, HOST_APB);
      reg_checked(1'b0, ring_reg(REG_RING_SIZE, c), '0, HOST_JTAG);
      reg_checked(1'b0, ring_reg(REG_RING_TAIL, c), '0, HOST_APB);
      reg_checked(1'b0, ring_reg(REG_RING_CTRL, c), '0, HOST_APB, mask);
    end
  endtask

  // Descriptors of ended jobs: words 0 to 3, 6 and 7 untouched, 4 and 5 the status
  task automatic check_descriptors();
    logic [31:0] word;
    for (int unsigned c = 0; c < Clusters; c++) begin
      for (int unsigned s = 0; s < status_next[c]; s++) begin
        hw_ref_pdma_job        job;
        logic           [63:0] beat;
        bit                    reused;
        job    = ring_jobs[c][s];
        reused = 1'b0;
        for (int unsigned later = s + 1; later < ring_jobs[c].size(); later++) begin
          if (ring_jobs[c][later].desc_addr == job.desc_addr) reused = 1'b1;
        end
        if (reused) continue;
        beat = job.status_error ? {job.spare_words[1], job.spare_words[0]} : job.status_beat();
        for (int unsigned w = 0; w < PdmaDescWords; w++) begin
          logic [31:0] want;
          u_mem.read32(job.desc_addr + 4 * w, word);
          if (w < 4) want = pdma_desc_word(job.desc, w);
          else if (w == 4) want = beat[31:0];
          else if (w == 5) want = beat[63:32];
          else want = job.spare_words[w-4];
          if (word != want)
            fail($sformatf(
                 "%s descriptor word %0d is %08h, want %08h", job.describe(), w, word, want));
        end
      end
    end
  endtask

  task automatic check_irqs();
    if (done_pulses < done_min || done_pulses > done_max || error_pulses < error_min ||
        error_pulses > error_max) begin
      fail($sformatf(
           "interrupt pulses: %0d done, %0d error, want %0d..%0d and %0d..%0d",
           done_pulses,
           error_pulses,
           done_min,
           done_max,
           error_min,
           error_max
           ));
    end
  endtask

  // Quiet point: idle, then registers, descriptors and interrupts
  task automatic do_settle(string what);
    logic [31:0] tail;
    logic [31:0] dropped;
    wait_idle(what);

    // After loose following, the records written and dropped must add up
    // to the failing results taken meanwhile
    if (log_loose) begin
      reg_read(REG_LOG_TAIL, tail);
      reg_read(REG_LOG_DROPPED, dropped);
      if (model.log.size >= 2 &&
          (tail[15:0] + model.log.size - loose_tail_start) % model.log.size !=
          loose_writes % model.log.size) begin
        fail($sformatf(
             "LOG_TAIL moved from %0d to %0d with %0d records written",
             loose_tail_start,
             tail[15:0],
             loose_writes
             ));
      end
      if (dropped[15:0] < PdmaDroppedMax &&
          dropped[15:0] - loose_drop_start + loose_writes != loose_failing) begin
        fail($sformatf(
             "%0d records written and %0d dropped for %0d failing results",
             loose_writes,
             dropped[15:0] - loose_drop_start,
             loose_failing
             ));
      end
      $display("pdma log: record buffer full, %0d of %0d records dropped",
               dropped[15:0] - loose_drop_start, loose_failing);
      model.log.tail    = tail[15:0];
      model.log.dropped = dropped[15:0];
      log_loose         = 1'b0;
    end
    do_check_regs();
    check_descriptors();
    check_irqs();
    if (log_q.size() != 0) fail($sformatf("%0d log records never written", log_q.size()));
  endtask

  // The quiet-point steps run in one process and are called through a handshake
  typedef enum int unsigned {
    STEP_SETTLE,
    STEP_CHECK_REGS,
    STEP_STORE
  } step_e;

  step_e          step_kind;
  string          step_what;
  hw_ref_pdma_job step_job;
  int unsigned    step_calls = 0;
  int unsigned    step_returns = 0;

  initial begin
    forever begin
      wait (step_calls != step_returns);
      case (step_kind)
        STEP_SETTLE:     do_settle(step_what);
        STEP_CHECK_REGS: do_check_regs();
        default:         do_store_job(step_job);
      endcase
      step_returns++;
    end
  end

  task automatic step(step_e kind, string what, hw_ref_pdma_job job = null);
    int unsigned ticket;
    while (step_returns != step_calls) wait (step_returns == step_calls);
    step_kind = kind;
    step_what = what;
    step_job  = job;
    ticket    = ++step_calls;
    wait (step_returns >= ticket);
  endtask

  task automatic settle(string what);
    step(STEP_SETTLE, what);
  endtask

  task automatic check_regs();
    step(STEP_CHECK_REGS, "");
  endtask

  task automatic store_job(hw_ref_pdma_job job);
    step(STEP_STORE, "", job);
  endtask

  task automatic restart_ring(int unsigned cluster);
    reg_write(ring_reg(REG_RING_CTRL, cluster), 32'h4);
  endtask

  function automatic void set_budget(int unsigned value);
    budget         = value;
    budget_written = 1'b1;
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================

  `include "tb_pdma_tests.svh"

  // Each test body runs in its own process, so no single coroutine holds them all
  bit test_started = 1'b0;
  bit test_ended = 1'b0;

  `define TB_PDMA_TEST(name) \
  initial begin \
    wait (test_started); \
    if (test_name == `"name`") begin \
      test_``name(); \
      test_ended = 1'b1; \
    end \
  end

  `TB_PDMA_TEST(one_job)
  `TB_PDMA_TEST(all_clusters)
  `TB_PDMA_TEST(many_jobs)
  `TB_PDMA_TEST(malformed)
  `TB_PDMA_TEST(end_causes)
  `TB_PDMA_TEST(axi_desc_error)
  `TB_PDMA_TEST(axi_data_error)
  `TB_PDMA_TEST(take_at_error)
  `TB_PDMA_TEST(axi_log_error)
  `TB_PDMA_TEST(axi_status_error)
  `TB_PDMA_TEST(log_wrap)
  `TB_PDMA_TEST(reads_in_flight)
  `TB_PDMA_TEST(staging)
  `TB_PDMA_TEST(fence)
  `TB_PDMA_TEST(fabric_reset)
  `TB_PDMA_TEST(regs)
  `TB_PDMA_TEST(random)
  `TB_PDMA_TEST(answers)

  function automatic bit known_test(string name);
    string names[] = '{
        "one_job",
        "all_clusters",
        "many_jobs",
        "malformed",
        "end_causes",
        "axi_desc_error",
        "axi_data_error",
        "take_at_error",
        "axi_log_error",
        "axi_status_error",
        "log_wrap",
        "reads_in_flight",
        "staging",
        "fence",
        "fabric_reset",
        "regs",
        "random",
        "answers"
    };
    foreach (names[i]) if (names[i] == name) return 1'b1;
    return 1'b0;
  endfunction

  // A name no process takes ends the test at once
  initial begin
    wait (test_started);
    repeat (2) @(posedge clk_i);
    if (!known_test(test_name)) fail($sformatf("unknown test %s", test_name));
  end

  initial begin
    int unsigned     seed;
    longint unsigned limit;

    rst_ni = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    random_state = 32'h2545_F491 ^ seed;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "one_job";
    full_name = {"pdma_", test_name, (Clusters > 4) ? "_large" : ""};
    if ($value$plusargs("WATCHDOG=%d", limit)) watchdog = limit;

    model              = new(MeshX, MeshY);
    lock_owner         = HOST_APB;
    call_now           = 1'b0;
    take_enable        = 1'b1;
    budget             = 4095;
    budget_written     = 1'b0;
    flit_ready_percent = 100;
    answer_delay_min   = 2;
    answer_delay_max   = 12;
    done_pulses        = 0;
    error_pulses       = 0;
    done_min           = 0;
    done_max           = 0;
    error_min          = 0;
    error_max          = 0;
    packets_streamed   = 0;
    flits_streamed     = 0;
    events_taken       = 0;
    log_checked        = 0;
    ready_hits         = 0;
    withdrawn_takes    = 0;
    error_take_cluster = -1;
    ready_misses       = 0;
    fill_misses        = 0;
    staging_filled     = '1;
    for (int c = 0; c < MaxClusters; c++) begin
      take_mask[c]     = 1'b1;
      fence_request[c] = 1'b0;
      fenced[c]        = 1'b0;
    end
    clear_books();
    repeat (5) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (2) @(posedge clk_i);

    test_started = 1'b1;
    wait (test_ended);

    phase = "end";
    settle("end of test");
    if (u_mem.protocol_errors != 0)
      fail($sformatf("%0d AXI protocol errors", u_mem.protocol_errors));
    $display("pdma figures: %0d jobs ended, %0d packets, %0d flits, %0d events, %0d log records",
             model.jobs_ended, packets_streamed, flits_streamed, events_taken, log_checked);
    $display("pdma figures: most reads outstanding %0d, ready after take %0d of %0d",
             u_mem.reads_outstanding_max, ready_hits, ready_hits + ready_misses);
    $display("pdma figures: %0d takes after a withdrawn offer", withdrawn_takes);
    if (failures == 0) $display("PASS %s", full_name);
    $finish;
  end

endmodule
