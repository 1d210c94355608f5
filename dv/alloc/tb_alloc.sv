// ============================================================================
// tb_alloc.sv  Spare allocator unit testbench
// ============================================================================

module tb_alloc
  import hw_pkg::*;
  import hw_reg_pkg::*;
  import hw_ref_pkg::*;
#(
    parameter int unsigned MeshX       = SmallMeshDim,
    parameter int unsigned MeshY       = SmallMeshDim,
    parameter int unsigned Srams       = SmallSrams,
    parameter int unsigned FuseRecords = SmallRecords
);

  localparam int unsigned Clusters = MeshX * MeshY;
  localparam int unsigned StateWords = (FuseRecords + 15) / 16;
  localparam longint unsigned DefaultWatchdog = 3_000_000;
  localparam int unsigned AnswerTarget = 400;
  localparam int unsigned SettleLimit = 400_000;

  // ==========================================================================
  // Clock, reset and the unit
  // ==========================================================================

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  always #5 clk_i = !clk_i;

  reg_req_t                reg_req;
  reg_rsp_t                reg_rsp;
  host_e                   lock_owner;
  logic                    req_valid;
  logic                    req_ready;
  pkt_flit_t               req_flit;
  logic                    rsp_valid;
  logic                    rsp_ready;
  pkt_flit_t               rsp_flit;
  fuse_req_t               fuse_req;
  fuse_rsp_t               fuse_rsp;
  logic      [NumIrqs-1:0] irq_event;

  hw_alloc #(
      .MeshX      (MeshX),
      .MeshY      (MeshY),
      .Srams      (Srams),
      .FuseRecords(FuseRecords)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .reg_req_i   (reg_req),
      .reg_rsp_o   (reg_rsp),
      .lock_owner_i(lock_owner),
      .req_valid_i (req_valid),
      .req_ready_o (req_ready),
      .req_flit_i  (req_flit),
      .rsp_valid_o (rsp_valid),
      .rsp_ready_i (rsp_ready),
      .rsp_flit_o  (rsp_flit),
      .fuse_req_o  (fuse_req),
      .fuse_rsp_i  (fuse_rsp),
      .irq_event_o (irq_event)
  );

  tb_alloc_answers #(
      .MeshX      (MeshX),
      .Clusters   (Clusters),
      .FuseRecords(FuseRecords)
  ) u_answers (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(req_valid),
      .req_ready_i(req_ready),
      .req_flit_i (req_flit),
      .rsp_valid_i(rsp_valid),
      .rsp_ready_i(rsp_ready),
      .rsp_flit_i (rsp_flit)
  );

  hw_fuse_model #(
      .Records(FuseRecords)
  ) u_fuse (
      .clk_i      (clk_i),
      .host_rst_ni(rst_ni),
      .fuse_req_i (fuse_req),
      .fuse_rsp_o (fuse_rsp)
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

  // Phase changes in the log, to place an assertion message
  string logged_phase = "";

  always @(posedge clk_i) begin
    if (phase != logged_phase) begin
      $display("alloc phase: %s at cycle %0d", phase, cycle);
      logged_phase = phase;
    end
  end

  always @(posedge clk_i) begin
    cycle++;
    if (cycle > watchdog) fail($sformatf("watchdog expired after %0d cycles", watchdog));
  end

  // ==========================================================================
  // Reference model and fuse image
  // ==========================================================================

  hw_ref_alloc      model;
  hw_ref_fuse_image image;

  typedef struct {
    alloc_msg_t      msg;
    longint unsigned accepted;
    bit              boot;
  } expect_t;

  expect_t         expected      [$];
  alloc_msg_t      answer_log    [$];
  int unsigned     boot_left;

  // Answer latency from REQ accepted to RSP taken
  int unsigned     latency_count;
  longint unsigned latency_sum;
  int unsigned     latency_worst;

  // ==========================================================================
  // REQ driver
  // ==========================================================================

  typedef struct packed {
    pkt_flit_t  flit;
    logic [7:0] gap;
  } req_item_t;

  req_item_t                      req_queue        [$];
  int unsigned                    req_wait;
  bit                             offer_in_reset;
  logic        [PayloadWidth-1:0] packet_head;
  int unsigned                    packet_flits;
  int unsigned                    accepted_packets;
  int unsigned                    req_stalls;
  int unsigned                    boot_reads;

  function automatic void accept_flit(pkt_flit_t flit);
    alloc_msg_t   answer;
    alloc_class_e kind;
    if (flit.head) begin
      packet_head  = flit.payload;
      packet_flits = 0;
    end
    packet_flits++;
    if (!flit.tail) return;
    if (boot_reads < FuseRecords) fail("REQ packet taken before the boot read ended");
    kind = model.request(packet_head, packet_flits, answer);
    accepted_packets++;
    if (kind == ALLOC_ANSWER) expected.push_back('{answer, cycle, 1'b0});
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      req_wait <= 0;
      if (offer_in_reset && !req_valid && req_queue.size() != 0) begin
        req_valid <= 1'b1;
        req_flit  <= req_queue[0].flit;
        void'(req_queue.pop_front());
      end else if (!offer_in_reset) begin
        req_valid <= 1'b0;
      end
    end else begin
      if (req_valid && !req_ready) req_stalls++;
      if (!req_valid || req_ready) begin
        if (req_valid) accept_flit(req_flit);
        req_valid <= 1'b0;
        req_flit  <= pkt_flit_t'({$urandom, $urandom, $urandom});
        if (req_queue.size() != 0) begin
          if (32'(req_queue[0].gap) > req_wait) begin
            req_wait <= req_wait + 1;
          end else begin
            req_valid <= 1'b1;
            req_flit  <= req_queue[0].flit;
            req_wait  <= 0;
            void'(req_queue.pop_front());
          end
        end
      end
    end
  end

  function automatic bit driver_idle();
    return req_queue.size() == 0 && !req_valid;
  endfunction

  // ==========================================================================
  // RSP monitor with random back-pressure
  // ==========================================================================

  int unsigned                       rsp_ready_percent = 100;
  bit                                rsp_stall = 1'b0;
  logic                              rsp_waiting = 1'b0;
  pkt_flit_t                         rsp_held;

  // Emulated caches: next sequence number and outstanding request per cluster
  logic            [   TagWidth-1:0] lrc_seq                 [Clusters];
  bit                                lrc_out                 [Clusters];
  logic            [RepairWidth-1:0] lrc_repair              [Clusters];
  logic            [   TagWidth-1:0] lrc_tag                 [Clusters];
  longint unsigned                   lrc_sent                [Clusters];

  function automatic string show_msg(logic [PayloadWidth-1:0] payload);
    head_t head;
    head = head_t'(payload);
    return $sformatf(
        "%s dst %0d.%0d.%0d tag %02h fields %08h (%016h)",
        head.mtype.name(),
        head.dst.x,
        head.dst.y,
        head.dst.port,
        head.tag,
        head.fields,
        payload
    );
  endfunction

  function automatic void receive(pkt_flit_t flit);
    expect_t                    want;
    logic    [PayloadWidth-1:0] payload;
    if (!flit.head || !flit.tail)
      fail($sformatf("RSP flit head %0b tail %0b, want a one-flit packet", flit.head, flit.tail));
    if (expected.size() == 0) begin
      fail($sformatf("unexpected RSP %s", show_msg(flit.payload)));
      return;
    end
    want    = expected.pop_front();
    payload = model.head_payload(want.msg);
    if (flit.payload !== payload) begin
      fail($sformatf("RSP %s, want %s", show_msg(flit.payload), show_msg(payload)));
    end
    if (want.boot) begin
      boot_left--;
      if (boot_left == 0) model.boot_done = 1'b1;
      return;
    end
    answer_log.push_back(want.msg);
    latency_count++;
    latency_sum += cycle - want.accepted;
    if (int'(cycle - want.accepted) > latency_worst) latency_worst = int'(cycle - want.accepted);
    if (lrc_out[want.msg.cluster] && want.msg.tag == lrc_seq[want.msg.cluster]) begin
      lrc_out[want.msg.cluster] = 1'b0;
      lrc_seq[want.msg.cluster]++;
    end
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_waiting <= 1'b0;
    end else begin
      if (rsp_valid && rsp_ready) receive(rsp_flit);
      if (rsp_waiting && (!rsp_valid || rsp_flit != rsp_held)) begin
        fail("RSP flit dropped or changed before rsp_ready_i");
      end
      rsp_waiting <= rsp_valid && !rsp_ready;
      rsp_held    <= rsp_flit;
    end
    rsp_ready <= !rsp_stall && ($urandom_range(99) < rsp_ready_percent);
  end

  // ==========================================================================
  // Fuse, interrupt and reset monitors
  // ==========================================================================

  alloc_fuse_op_t prog_ops       [$];
  logic           strobe_prev;
  fuse_req_t      strobe_req;
  int unsigned    strobe_cycles;
  int unsigned    irq_error_seen;
  int unsigned    irq_done_seen;

  // Strobe and pulse lengths seen since the last check, for the timing tests
  int unsigned    read_strobes   [$];
  int unsigned    write_pulses   [$];

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      strobe_prev   <= 1'b0;
      strobe_cycles <= 0;
      if (req_ready !== 1'b0) fail("req_ready_o high in reset");
      if (rsp_valid !== 1'b0) fail("rsp_valid_o high in reset");
      if (fuse_req.strobe !== 1'b0) fail("fuse strobe in reset");
      if (irq_event !== '0) fail("interrupt event in reset");
    end else begin
      if ($isunknown({req_ready, rsp_valid, fuse_req.strobe, irq_event}))
        fail("control output unknown");
      if (rsp_valid && $isunknown(rsp_flit)) fail("RSP flit unknown");
      if ((irq_event & ~(NumIrqs'(1) << IRQ_ALLOC_ERROR | NumIrqs'(1) << IRQ_FUSE_DONE)) != 0) begin
        fail($sformatf("interrupt events %02h outside bits 6 and 7", irq_event));
      end
      if (irq_event[IRQ_ALLOC_ERROR]) irq_error_seen++;
      if (irq_event[IRQ_FUSE_DONE]) irq_done_seen++;

      // An access is taken when its strobe falls, and the macro model reports one cut by a reset
      strobe_prev <= fuse_req.strobe;
      if (fuse_req.strobe) begin
        strobe_req    <= fuse_req;
        strobe_cycles <= strobe_prev ? strobe_cycles + 1 : 1;
      end else if (strobe_prev) begin
        alloc_fuse_op_t op;
        op = '{strobe_req.write, strobe_req.record, strobe_req.write ? strobe_req.bit_index : 5'd0};
        if (strobe_req.write) write_pulses.push_back(strobe_cycles);
        else read_strobes.push_back(strobe_cycles);
        if (boot_reads < FuseRecords) begin
          if (op.write || 32'(op.record) != boot_reads) begin
            fail($sformatf(
                 "boot read %0d: %s of record %0d",
                 boot_reads,
                 op.write ? "write" : "read",
                 op.record
                 ));
          end
          boot_reads++;
        end else begin
          prog_ops.push_back(op);
        end
      end
    end
  end

  // ==========================================================================
  // Register access
  // ==========================================================================

  // One process drives the register bus, and callers hand it their access.
  // A task is copied into every call site by Verilator, so the bus sequence
  // stays in one place and a call site is only a handshake.
  typedef enum int unsigned {
    CALL_PLAIN,
    CALL_SETTINGS,
    CALL_FUSE,
    CALL_TIMING
  } call_e;

  logic                           call_write;
  logic        [RegAddrWidth-1:0] call_addr;
  logic        [            31:0] call_wdata;
  host_e                          call_host;
  call_e                          call_kind;
  bit                             call_commit_ok;
  logic        [            31:0] call_data;
  logic                           call_error;
  int unsigned                    call_seq = 0;
  int unsigned                    call_done = 0;

  task automatic reg_call(logic write, logic [RegAddrWidth-1:0] address, logic [31:0] wdata,
                          host_e host, call_e kind);
    wait (call_done == call_seq);
    call_write = write;
    call_addr  = address;
    call_wdata = wdata;
    call_host  = host;
    call_kind  = kind;
    call_seq++;
    wait (call_done == call_seq);
  endtask

  task automatic reg_access(logic write, logic [RegAddrWidth-1:0] address, logic [31:0] wdata,
                            host_e host, output logic [31:0] data, output logic error);
    reg_call(write, address, wdata, host, CALL_PLAIN);
    data  = call_data;
    error = call_error;
  endtask

  // The model takes a commit or a timing write at the edge where the unit
  // samples the write
  initial begin
    forever begin
      wait (call_seq != call_done);
      @(posedge clk_i);
      reg_req       <= '0;
      reg_req.valid <= 1'b1;
      reg_req.write <= call_write;
      reg_req.host  <= call_host;
      reg_req.addr  <= call_addr;
      reg_req.wdata <= call_wdata;
      @(posedge clk_i);
      case (call_kind)
        CALL_SETTINGS: call_commit_ok = model.commit();
        CALL_FUSE:     call_commit_ok = model.fuse_commit();
        CALL_TIMING:   call_commit_ok = model.write_timing(call_wdata);
        default:       call_commit_ok = 1'b1;
      endcase
      reg_req <= '0;
      @(posedge clk_i);
      call_data  = reg_rsp.rdata;
      call_error = reg_rsp.error;
      call_done  = call_seq;
    end
  end

  function automatic string reg_name(logic [RegAddrWidth-1:0] address);
    if (address == REG_ALLOC_STATUS) return "ALLOC_STATUS";
    if (address == REG_ALLOC_COUNTS) return "ALLOC_COUNTS";
    if (address == REG_ALLOC_FUSE) return "ALLOC_FUSE";
    if (address == REG_ALLOC_CTRL) return "ALLOC_CTRL";
    if (address == REG_ALLOC_FUSE_CTRL) return "ALLOC_FUSE_CTRL";
    if (address == REG_ALLOC_FUSE_COMMIT) return "ALLOC_FUSE_COMMIT";
    if (address == REG_ALLOC_FUSE_TIMING) return "ALLOC_FUSE_TIMING";
    if (address == REG_ALLOC_FUSE_RESULT) return "ALLOC_FUSE_RESULT";
    if (address >= REG_ALLOC_STATE)
      return $sformatf("ALLOC_STATE[%0d]", (address - REG_ALLOC_STATE) / 4);
    if (address >= REG_ALLOC_SHADOW)
      return $sformatf("ALLOC_SHADOW[%0d]", (address - REG_ALLOC_SHADOW) / 4);
    if (address >= REG_ALLOC_ACTIVE)
      return $sformatf("ALLOC_ACTIVE[%0d]", (address - REG_ALLOC_ACTIVE) / 4);
    if (address >= REG_ALLOC_SETTING)
      return $sformatf("ALLOC_SETTING[%0d]", (address - REG_ALLOC_SETTING) / 4);
    return $sformatf("%03h", address);
  endfunction

  task automatic read_reg(logic [RegAddrWidth-1:0] address, output logic [31:0] data);
    logic error;
    reg_access(1'b0, address, '0, HOST_APB, data, error);
    if (error !== 1'b0) fail($sformatf("read of %s answered error", reg_name(address)));
  endtask

  task automatic expect_reg(logic [RegAddrWidth-1:0] address, logic [31:0] want,
                            logic [31:0] mask = '1);
    logic [31:0] data;
    logic        error;
    reg_access(1'b0, address, '0, (cycle % 2) ? HOST_JTAG : HOST_APB, data, error);
    if (error !== 1'b0 || ((data ^ want) & mask) != 0) begin
      fail($sformatf(
           "%s reads %08h error %0b, want %08h under mask %08h",
           reg_name(
               address
           ),
           data,
           error,
           want,
           mask
           ));
    end
  endtask

  task automatic write_reg(logic [RegAddrWidth-1:0] address, logic [31:0] wdata,
                           host_e host = HOST_APB, logic want_error = 1'b0);
    logic [31:0] data;
    logic        error;
    reg_access(1'b1, address, wdata, host, data, error);
    if (error !== want_error) begin
      fail($sformatf(
           "write of %08h to %s by %s answered error %0b, want %0b",
           wdata,
           reg_name(
               address
           ),
           host.name(),
           error,
           want_error
           ));
    end
  endtask

  task automatic expect_unmapped(logic [RegAddrWidth-1:0] address);
    logic [31:0] data;
    logic        error;
    reg_access(1'b0, address, '0, HOST_APB, data, error);
    if (error !== 1'b1) fail($sformatf("read of unmapped %03h answered without error", address));
    reg_access(1'b1, address, 32'hFFFF_FFFF, HOST_APB, data, error);
    if (error !== 1'b1) fail($sformatf("write of unmapped %03h answered without error", address));
  endtask

  // ==========================================================================
  // Settings
  // ==========================================================================

  task automatic stage_setting(int unsigned cluster, int unsigned quota, int unsigned cap);
    alloc_setting_t setting;
    setting       = '0;
    setting.quota = OwnedWidth'(quota);
    setting.cap   = OwnedWidth'(cap);
    write_reg(REG_ALLOC_SETTING + RegAddrWidth'(4 * cluster), setting);
    model.write_setting(cluster, setting);
  endtask

  // Waits until no packet is offered, so the commit falls between two requests
  bit traffic_pause = 1'b0;

  task automatic wait_driver_idle();
    int unsigned waited;
    waited = 0;
    while (!driver_idle()) begin
      @(posedge clk_i);
      waited++;
      if (waited > SettleLimit) begin
        fail("REQ packet never taken");
        return;
      end
    end
  endtask

  task automatic wait_commit_applied();
    logic [31:0] data;
    alloc_status_t status;
    int unsigned polls;
    polls = 0;
    do begin
      read_reg(REG_ALLOC_STATUS, data);
      status = alloc_status_t'(data);
      polls++;
      if (polls > 2000) begin
        fail("commit_pending never fell");
        return;
      end
    end while (status.commit_pending);
  endtask

  // Commit the staged settings; want_ok is the outcome the test intends and
  // is checked against the model before the unit is
  task automatic commit_op(int want_ok, bit wait_applied, bit need_idle);
    bit ok;
    traffic_pause = 1'b1;
    if (need_idle) wait_driver_idle();
    reg_call(1'b1, REG_ALLOC_CTRL, 32'h1, HOST_APB, CALL_SETTINGS);
    ok = call_commit_ok;
    if (call_error !== 1'b0) fail("commit write answered error");
    traffic_pause = 1'b0;
    if (want_ok >= 0 && ok != want_ok[0]) begin
      fail($sformatf(
           "model %s a commit that the test expects %s",
           ok ? "accepts" : "rejects",
           want_ok ? "accepted" : "rejected"
           ));
    end
    if (wait_applied) wait_commit_applied();
  endtask

  task automatic clear_sticky();
    write_reg(REG_ALLOC_CTRL, 32'h2);
    model.clear_sticky();
  endtask

  // ==========================================================================
  // Fuse controls
  // ==========================================================================

  // Program on grant at the macro's minimum times after every boot, unless a
  // test clears it
  bit on_grant_after_boot = 1'b1;

  task automatic fuse_ctrl(bit on_grant, int unsigned limit = 0);
    alloc_fuse_ctrl_t control;
    control                  = '0;
    control.program_on_grant = on_grant;
    control.retry_limit      = FuseRetryWidth'(limit);
    write_reg(REG_ALLOC_FUSE_CTRL, control);
    model.write_fuse_ctrl(control);
  endtask

  // Fuse commit or timing write, with the outcome the model gives checked
  // against the unit's answer
  task automatic model_write(call_e kind, logic [RegAddrWidth-1:0] address, logic [31:0] wdata,
                             int want_ok);
    reg_call(1'b1, address, wdata, HOST_APB, kind);
    if (call_error !== !call_commit_ok) begin
      fail($sformatf(
           "write of %08h to %s answered error %0b, the model %s it",
           wdata,
           reg_name(
               address
           ),
           call_error,
           call_commit_ok ? "accepts" : "refuses"
           ));
    end
    if (want_ok >= 0 && call_commit_ok != want_ok[0]) begin
      fail($sformatf(
           "the model %s the write to %s that the case needs %s",
           call_commit_ok ? "accepts" : "refuses",
           reg_name(
               address
           ),
           want_ok ? "accepted" : "refused"
           ));
    end
  endtask

  task automatic fuse_commit(int want_ok = -1);
    model_write(CALL_FUSE, REG_ALLOC_FUSE_COMMIT, 32'h1, want_ok);
  endtask

  task automatic fuse_timing(int unsigned strobe, int unsigned pulse, int unsigned recover,
                             int want_ok = -1);
    alloc_fuse_timing_t timing;
    timing               = '0;
    timing.read_strobe   = FuseStrobeWidth'(strobe);
    timing.program_pulse = FusePulseWidth'(pulse);
    timing.recovery      = FuseRecoveryWidth'(recover);
    model_write(CALL_TIMING, REG_ALLOC_FUSE_TIMING, timing, want_ok);
  endtask

  // ==========================================================================
  // Requests
  // ==========================================================================

  function automatic logic [RepairWidth-1:0] random_repair();
    repair_t repair;
    repair.sram  = SramWidth'($urandom_range(Srams - 1));
    repair.kind  = repair_kind_e'($urandom_range(1));
    repair.spare = 1'($urandom_range(1));
    if (repair.kind == REPAIR_COL) repair.address = {2'b00, 8'($urandom)};
    else repair.address = RowWidth'($urandom);
    return repair;
  endfunction

  task automatic push_flit(logic [PayloadWidth-1:0] payload, bit head, bit tail,
                           int unsigned gap = 0);
    req_item_t item;
    item.flit.head    = head;
    item.flit.tail    = tail;
    item.flit.payload = payload;
    item.gap          = 8'(gap);
    req_queue.push_back(item);
  endtask

  task automatic send(int unsigned cluster, logic [TagWidth-1:0] tag,
                      logic [RepairWidth-1:0] repair, int unsigned gap = 0);
    push_flit(model.req_payload(cluster, tag, repair), 1'b1, 1'b1, gap);
  endtask

  // Next new request of a cluster, as its cache would send it; a copy
  // repeats the last request sent, answered or not
  task automatic send_new(int unsigned cluster, int unsigned gap = 0);
    lrc_repair[cluster] = random_repair();
    lrc_tag[cluster]    = lrc_seq[cluster];
    lrc_out[cluster]    = 1'b1;
    lrc_sent[cluster]   = cycle;
    send(cluster, lrc_seq[cluster], lrc_repair[cluster], gap);
  endtask

  task automatic send_again(int unsigned cluster, int unsigned gap = 0);
    lrc_sent[cluster] = cycle;
    send(cluster, lrc_tag[cluster], lrc_repair[cluster], gap);
  endtask

  // Waits until every packet is taken and every answer is out
  task automatic drain_op(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!driver_idle() || expected.size() != 0) begin
      @(posedge clk_i);
      waited++;
      if (waited > limit) begin
        fail($sformatf(
             "%0d answers missing after %0d cycles (%0d packets queued)",
             expected.size(),
             limit,
             req_queue.size()
             ));
        return;
      end
    end
    repeat (8) @(posedge clk_i);
    if (expected.size() != 0) fail("answer missing");
  endtask

  // One request of each listed cluster in turn, each waiting for its own answer
  task automatic request_and_wait(int unsigned cluster, int unsigned gap = 0);
    send_new(cluster, gap);
    drain();
  endtask

  function automatic alloc_msg_t last_answer();
    if (answer_log.size() == 0) return '0;
    return answer_log[answer_log.size()-1];
  endfunction

  // Checks the answer an intended case produces, on top of the model's comparison
  function automatic void expect_answer(alloc_msg_t got, msg_type_e mtype, int value, string what);
    spare_grant_fields_t  grant;
    spare_refuse_fields_t refusal;
    int                   seen;
    grant   = spare_grant_fields_t'(got.fields);
    refusal = spare_refuse_fields_t'(got.fields);
    seen    = (got.mtype == MSG_SPARE_GRANT) ? int'(grant.record) : int'(refusal.reason);
    if (got.mtype != mtype || (value >= 0 && seen != value)) begin
      fail($sformatf(
           "%s: answer %s value %0d, the case needs %s value %0d",
           what,
           got.mtype.name(),
           seen,
           mtype.name(),
           value
           ));
    end
  endfunction

  // ==========================================================================
  // Reset, boot and fuse contents
  // ==========================================================================

  task automatic lrc_reset();
    for (int c = 0; c < Clusters; c++) begin
      lrc_seq[c]    = 8'h00;
      lrc_out[c]    = 1'b0;
      lrc_repair[c] = '0;
      lrc_tag[c]    = '0;
      lrc_sent[c]   = 0;
    end
  endtask

  // A fresh die with the given raw records and no faults
  task automatic load_die(logic [31:0] raw[]);
    u_fuse.blank();
    image.blank();
    for (int r = 0; r < FuseRecords; r++) begin
      u_fuse.preload(r, raw[r]);
      image.blown[r] = raw[r];
    end
  endtask

  int unsigned irq_error_base;
  bit          strict_done = 1'b0;
  int unsigned irq_error_cause_base;
  int unsigned irq_done_base;

  task automatic restart_irq_counts();
    irq_error_seen       = 0;
    irq_done_seen        = 0;
    irq_error_base       = model.error_raises;
    irq_error_cause_base = model.error_causes;
    irq_done_base        = model.done_raises;
  endtask

  // Fuse operations seen since the last check must start the model's
  // programming; they are applied to the image as they happened
  task automatic take_partial_programming();
    hw_ref_fuse_image scratch;
    alloc_fuse_op_t want[$];
    scratch = image.copy();
    model.program_all(scratch, want);
    if (prog_ops.size() > want.size()) begin
      fail($sformatf(
           "%0d fuse operations before the reset, the model programs %0d",
           prog_ops.size(),
           want.size()
           ));
    end
    foreach (prog_ops[i]) begin
      if (i < want.size() && prog_ops[i] != want[i]) begin
        fail($sformatf("fuse operation %0d: %p, want %p", i, prog_ops[i], want[i]));
      end
      if (prog_ops[i].write)
        image.pulse(prog_ops[i].record, prog_ops[i].bit_index, model.pulses_good());
    end
    if (u_fuse.cut_valid) begin
      alloc_fuse_op_t cut;
      cut = '{1'b1, u_fuse.cut_op.record, u_fuse.cut_op.bit_index};
      if (prog_ops.size() < want.size() && cut != want[prog_ops.size()]) begin
        fail($sformatf("pulse cut by the reset: %p, want %p", cut, want[prog_ops.size()]));
      end
      image.pulse(cut.record, cut.bit_index,
                  u_fuse.cut_blows || u_fuse.cut_op.strobe_cycles >= FusePulseMin);
      u_fuse.clear_cut();
    end
    prog_ops.delete();
  endtask

  task automatic check_contents();
    for (int r = 0; r < FuseRecords; r++) begin
      if (u_fuse.contents(r) !== image.read(r)) begin
        fail($sformatf("fuse record %0d holds %08h, want %08h", r, u_fuse.contents(r), image.read(r)
             ));
      end
    end
  endtask

  task automatic assert_reset_op(bit mid_programming);
    @(negedge clk_i);
    u_fuse.clear_cut();
    rst_ni = 1'b0;
    @(negedge clk_i);
    if (mid_programming) take_partial_programming();
    else if (prog_ops.size() != 0) fail("fuse operations not checked before the reset");
    req_queue.delete();
    expected.delete();
    lrc_reset();
    @(posedge clk_i);
  endtask

  // Model and expectations for the boot that follows the reset
  task automatic prepare_boot_op();
    logic [31:0] raw[];
    check_contents();
    raw = new[FuseRecords];
    foreach (raw[r]) raw[r] = image.read(r);
    model.reset();
    model.boot(raw);
    boot_reads = 0;
    boot_left  = model.boot_msgs.size();
    foreach (model.boot_msgs[i]) expected.push_back('{model.boot_msgs[i], cycle, 1'b1});
    restart_irq_counts();
  endtask

  task automatic release_reset();
    @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  task automatic fabric_reset_op(int unsigned cycles, bit mid_programming);
    assert_reset_op(mid_programming);
    repeat (cycles) @(posedge clk_i);
    prepare_boot_op();
    release_reset();
  endtask

  task automatic wait_boot_op(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (boot_left != 0) begin
      @(posedge clk_i);
      waited++;
      if (waited > limit) begin
        fail($sformatf(
             "boot distribution incomplete after %0d cycles: %0d reads, %0d messages left",
             limit,
             boot_reads,
             boot_left
             ));
        return;
      end
    end
    expect_reg(REG_ALLOC_STATUS, 32'h1, 32'h1);
    if (on_grant_after_boot) begin
      fuse_timing(FuseReadStrobeMin, FusePulseMin, FuseRecoveryMin, 1);
      fuse_ctrl(1'b1);
    end
  endtask

  task automatic boot_die_op(logic [31:0] raw[]);
    if (rst_ni) assert_reset_op(1'b0);
    load_die(raw);
    repeat (3) @(posedge clk_i);
    prepare_boot_op();
    release_reset();
    wait_boot_op(SettleLimit);
  endtask

  task automatic boot_blank();
    logic [31:0] raw[];
    raw = new[FuseRecords];
    foreach (raw[r]) raw[r] = '0;
    boot_die(raw);
  endtask

  // ==========================================================================
  // Operation server
  // ==========================================================================

  // Longer steps run in one process of their own for the same reason as the
  // register server
  typedef enum int unsigned {
    OP_SETTLE,
    OP_CHECK_REGISTERS,
    OP_DRAIN,
    OP_COMMIT,
    OP_ASSERT_RESET,
    OP_PREPARE_BOOT,
    OP_FABRIC_RESET,
    OP_WAIT_BOOT,
    OP_BOOT_DIE
  } op_e;

  op_e                op_code;
  int                 op_arg      [ 3];
  logic        [31:0] op_raw      [];
  int unsigned        op_seq = 0;
  int unsigned        op_done = 0;

  task automatic op_call(op_e code, int arg0 = 0, int arg1 = 0, int arg2 = 0);
    wait (op_done == op_seq);
    op_code   = code;
    op_arg[0] = arg0;
    op_arg[1] = arg1;
    op_arg[2] = arg2;
    op_seq++;
    wait (op_done == op_seq);
  endtask

  initial begin
    forever begin
      wait (op_seq != op_done);
      case (op_code)
        OP_SETTLE:          settle_op(op_arg[0][0]);
        OP_CHECK_REGISTERS: check_registers_op();
        OP_DRAIN:           drain_op(op_arg[0]);
        OP_COMMIT:          commit_op(op_arg[0], op_arg[1][0], op_arg[2][0]);
        OP_ASSERT_RESET:    assert_reset_op(op_arg[0][0]);
        OP_PREPARE_BOOT:    prepare_boot_op();
        OP_FABRIC_RESET:    fabric_reset_op(op_arg[0], op_arg[1][0]);
        OP_WAIT_BOOT:       wait_boot_op(op_arg[0]);
        default:            boot_die_op(op_raw);
      endcase
      op_done = op_seq;
    end
  end

  task automatic settle(bit registers = 1'b1);
    op_call(OP_SETTLE, registers);
  endtask

  task automatic check_registers();
    op_call(OP_CHECK_REGISTERS);
  endtask

  task automatic drain(int unsigned limit = SettleLimit);
    op_call(OP_DRAIN, limit);
  endtask

  task automatic commit(int want_ok = -1, bit wait_applied = 1'b1, bit need_idle = 1'b1);
    op_call(OP_COMMIT, want_ok, wait_applied, need_idle);
  endtask

  task automatic assert_reset(bit mid_programming = 1'b0);
    op_call(OP_ASSERT_RESET, mid_programming);
  endtask

  task automatic prepare_boot();
    op_call(OP_PREPARE_BOOT);
  endtask

  task automatic fabric_reset(int unsigned cycles = 4, bit mid_programming = 1'b0);
    op_call(OP_FABRIC_RESET, cycles, mid_programming);
  endtask

  task automatic wait_boot(int unsigned limit = SettleLimit);
    op_call(OP_WAIT_BOOT, limit);
  endtask

  task automatic boot_die(logic [31:0] raw[]);
    op_raw = raw;
    op_call(OP_BOOT_DIE);
  endtask

  // ==========================================================================
  // Quiet-point checks
  // ==========================================================================

  task automatic check_registers_op();
    expect_reg(REG_ALLOC_STATUS, model.status_word(model.waiting_count() != 0));
    expect_reg(REG_ALLOC_COUNTS, model.counts_word());
    expect_reg(REG_ALLOC_FUSE, model.fuse_word());
    expect_reg(REG_ALLOC_FUSE_CTRL, model.fuse_ctrl_word());
    expect_reg(REG_ALLOC_FUSE_COMMIT, 32'h0);
    expect_reg(REG_ALLOC_FUSE_TIMING, model.timing_word());
    expect_reg(REG_ALLOC_FUSE_RESULT, model.result_word());
    for (int c = 0; c < Clusters; c++) begin
      expect_reg(REG_ALLOC_SETTING + RegAddrWidth'(4 * c), model.setting_word(c), 32'h0000_1F1F);
      expect_reg(REG_ALLOC_ACTIVE + RegAddrWidth'(4 * c), model.active_word(c), 32'h001F_1F1F);
    end
    for (int r = 0; r < FuseRecords; r++) begin
      expect_reg(REG_ALLOC_SHADOW + RegAddrWidth'(4 * r), model.shadow[r], model.shadow_mask[r]);
    end
    for (int k = 0; k < StateWords; k++) begin
      expect_reg(REG_ALLOC_STATE + RegAddrWidth'(4 * k), model.state_word(k));
    end
  endtask

  task automatic wait_fuse_idle_op();
    logic [31:0] data;
    alloc_status_t status;
    int unsigned quiet;
    int unsigned polls;
    quiet = 0;
    polls = 0;
    while (quiet < 3) begin
      read_reg(REG_ALLOC_STATUS, data);
      status = alloc_status_t'(data);
      // Waiting records stay waiting outside a commit with program on grant clear
      if ((status.fuse_busy && (model.program_on_grant || model.commit_active)) ||
          status.commit_pending || status.fuse_commit_active || fuse_req.strobe)
        quiet = 0;
      else quiet++;
      repeat (8) @(posedge clk_i);
      polls++;
      if (polls > SettleLimit / 12) begin
        fail("fuse programming never ended");
        return;
      end
    end
  endtask

  // Every answer out and programming ended: fuse operations, contents,
  // registers and interrupt events against the model
  task automatic settle_op(bit registers);
    alloc_fuse_op_t want[$];
    drain_op(SettleLimit);
    wait_fuse_idle_op();
    model.program_all(image, want);
    if (prog_ops.size() != want.size()) begin
      fail($sformatf(
           "%0d fuse operations after boot, the model programs with %0d",
           prog_ops.size(),
           want.size()
           ));
    end
    foreach (want[i]) begin
      if (i < prog_ops.size() && prog_ops[i] != want[i]) begin
        fail($sformatf(
             "fuse operation %0d: %s record %0d bit %0d, want %s record %0d bit %0d",
             i,
             prog_ops[i].write ? "write" : "read",
             prog_ops[i].record,
             prog_ops[i].bit_index,
             want[i].write ? "write" : "read",
             want[i].record,
             want[i].bit_index
             ));
      end
    end
    prog_ops.delete();
    check_contents();
    if (registers) check_registers_op();

    if (strict_done && irq_done_seen != model.done_raises - irq_done_base) begin
      fail($sformatf(
           "%0d fuse-done events, the model raises %0d",
           irq_done_seen,
           model.done_raises - irq_done_base
           ));
    end
    if (model.done_raises > irq_done_base && irq_done_seen == 0) begin
      fail("no fuse-done event after programming");
    end
    if (model.done_raises == irq_done_base && irq_done_seen != 0) begin
      fail($sformatf("%0d fuse-done events without programming", irq_done_seen));
    end
    if (model.error_raises > irq_error_base && irq_error_seen == 0) begin
      fail("no allocator-error event");
    end
    if (irq_error_seen > model.error_causes - irq_error_cause_base) begin
      fail($sformatf(
           "%0d allocator-error events, at most %0d causes",
           irq_error_seen,
           model.error_causes - irq_error_cause_base
           ));
    end
    restart_irq_counts();
  endtask

  // ==========================================================================
  // Traffic of emulated caches
  // ==========================================================================

  int unsigned dup_percent = 10;
  int unsigned stale_percent = 5;
  int unsigned malformed_percent = 0;
  int unsigned gap_max = 2;
  int unsigned retry_cycles = 300;
  int unsigned settings_every = 0;

  function automatic bit lrc_any_out();
    for (int c = 0; c < Clusters; c++) if (lrc_out[c]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int unsigned usable_records();
    return FuseRecords - model.lost_count();
  endfunction

  // Quotas that fit the sum rule most of the time, and break it now and then
  task automatic random_settings();
    int unsigned budget;
    budget = usable_records();
    for (int c = 0; c < Clusters; c++) begin
      int unsigned quota;
      int unsigned cap;
      quota = $urandom_range(2 * budget / Clusters);
      if ($urandom_range(19) == 0) quota = $urandom_range(31, 29);
      cap = ($urandom_range(3) == 0) ? 0 : $urandom_range(31);
      stage_setting(c, quota, cap);
    end
    if ($urandom_range(3) == 0) clear_sticky();
    commit(-1, $urandom_range(1));
  endtask

  task automatic malformed_packet(int unsigned cluster, int unsigned gap);
    head_t head;
    head = head_t'(model.req_payload(cluster, lrc_seq[cluster], random_repair()));
    case ($urandom_range(
        3
    ))
      0: begin
        head.mtype = msg_type_e'($urandom_range(1) ? MSG_SPARE_GRANT : MSG_REG_WR);
        push_flit(head, 1'b1, 1'b1, gap);
      end
      1: begin
        head.len = 4'd2;
        push_flit(head, 1'b1, 1'b1, gap);
      end
      2: begin
        head.len = 4'd2;
        push_flit(head, 1'b1, 1'b0, gap);
        push_flit({$urandom, $urandom}, 1'b0, 1'b1, $urandom_range(1));
      end
      default: begin
        head.fields[21:18] = head.fields[21:18] + 4'(1 + $urandom_range(14));
        push_flit(head, 1'b1, 1'b1, gap);
      end
    endcase
  endtask

  task automatic run_traffic(int unsigned new_requests);
    int unsigned sent;
    int unsigned since_settings;
    sent           = 0;
    since_settings = 0;
    while (sent < new_requests || lrc_any_out()) begin
      int unsigned c;
      int unsigned roll;
      int unsigned gap;
      @(posedge clk_i);
      if (traffic_pause || req_queue.size() >= 2) continue;
      if (settings_every != 0 && since_settings >= settings_every) begin
        since_settings = 0;
        random_settings();
        continue;
      end
      c    = $urandom_range(Clusters - 1);
      roll = $urandom_range(99);
      gap  = ($urandom_range(1) == 0) ? 0 : $urandom_range(gap_max);
      if (lrc_out[c] && (cycle - lrc_sent[c] > retry_cycles || roll < dup_percent)) begin
        send_again(c, gap);
      end else if (roll < stale_percent) begin
        logic [TagWidth-1:0] tag;
        tag = ($urandom_range(1) == 0) ? lrc_seq[c] - 8'd1 : TagWidth'($urandom);
        if (tag == lrc_seq[c]) tag = tag + 8'd3;
        send(c, tag, random_repair(), gap);
      end else if (roll < stale_percent + malformed_percent) begin
        malformed_packet(c, gap);
      end else if (!lrc_out[c] && sent < new_requests) begin
        send_new(c, gap);
        sent++;
        since_settings++;
      end
    end
  endtask

  // ==========================================================================
  // Fuse records for the tests
  // ==========================================================================

  function automatic logic [31:0] owned_record(int unsigned cluster,
                                               logic [RepairWidth-1:0] repair = '1);
    if (repair == '1) repair = random_repair();
    return hw_ref_alloc::make_record(cluster, repair);
  endfunction

  // Random die: blank, owned, corrupted and garbage records
  function automatic void random_die(ref logic [31:0] raw[]);
    raw = new[FuseRecords];
    for (int r = 0; r < FuseRecords; r++) begin
      int unsigned roll;
      roll = $urandom_range(99);
      if (roll < 55) raw[r] = '0;
      else if (roll < 80) raw[r] = owned_record($urandom_range(Clusters - 1));
      else if (roll < 85)
        raw[r] = owned_record($urandom_range(Clusters - 1)) ^ (32'h1 << $urandom_range(31));
      else if (roll < 90) begin
        int unsigned a;
        int unsigned b;
        a = $urandom_range(31);
        b = (a + 1 + $urandom_range(30)) % 32;
        raw[r] = owned_record($urandom_range(Clusters - 1)) ^ (32'h1 << a) ^ (32'h1 << b);
      end else if (roll < 95)
        raw[r] = owned_record($urandom_range(Clusters - 1)) & ~AllocMarkerMask;
      else raw[r] = $urandom;
    end
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================

  `include "tb_alloc_tests.svh"
  `include "tb_alloc_fuse_tests.svh"

  // Each test body runs in its own process, so no single coroutine holds them all
  bit test_started = 1'b0;
  bit test_ended = 1'b0;

  `define TB_ALLOC_TEST(name) \
  initial begin \
    wait (test_started); \
    if (test_name == `"name`") begin \
      test_``name(); \
      test_ended = 1'b1; \
    end \
  end

  `TB_ALLOC_TEST(regs)
  `TB_ALLOC_TEST(first_cycle)
  `TB_ALLOC_TEST(boot_classes)
  `TB_ALLOC_TEST(boot_ecc)
  `TB_ALLOC_TEST(boot_ceiling)
  `TB_ALLOC_TEST(boot_wait)
  `TB_ALLOC_TEST(retry_twice)
  `TB_ALLOC_TEST(dup_close)
  `TB_ALLOC_TEST(retry_cross)
  `TB_ALLOC_TEST(pool_reserve)
  `TB_ALLOC_TEST(pool_exhausted)
  `TB_ALLOC_TEST(last_pool_race)
  `TB_ALLOC_TEST(rsp_backpressure)
  `TB_ALLOC_TEST(ceiling_cap)
  `TB_ALLOC_TEST(settings_reject)
  `TB_ALLOC_TEST(malformed)
  `TB_ALLOC_TEST(stale)
  `TB_ALLOC_TEST(reset_request)
  `TB_ALLOC_TEST(reset_programming)
  `TB_ALLOC_TEST(half_programmed)
  `TB_ALLOC_TEST(verify_relocate)
  `TB_ALLOC_TEST(verify_no_spare)
  `TB_ALLOC_TEST(weak_supply)
  `TB_ALLOC_TEST(burst)
  `TB_ALLOC_TEST(random)
  `TB_ALLOC_TEST(commit_grant)
  `TB_ALLOC_TEST(commit_relocate)
  `TB_ALLOC_TEST(commit_reset)
  `TB_ALLOC_TEST(marker_stuck)
  `TB_ALLOC_TEST(retry_weak)
  `TB_ALLOC_TEST(retry_zero)
  `TB_ALLOC_TEST(short_pulse)
  `TB_ALLOC_TEST(retry_behind)
  `TB_ALLOC_TEST(commit_refused)
  `TB_ALLOC_TEST(timing_refused)

  function automatic bit known_test(string name);
    string names[$];
    names = '{
        "regs",
        "first_cycle",
        "boot_classes",
        "boot_ecc",
        "boot_ceiling",
        "boot_wait",
        "retry_twice",
        "dup_close",
        "retry_cross",
        "pool_reserve",
        "pool_exhausted",
        "last_pool_race",
        "rsp_backpressure",
        "ceiling_cap",
        "settings_reject",
        "malformed",
        "stale",
        "reset_request",
        "reset_programming",
        "half_programmed",
        "verify_relocate",
        "verify_no_spare",
        "weak_supply",
        "burst",
        "random",
        "commit_grant",
        "commit_relocate",
        "commit_reset",
        "marker_stuck",
        "retry_weak",
        "retry_zero",
        "short_pulse",
        "retry_behind",
        "commit_refused",
        "timing_refused"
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
    int unsigned seed;
    longint unsigned limit;

    rst_ni = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    full_name = {"alloc_", test_name, (FuseRecords == LargeRecords) ? "_large" : ""};
    if ($value$plusargs("WATCHDOG=%d", limit)) watchdog = limit;

    model            = new(MeshX, MeshY, Srams, FuseRecords);
    image            = new(FuseRecords);
    reg_req          = '0;
    lock_owner       = HOST_APB;
    req_valid        = 1'b0;
    req_flit         = '0;
    offer_in_reset   = 1'b0;
    accepted_packets = 0;
    req_stalls       = 0;
    boot_reads       = 0;
    boot_left        = 0;
    latency_count    = 0;
    latency_sum      = 0;
    latency_worst    = 0;
    lrc_reset();
    restart_irq_counts();
    repeat (3) @(posedge clk_i);

    test_started = 1'b1;
    wait (test_ended);

    phase = "end";
    if (u_fuse.protocol_errors != 0)
      fail($sformatf("%0d fuse protocol errors", u_fuse.protocol_errors));
    if (u_fuse.timing_errors != 0)
      fail($sformatf("%0d fuse timing violations not allowed", u_fuse.timing_errors));
    $display("alloc latency: %0d answers, worst %0d cycles, mean %0.1f cycles", latency_count,
             latency_worst, (latency_count == 0) ? 0.0 : real'(latency_sum) / latency_count);
    $display("alloc model: %0d grants, refusals %0d %0d %0d %0d (ceiling cap pool none)",
             model.grants, model.refusals[0], model.refusals[1], model.refusals[2],
             model.refusals[3]);
    $display("alloc model: %0d copies, %0d stale, commits %0d accepted %0d rejected",
             model.duplicates, model.stale_count, model.commits_accepted, model.commits_rejected);
    if (failures == 0) $display("PASS %s", full_name);
    $finish;
  end

endmodule
