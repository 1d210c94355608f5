// ============================================================================
// tb_mbist.sv  MBIST unit testbench
// ============================================================================

module tb_mbist;

  import hw_pkg::*;
  import hw_reg_pkg::*;
  import hw_ref_pkg::*;

  localparam int unsigned Srams = SmallSrams;
  localparam int unsigned WatchdogCycles = 3_000_000;
  localparam logic [RegAddrWidth-1:0] MbistBase = 12'h200;

  // ==========================================================================
  // Clock, reset, power and the unit
  // ==========================================================================

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  logic pwr = 1'b1;
  logic [1:0] pwr_sync = 2'b11;

  always #5 clk_i = !clk_i;

  // The unit sees power through a two-flop synchronizer
  always @(posedge clk_i) pwr_sync <= {pwr_sync[0], pwr};

  logic        cmd_valid;
  logic        cmd_ready;
  cmd_t        cmd;
  logic        msg_valid;
  logic        msg_ready;
  msg_t        msg;
  reg_req_t    reg_req;
  reg_rsp_t    reg_rsp;
  logic        abort;
  sram_req_t   sram_req;
  logic [31:0] sram_rdata;
  logic        bira_start;
  logic [5:0]  bira_sram;
  logic        bira_fail_valid;
  fail_word_t  bira_fail;
  logic        bira_end;
  logic        bira_usable;
  logic        repair_ready;
  logic        mbist_run;

  repair_req_t repair_req;
  logic        repair_data;
  scan_req_t   scan_req;
  scan_rsp_t   scan_rsp;

  hw_mbist u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_valid_i      (cmd_valid),
      .cmd_ready_o      (cmd_ready),
      .cmd_i            (cmd),
      .msg_valid_o      (msg_valid),
      .msg_ready_i      (msg_ready),
      .msg_o            (msg),
      .reg_req_i        (reg_req),
      .reg_rsp_o        (reg_rsp),
      .abort_i          (abort),
      .pwr_ok_i         (pwr_sync[1]),
      .sram_req_o       (sram_req),
      .sram_rdata_i     (sram_rdata),
      .bira_start_o     (bira_start),
      .bira_sram_o      (bira_sram),
      .bira_fail_valid_o(bira_fail_valid),
      .bira_fail_o      (bira_fail),
      .bira_end_o       (bira_end),
      .bira_usable_o    (bira_usable),
      .repair_ready_i   (repair_ready),
      .run_o            (mbist_run)
  );

  hw_cluster_model #(
      .Srams(Srams)
  ) u_cluster (
      .clk_i        (clk_i),
      .pwr_i        (pwr),
      .scan_req_i   (scan_req),
      .scan_rsp_o   (scan_rsp),
      .sram_req_i   (sram_req),
      .sram_rdata_o (sram_rdata),
      .repair_req_i (repair_req),
      .repair_data_o(repair_data)
  );

  assign scan_req = '0;

  // ==========================================================================
  // Failure bookkeeping
  // ==========================================================================

  int unsigned     failures = 0;
  string           test_name = "default";
  string           phase = "start";
  longint unsigned cycle = 0;

  // The first failure ends the test, so its line is the final one in both simulators
  function automatic void fail(string reason);
    failures++;
    if (failures > 1) return;
    $display("FAIL tb_mbist: %s: %s", phase, reason);
    $error("%s: %s", phase, reason);
    $finish;
  endfunction

  always @(posedge clk_i) begin
    cycle++;
    if (cycle > WatchdogCycles) fail("watchdog expired");
  end

  // ==========================================================================
  // Monitors
  // ==========================================================================

  msg_t        messages[$];
  fail_word_t  bira_fails[$];
  int unsigned bira_starts;
  int unsigned bira_ends;
  logic        last_usable;
  logic [5:0]  start_sram;
  int unsigned heartbeats;
  int unsigned beats_per_run[$];
  int unsigned compls;
  int unsigned ops[Srams];
  int unsigned msg_ready_percent = 100;

  task automatic clear_monitors();
    messages.delete();
    bira_fails.delete();
    bira_starts = 0;
    bira_ends   = 0;
    heartbeats  = 0;
    compls      = 0;
    foreach (ops[s]) ops[s] = 0;
    beats_per_run.delete();
  endtask

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      msg_ready <= 1'b0;
    end else begin
      if (msg_valid && msg_ready) begin
        if (msg.mtype == MSG_HEARTBEAT) begin
          if (msg.tag != '0 || msg.fields[1:0] != UNIT_MBIST || msg.has_data) begin
            fail($sformatf("HEARTBEAT tag %02h fields %08h", msg.tag, msg.fields));
          end
          heartbeats++;
        end else begin
          if (msg.mtype == MSG_COMPL) compls++;
          messages.push_back(msg);
        end
      end
      if (bira_start) begin
        bira_starts++;
        start_sram = bira_sram;
      end
      if (bira_fail_valid) bira_fails.push_back(bira_fail);
      if (bira_end) begin
        bira_ends++;
        last_usable = bira_usable;
      end
      msg_ready <= ($urandom_range(99) < msg_ready_percent);
    end
  end

  always @(posedge clk_i) begin
    if (pwr && sram_req.req && 32'(sram_req.sram) < Srams) ops[sram_req.sram]++;
    if (!rst_ni && cmd_ready) fail("cmd_ready_o high in reset");
  end

  // Handshake rule on the message port
  msg_t msg_held;
  logic msg_waiting = 1'b0;

  always @(posedge clk_i) begin
    if (rst_ni && msg_waiting && (!msg_valid || msg != msg_held)) begin
      fail("message dropped or changed before msg_ready_i");
    end
    msg_waiting <= rst_ni && msg_valid && !msg_ready;
    msg_held    <= msg;
  end

  // ==========================================================================
  // Heartbeat monitor
  // ==========================================================================

  // A run lasts from the edge its command is taken to the edge its COMPL is
  // taken. Heartbeat k of a run is offered no earlier than 512 * k - 1 cycles
  // after the start. While messages are taken at once it comes within
  // HeartbeatLate cycles, which covers the reports that go ahead of it. Every
  // heartbeat due more than HeartbeatSlack cycles before the COMPL is offered
  // must have been sent, and none is sent outside a run.
  localparam int unsigned HeartbeatLate  = 24;
  localparam int unsigned HeartbeatSlack = 8;

  longint unsigned run_starts[$];
  int unsigned     run_beats = 0;
  bit              beat_offered = 1'b0;
  bit              compl_offered = 1'b0;
  longint unsigned compl_offer_cycle = 0;
  longint unsigned beat_latency_max = 0;
  longint unsigned beat_gap_min = '1;
  longint unsigned beat_gap_max = 0;
  longint unsigned last_beat = 0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      run_starts.delete();
      run_beats     = 0;
      beat_offered  = 1'b0;
      compl_offered = 1'b0;
    end else begin
      if (msg_valid && msg.mtype == MSG_HEARTBEAT) begin
        if (run_starts.size() == 0) begin
          fail("HEARTBEAT outside a run");
        end else if (!beat_offered) begin
          longint unsigned elapsed;
          longint unsigned due;
          elapsed = cycle - run_starts[0];
          due     = longint'(run_beats + 1) * HeartbeatPeriod;
          if (elapsed + 1 < due) begin
            fail($sformatf("HEARTBEAT %0d offered %0d cycles into the run", run_beats + 1,
                           elapsed));
          end
          if (msg_ready_percent == 100 && elapsed > due + HeartbeatLate) begin
            fail($sformatf("HEARTBEAT %0d offered %0d cycles into the run, %0d late",
                           run_beats + 1, elapsed, elapsed - due));
          end
          if (msg_ready_percent == 100 && elapsed >= due && elapsed - due > beat_latency_max)
          begin
            beat_latency_max = elapsed - due;
          end
          if (msg_ready_percent == 100 && run_beats != 0) begin
            if (cycle - last_beat < beat_gap_min) beat_gap_min = cycle - last_beat;
            if (cycle - last_beat > beat_gap_max) beat_gap_max = cycle - last_beat;
          end
          last_beat    = cycle;
          beat_offered = 1'b1;
        end
        if (msg_ready) begin
          beat_offered = 1'b0;
          run_beats++;
        end
      end

      // The run ends with its COMPL: every heartbeat due well before it was sent
      if (msg_valid && msg.mtype == MSG_COMPL && run_starts.size() != 0) begin
        if (!compl_offered) compl_offer_cycle = cycle;
        compl_offered = 1'b1;
        if (msg_ready) begin
          longint unsigned length;
          length = compl_offer_cycle - run_starts[0];
          if (length > HeartbeatSlack && run_beats < (length - HeartbeatSlack) / HeartbeatPeriod)
          begin
            fail($sformatf("%0d heartbeats in a run of %0d cycles", run_beats, length));
          end
          beats_per_run.push_back(run_beats);
          void'(run_starts.pop_front());
          run_beats     = 0;
          compl_offered = 1'b0;
        end
      end

      // A heartbeat due in a stall of the messages still must not be missed
      if (msg_ready_percent == 100 && run_starts.size() != 0 && !beat_offered &&
          !compl_offered && cycle - run_starts[0] >
          longint'(run_beats + 1) * HeartbeatPeriod + HeartbeatLate) begin
        fail($sformatf("HEARTBEAT %0d missing %0d cycles into the run", run_beats + 1,
                       cycle - run_starts[0]));
      end

      if (cmd_valid && cmd_ready) run_starts.push_back(cycle);
    end
  end

  // Heartbeats of the oldest run not yet checked, against floor(cycles / 512)
  function automatic void expect_run_beats(int unsigned low, int unsigned high);
    if (beats_per_run.size() == 0) begin
      fail("no run ended");
    end else begin
      if (beats_per_run[0] < low || beats_per_run[0] > high) begin
        fail($sformatf("%0d heartbeats in the run, want %0d to %0d", beats_per_run[0], low,
                       high));
      end
      void'(beats_per_run.pop_front());
    end
  endfunction

  // ==========================================================================
  // Register access and commands
  // ==========================================================================

  task automatic reg_access(logic write, logic [RegAddrWidth-1:0] address, logic [31:0] wdata,
                            output logic [31:0] data, output logic error);
    @(posedge clk_i);
    reg_req       <= '0;
    reg_req.valid <= 1'b1;
    reg_req.write <= write;
    reg_req.host  <= HOST_APB;
    reg_req.addr  <= address;
    reg_req.wdata <= wdata;
    @(posedge clk_i);
    reg_req <= '0;
    @(posedge clk_i);
    data  = reg_rsp.rdata;
    error = reg_rsp.error;
  endtask

  task automatic expect_reg(logic [RegAddrWidth-1:0] address, logic [31:0] want,
                            logic [31:0] mask = '1);
    logic [31:0] data;
    logic        error;
    reg_access(1'b0, address, '0, data, error);
    if (error || ((data ^ want) & mask) != 0) begin
      fail($sformatf("register %03h reads %08h error %0b, want %08h under mask %08h", address,
                     data, error, want, mask));
    end
  endtask

  task automatic write_reg(logic [RegAddrWidth-1:0] address, logic [31:0] wdata,
                           logic want_error);
    logic [31:0] data;
    logic        error;
    reg_access(1'b1, address, wdata, data, error);
    if (error !== want_error) begin
      fail($sformatf("write of %08h to %03h answered error %0b, want %0b", wdata, address, error,
                     want_error));
    end
  endtask

  task automatic send_cmd(cmd_t command);
    @(posedge clk_i);
    cmd_valid <= 1'b1;
    cmd       <= command;
    do @(posedge clk_i); while (!cmd_ready);
    cmd_valid <= 1'b0;
    cmd       <= cmd_t'({$urandom, $urandom});
  endtask

  task automatic wait_compl(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (compls == 0 && waited < limit) begin
      @(posedge clk_i);
      waited++;
    end
    if (compls == 0) fail($sformatf("no COMPL within %0d cycles", limit));
    repeat (10) @(posedge clk_i);
  endtask

  // ==========================================================================
  // Run checks
  // ==========================================================================

  hw_ref_march    model;
  march_program_t program_regs;
  logic [TagWidth-1:0] next_tag = 8'h40;

  function automatic cmd_t run_cmd(int unsigned sram, int unsigned row_bits,
                                   int unsigned col_bits, int unsigned latency,
                                   int unsigned algo);
    cmd_t              command;
    mbist_run_fields_t fields;
    fields            = '0;
    fields.sram       = SramWidth'(sram);
    fields.row_bits   = 4'(row_bits);
    fields.col_bits   = 2'(col_bits);
    fields.latency_m1 = 2'(latency - 1);
    fields.algo       = march_algo_e'(algo);
    command.mtype     = MSG_MBIST_RUN;
    command.tag       = next_tag;
    command.fields    = fields;
    next_tag++;
    return command;
  endfunction

  task automatic check_compl(msg_t m, logic [TagWidth-1:0] tag, status_e status,
                             logic [15:0] info);
    compl_fields_t fields;
    fields = m.fields;
    if (m.mtype != MSG_COMPL || m.tag != tag || fields.unit != UNIT_MBIST ||
        fields.status != status || fields.info != info || fields.zero != '0) begin
      fail($sformatf("got type %02h tag %02h fields %08h, want COMPL tag %02h status %0d info %0d",
                     m.mtype, m.tag, m.fields, tag, status, info));
    end
  endtask

  // One run with its full expectation from the reference model
  task automatic checked_run(int unsigned sram, int unsigned row_bits, int unsigned col_bits,
                             int unsigned latency, int unsigned algo);
    cmd_t          command;
    march_result_t want;
    int unsigned   reports;
    logic [31:0]   status_word;

    string         label;

    label = phase;
    phase = $sformatf("%s sram %0d %0dx%0d L=%0d algo %0d", label, sram, 1 << row_bits,
                      1 << col_bits, latency, algo);
    u_cluster.set_geometry(sram, row_bits, col_bits);
    u_cluster.set_latency(latency);
    prepare_model(sram, row_bits, col_bits);
    model.run(march_algo_e'(algo), program_regs, want);
    if (want.unknown_read) fail("the program reads a word before writing it");

    clear_monitors();
    command = run_cmd(sram, row_bits, col_bits, latency, algo);
    send_cmd(command);
    wait_compl(want.ops * 2 + 4000);

    reports = (want.count < MbistFailReports) ? want.count : MbistFailReports;
    if (messages.size() != reports + 1) begin
      fail($sformatf("%0d messages, want %0d MBIST_FAIL and a COMPL", messages.size(), reports));
    end
    for (int i = 0; i < reports && i < messages.size(); i++) begin
      mbist_fail_fields_t fields;
      fields      = '0;
      fields.sram = want.fails[i].sram;
      fields.row  = want.fails[i].row;
      fields.col  = want.fails[i].col;
      if (messages[i].mtype != MSG_MBIST_FAIL || messages[i].tag != command.tag ||
          messages[i].fields != fields || !messages[i].has_data ||
          messages[i].data[31:0] != want.fails[i].bits) begin
        fail($sformatf("report %0d: type %02h tag %02h fields %08h data %08h, want %08h bits %08h",
                       i, messages[i].mtype, messages[i].tag, messages[i].fields,
                       messages[i].data[31:0], fields, want.fails[i].bits));
      end
    end
    if (messages.size() != 0) begin
      check_compl(messages[messages.size()-1], command.tag, want.status,
                  hw_ref_march::compl_info(want.count));
    end

    if (want.status == STATUS_ERROR) begin
      if (bira_starts != 0 || bira_ends != 0) fail("analyser pulses for a refused command");
      foreach (ops[s]) if (ops[s] != 0) fail("SRAM operations for a refused command");
    end else begin
      if (bira_starts != 1 || start_sram != SramWidth'(sram)) begin
        fail($sformatf("%0d start pulses, SRAM %0d", bira_starts, start_sram));
      end
      if (bira_ends != 1 || last_usable !== 1'b1) begin
        fail($sformatf("%0d end pulses, usable %0b", bira_ends, last_usable));
      end
      if (bira_fails.size() != want.fails.size()) begin
        fail($sformatf("%0d failing words to the analyser, want %0d", bira_fails.size(),
                       want.fails.size()));
      end
      foreach (want.fails[i]) begin
        if (i < bira_fails.size() && bira_fails[i] != want.fails[i]) begin
          fail($sformatf("failing word %0d: %p, want %p", i, bira_fails[i], want.fails[i]));
        end
      end
      foreach (ops[s]) begin
        if (ops[s] != ((s == sram) ? want.ops : 0)) begin
          fail($sformatf("%0d operations on SRAM %0d, want %0d", ops[s], s,
                         (s == sram) ? want.ops : 0));
        end
      end
    end

    status_word = {28'b0, 3'(want.status), 1'b0};
    if (want.status != STATUS_ERROR) begin
      expect_reg(MbistBase + CREG_MBIST_STATUS, status_word);
      expect_reg(MbistBase + CREG_MBIST_FAILS, want.count);
      for (int i = 0; i < MbistFailReports; i++) begin
        mbist_fail_fields_t fields;
        fields = '0;
        if (i < want.count) begin
          fields.sram = want.fails[i].sram;
          fields.row  = want.fails[i].row;
          fields.col  = want.fails[i].col;
        end
        expect_reg(MbistBase + CREG_MBIST_LOG + 12'(8 * i), fields);
        expect_reg(MbistBase + CREG_MBIST_LOG + 12'(8 * i + 4),
                   (i < want.count) ? want.fails[i].bits : 32'h0);
      end
    end
    phase = label;
  endtask

  // A run that must end ABORTED, started by command and ended by the caller's stimulus
  task automatic start_run(int unsigned sram, int unsigned row_bits, int unsigned col_bits,
                           int unsigned latency, int unsigned algo, output cmd_t command);
    u_cluster.set_geometry(sram, row_bits, col_bits);
    u_cluster.set_latency(latency);
    clear_monitors();
    command = run_cmd(sram, row_bits, col_bits, latency, algo);
    send_cmd(command);
  endtask

  task automatic check_aborted(cmd_t command);
    wait_compl(20000);
    if (messages.size() == 0) return;
    check_compl(messages[messages.size()-1], command.tag, STATUS_ABORTED,
                hw_ref_march::compl_info(bira_fails.size()));
    for (int i = 0; i + 1 < messages.size(); i++) begin
      if (messages[i].mtype != MSG_MBIST_FAIL) fail("message other than MBIST_FAIL before COMPL");
    end
    if (bira_ends != 1 || last_usable !== 1'b0) begin
      fail($sformatf("%0d end pulses, usable %0b, want one with usable low", bira_ends,
                     last_usable));
    end
    expect_reg(MbistBase + CREG_MBIST_STATUS, {28'b0, 3'(STATUS_ABORTED), 1'b0});
  endtask

  // ==========================================================================
  // Defects and repair
  // ==========================================================================

  // One behavioural SRAM per SRAM of the cluster, so contents carry over between runs
  hw_ref_march  refs[Srams];
  repair_word_t loaded[Srams];

  task automatic clear_defects();
    u_cluster.clear_defects();
    foreach (refs[s]) refs[s] = new();
  endtask

  task automatic add_defect(int unsigned sram, sram_defect_t defect);
    u_cluster.add_defect(sram, defect);
    refs[sram].add_defect(defect);
  endtask

  task automatic prepare_model(int unsigned sram, int unsigned row_bits, int unsigned col_bits);
    model = refs[sram];
    model.configure(sram, row_bits, col_bits);
    model.set_repair(loaded[sram]);
  endtask

  // Shift one word per SRAM, last SRAM first and most significant bit first
  task automatic load_repair_chain(repair_word_t words[Srams]);
    for (int s = Srams - 1; s >= 0; s--) begin
      for (int b = RepairWordWidth - 1; b >= 0; b--) begin
        @(posedge clk_i);
        repair_req.shift <= 1'b1;
        repair_req.data  <= words[s][b];
      end
    end
    @(posedge clk_i);
    repair_req.shift  <= 1'b0;
    repair_req.data   <= 1'b0;
    repair_req.update <= 1'b1;
    @(posedge clk_i);
    repair_req.update <= 1'b0;
    @(posedge clk_i);
    foreach (words[s]) loaded[s] = words[s];
    for (int s = 0; s < Srams; s++) begin
      if (u_cluster.active_repair(s) != words[s]) begin
        fail($sformatf("repair register of SRAM %0d holds %010h, want %010h", s,
                       u_cluster.active_repair(s), words[s]));
      end
    end
  endtask

  // One defect of each kind in one SRAM
  task automatic plant_mixed_defects(int unsigned sram, int unsigned rows, int unsigned cols);
    add_defect(sram, make_cell_defect(DEFECT_SA0, $urandom_range(rows - 1),
                                      $urandom_range(cols - 1), $urandom_range(31)));
    add_defect(sram, make_cell_defect(DEFECT_SA1, $urandom_range(rows - 1),
                                      $urandom_range(cols - 1), $urandom_range(31)));
    add_defect(sram, make_cell_defect(DEFECT_NO_RISE, $urandom_range(rows - 1),
                                      $urandom_range(cols - 1), $urandom_range(31)));
    add_defect(sram, make_cell_defect(DEFECT_NO_FALL, $urandom_range(rows - 1),
                                      $urandom_range(cols - 1), $urandom_range(31)));
    add_defect(sram, make_coupling($urandom_range(rows - 1), $urandom_range(cols - 1),
                                   $urandom_range(31), $urandom_range(rows - 1),
                                   $urandom_range(cols - 1), $urandom_range(31),
                                   cf_trigger_e'($urandom_range(3)),
                                   cf_effect_e'($urandom_range(2))));
  endtask

  // ==========================================================================
  // Default sequence
  // ==========================================================================

  task automatic default_tests();
    cmd_t command;

    // Reset values
    phase = "reset values";
    expect_reg(MbistBase + CREG_MBIST_STATUS, {28'b0, 3'(STATUS_OK), 1'b0});
    expect_reg(MbistBase + CREG_MBIST_PROGRAM, 32'h0);

    // Each defect kind under both built-in programs
    for (int kind = 0; kind < 5; kind++) begin
      for (int algo = 0; algo < 2; algo++) begin
        sram_defect_t defect;
        clear_defects();
        case (kind)
          0: defect = make_cell_defect(DEFECT_SA0, 5, 2, 7);
          1: defect = make_cell_defect(DEFECT_SA1, 9, 1, 30);
          2: defect = make_cell_defect(DEFECT_NO_RISE, 3, 3, 0);
          3: defect = make_cell_defect(DEFECT_NO_FALL, 14, 0, 16);
          default: defect = make_coupling(2, 1, 4, 11, 3, 9, CF_ON_RISE, CF_INVERT);
        endcase
        add_defect(3, defect);
        if (kind == 4) begin
          add_defect(3, make_coupling(12, 0, 8, 1, 2, 5, CF_ON_FALL, CF_FORCE1));
          add_defect(3, make_coupling(6, 2, 3, 6, 2, 20, CF_ON_WRITE, CF_FORCE0));
        end
        phase = $sformatf("defect kind %0d", kind);
        checked_run(3, 4, 2, 2, algo);
      end
    end

    // Every read latency, with backpressure on the messages
    msg_ready_percent = 40;
    for (int latency = 1; latency <= 4; latency++) begin
      clear_defects();
      plant_mixed_defects(7, 32, 4);
      phase = "latency";
      checked_run(7, 5, 2, latency, latency % 2);
    end

    // Programmed microcode over all backgrounds
    phase = "program";
    clear_defects();
    plant_mixed_defects(1, 16, 8);
    foreach (program_regs[i]) program_regs[i] = '0;
    program_regs[0] = march_element(1'b0, BG_ROW, MARCH_OP_W0);
    program_regs[1] = march_element(1'b1, BG_ROW, MARCH_OP_R0, MARCH_OP_W1, MARCH_OP_R1,
                                    MARCH_OP_W0, .count(4));
    program_regs[2] = march_element(1'b0, BG_COLUMN, MARCH_OP_W1);
    program_regs[3] = march_element(1'b1, BG_COLUMN, MARCH_OP_R1, MARCH_OP_W0, MARCH_OP_R0,
                                    .count(3));
    program_regs[4] = march_element(1'b0, BG_CHECKER, MARCH_OP_W1, MARCH_OP_R1, .count(2));
    program_regs[5] = march_element(1'b0, BG_SOLID, MARCH_OP_W0, MARCH_OP_R0, MARCH_OP_R0,
                                    MARCH_OP_R0, .count(1));
    foreach (program_regs[i]) write_reg(MbistBase + CREG_MBIST_PROGRAM + 12'(4 * i),
                                        32'(program_regs[i]), 1'b0);
    foreach (program_regs[i]) expect_reg(MbistBase + CREG_MBIST_PROGRAM + 12'(4 * i),
                                         32'(program_regs[i]));
    checked_run(1, 4, 3, 3, MARCH_PROGRAMMED);

    // A program whose reads expect another background fails on every word
    phase = "many failing words";
    clear_defects();
    program_regs[0] = march_element(1'b0, BG_CHECKER, MARCH_OP_W0);
    program_regs[1] = march_element(1'b0, BG_ROW, MARCH_OP_R0);
    program_regs[2] = '0;
    write_reg(MbistBase + CREG_MBIST_PROGRAM, 32'(program_regs[0]), 1'b0);
    write_reg(MbistBase + CREG_MBIST_PROGRAM + 12'd4, 32'(program_regs[1]), 1'b0);
    write_reg(MbistBase + CREG_MBIST_PROGRAM + 12'd8, 32'h0, 1'b0);
    checked_run(2, 6, 1, 1, MARCH_PROGRAMMED);

    // Refused commands
    phase = "refused";
    checked_run(4, 11, 0, 1, MARCH_C_MINUS);
    checked_run(4, 0, 0, 1, MARCH_C_MINUS);
    checked_run(4, 3, 1, 1, 3);
    write_reg(MbistBase + CREG_MBIST_PROGRAM, 32'h0, 1'b0);
    foreach (program_regs[i]) program_regs[i] = '0;
    checked_run(4, 3, 1, 1, MARCH_PROGRAMMED);
    clear_monitors();
    command       = run_cmd(4, 3, 1, 1, MARCH_C_MINUS);
    command.mtype = MSG_LRC_CMD;
    send_cmd(command);
    wait_compl(200);
    if (messages.size() != 1) fail("refused command answered by more than a COMPL");
    else check_compl(messages[0], command.tag, STATUS_ERROR, 16'h0);
    write_reg(MbistBase + CREG_MBIST_STATUS, 32'h0, 1'b1);
    write_reg(MbistBase + 12'h0FC, 32'h0, 1'b1);

    // Repair registers loaded through the chain make a failing SRAM pass
    phase = "repair";
    begin
      repair_word_t words[Srams];
      clear_defects();
      add_defect(5, make_cell_defect(DEFECT_SA0, 7, 2, 9));
      add_defect(5, make_cell_defect(DEFECT_NO_RISE, 7, 1, 30));
      add_defect(5, make_coupling(3, 0, 4, 12, 3, 17, CF_ON_RISE, CF_INVERT));
      add_defect(5, make_cell_defect(DEFECT_SA1, 20, 1, 3));
      add_defect(9, make_cell_defect(DEFECT_SA1, 2, 0, 0));
      checked_run(5, 5, 2, 2, MARCH_C_MINUS);
      foreach (words[s]) words[s] = '0;
      words[5].row0_en = 1'b1;
      words[5].row0    = 10'd7;
      words[5].col1_en = 1'b1;
      words[5].col1    = {5'd17, 3'd3};
      words[5].col0_en = 1'b1;
      words[5].col0    = {5'd3, 3'd1};
      words[9].row1_en = 1'b1;
      words[9].row1    = 10'd2;
      load_repair_chain(words);
      phase = "repaired";
      checked_run(5, 5, 2, 2, MARCH_C_MINUS);
      checked_run(5, 5, 2, 4, MARCH_CHECKER);
      checked_run(9, 3, 0, 1, MARCH_C_MINUS);
    end

    // Abort in mid-run
    phase = "abort";
    clear_defects();
    msg_ready_percent = 70;
    start_run(6, 8, 3, 2, MARCH_C_MINUS, command);
    repeat (1000) @(posedge clk_i);
    write_reg(MbistBase + CREG_MBIST_PROGRAM, 32'h0000_8000, 1'b1);
    expect_reg(MbistBase + CREG_MBIST_PROGRAM, 32'h0);
    expect_reg(MbistBase + CREG_MBIST_STATUS, 32'h1, 32'h1);
    repeat (2000) @(posedge clk_i);
    abort <= 1'b1;
    repeat (2) @(posedge clk_i);
    abort <= 1'b0;
    check_aborted(command);

    // Power drop in mid-run, then a clean run after power returns
    phase = "power drop";
    start_run(8, 8, 3, 3, MARCH_CHECKER, command);
    repeat (2500) @(posedge clk_i);
    pwr <= 1'b0;
    foreach (loaded[s]) loaded[s] = '0;
    foreach (refs[s]) refs[s].forget_contents();
    check_aborted(command);
    repeat (20) @(posedge clk_i);
    pwr <= 1'b1;
    repeat (10) @(posedge clk_i);
    phase = "after power";
    checked_run(8, 4, 1, 3, MARCH_C_MINUS);

    // Power falls right after the last read; the fall is seen only after the compare
    phase = "late power fall";
    begin
      march_result_t want;
      int unsigned   issued;
      prepare_model(10, 3, 0);
      model.run(MARCH_C_MINUS, program_regs, want);
      start_run(10, 3, 0, 1, MARCH_C_MINUS, command);
      issued = 0;
      while (issued < want.ops) begin
        @(posedge clk_i);
        if (sram_req.req) issued++;
      end
      pwr <= 1'b0;
      foreach (refs[s]) refs[s].forget_contents();
      check_aborted(command);
      pwr <= 1'b1;
      repeat (10) @(posedge clk_i);
    end

    // A command offered under abort is taken and ends ABORTED
    phase = "command under abort";
    msg_ready_percent = 100;
    clear_monitors();
    @(posedge clk_i);
    abort <= 1'b1;
    command = run_cmd(3, 4, 2, 2, MARCH_C_MINUS);
    @(posedge clk_i);
    cmd_valid <= 1'b1;
    cmd       <= command;
    begin
      int unsigned waited;
      waited = 0;
      do begin
        @(posedge clk_i);
        waited++;
      end while (!cmd_ready && waited < 200);
      if (!cmd_ready) fail("command not taken under abort");
    end
    cmd_valid <= 1'b0;
    check_aborted(command);
    abort <= 1'b0;
    repeat (10) @(posedge clk_i);

    // Reset under traffic, then a register read and a command in the first cycle after reset
    phase = "reset under traffic";
    msg_ready_percent = 100;
    start_run(11, 8, 3, 1, MARCH_C_MINUS, command);
    repeat (1500) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b0;
    repeat (3) @(posedge clk_i);
    clear_monitors();
    u_cluster.set_geometry(12, 3, 1);
    prepare_model(12, 3, 1);
    command       = run_cmd(12, 3, 1, 1, MARCH_CHECKER);
    cmd_valid     = 1'b1;
    cmd           = command;
    reg_req       = '0;
    reg_req.valid = 1'b1;
    reg_req.host  = HOST_JTAG;
    reg_req.addr  = MbistBase + CREG_MBIST_FAILS;
    @(negedge clk_i);
    rst_ni = 1'b1;
    @(posedge clk_i);
    reg_req <= '0;
    @(posedge clk_i);
    if (reg_rsp.error || reg_rsp.rdata != 32'h0) begin
      fail($sformatf("MBIST_FAILS in the first cycle after reset reads %08h error %0b",
                     reg_rsp.rdata, reg_rsp.error));
    end
    if (!cmd_ready) begin
      do @(posedge clk_i); while (!cmd_ready);
    end
    cmd_valid <= 1'b0;
    @(posedge clk_i);
    begin
      march_result_t want;
      model.run(MARCH_CHECKER, program_regs, want);
      wait_compl(want.ops * 2 + 4000);
      if (messages.size() == 0) fail("no answer to the command offered at reset release");
      else check_compl(messages[messages.size()-1], command.tag, want.status,
                       hw_ref_march::compl_info(want.count));
      if (bira_fails.size() != want.fails.size()) fail("failing words after reset");
    end
  endtask

  // ==========================================================================
  // Heartbeat sequence
  // ==========================================================================

  // Runs wait for the repair chain on repair_ready_i, at the start and before the COMPL
  task automatic gate_tests();
    cmd_t        command;
    logic [31:0] data;
    logic        error;

    phase = "gate run waits";
    clear_defects();
    repair_ready <= 1'b0;
    start_run(3, 4, 2, 1, MARCH_C_MINUS, command);
    repeat (1300) @(posedge clk_i);
    if (bira_starts != 0 || ops[3] != 0) fail("run started while repair_ready_i was low");
    if (compls != 0) fail("COMPL while the command waits");
    if (heartbeats != 2) fail($sformatf("%0d heartbeats in a wait of 1,300 cycles", heartbeats));
    reg_access(1'b0, MbistBase + CREG_MBIST_STATUS, '0, data, error);
    if (error || !data[0]) fail($sformatf("MBIST_STATUS %08h while a command waits", data));

    phase = "gate COMPL waits";
    repair_ready <= 1'b1;
    while (bira_starts == 0) @(posedge clk_i);
    repair_ready <= 1'b0;
    while (bira_ends == 0) @(posedge clk_i);
    repeat (700) @(posedge clk_i);
    if (compls != 0) fail("COMPL before repair_ready_i rose");
    if (ops[3] != 640) fail($sformatf("%0d operations, want 640", ops[3]));
    repair_ready <= 1'b1;
    wait_compl(20);
    check_compl(messages[messages.size()-1], command.tag, STATUS_OK, 16'd0);
    expect_run_beats(4, 6);

    phase = "gate abort while waiting";
    repair_ready <= 1'b0;
    start_run(3, 4, 2, 1, MARCH_C_MINUS, command);
    repeat (100) @(posedge clk_i);
    abort <= 1'b1;
    repeat (2) @(posedge clk_i);
    abort <= 1'b0;
    check_aborted(command);
    if (ops[3] != 0) fail("an aborted waiting run issued operations");

    phase = "gate abort while the COMPL waits";
    repair_ready <= 1'b1;
    start_run(3, 4, 2, 1, MARCH_C_MINUS, command);
    while (bira_starts == 0) @(posedge clk_i);
    repair_ready <= 1'b0;
    while (bira_ends == 0) @(posedge clk_i);
    repeat (50) @(posedge clk_i);
    if (compls != 0) fail("COMPL before repair_ready_i rose");
    abort <= 1'b1;
    repeat (2) @(posedge clk_i);
    abort <= 1'b0;
    wait_compl(20);
    check_compl(messages[messages.size()-1], command.tag, STATUS_OK, 16'd0);
    repair_ready <= 1'b1;
    repeat (20) @(posedge clk_i);

    // Wait bound of 64 heartbeats (32,768 cycles)
    phase = "gate wait bound";
    repair_ready <= 1'b0;
    start_run(5, 4, 2, 1, MARCH_C_MINUS, command);
    begin
      int unsigned waited;
      waited = 0;
      while (compls == 0 && waited < 40000) begin
        @(posedge clk_i);
        waited++;
      end
      if (compls == 0) fail("no COMPL within 40,000 cycles of a wait that never ends");
      else if (waited < 32768 || waited > 32768 + 40) begin
        fail($sformatf("COMPL %0d cycles after the command, want 32,768 to 32,808", waited));
      end
    end
    repeat (10) @(posedge clk_i);
    check_compl(messages[messages.size()-1], command.tag, STATUS_BUSY, 16'd0);
    if (heartbeats != 64) fail($sformatf("%0d heartbeats before the BUSY COMPL, want 64",
                                         heartbeats));
    if (bira_starts != 0 || bira_ends != 0) fail("analyser pulses for a command ended BUSY");
    foreach (ops[i]) if (ops[i] != 0) fail("SRAM operations for a command ended BUSY");
    expect_reg(MbistBase + CREG_MBIST_STATUS, {28'b0, 3'(STATUS_BUSY), 1'b0});

    phase = "gate run after a BUSY end";
    repair_ready <= 1'b1;
    checked_run(5, 4, 2, 1, MARCH_C_MINUS);
  endtask

  // The 64th heartbeat of a wait falls due in the cycle that ends 64 * 512
  // edges after the first waiting cycle, which ends at edge c + 1 for a
  // command taken at c. A command that sees repair_ready_i, abort_i or low
  // power in that cycle is not waiting, so it runs and does not end BUSY.
  task automatic wait_edge_case(string name, bit raise_ready, bit raise_abort, int unsigned late);
    cmd_t        command;
    int unsigned beats;

    phase = name;
    clear_defects();
    repair_ready <= 1'b0;
    start_run(3, 4, 2, 1, MARCH_C_MINUS, command);
    repeat (64 * HeartbeatPeriod + late) @(posedge clk_i);
    if (bira_starts != 0 || compls != 0) fail("command ended before the 64th heartbeat");
    if (late == 0 && heartbeats != 63) begin
      fail($sformatf("%0d heartbeats one cycle before the 64th is due, want 63", heartbeats));
    end
    if (raise_ready) repair_ready <= 1'b1;
    if (raise_abort) abort <= 1'b1;
    @(posedge clk_i);
    abort <= 1'b0;
    repair_ready <= 1'b1;
    wait_compl(20000);
    beats = heartbeats;
    if (late != 0) begin
      check_compl(messages[messages.size()-1], command.tag, STATUS_BUSY, 16'd0);
      if (bira_starts != 0 || ops[3] != 0) fail("a run after the BUSY end");
      if (beats != 64) fail($sformatf("%0d heartbeats before BUSY, want 64", beats));
    end else if (raise_abort) begin
      check_aborted(command);
      if (ops[3] != 0) fail("a run started under abort issued operations");
      if (beats < 64) fail($sformatf("%0d heartbeats, want the 64th sent", beats));
    end else begin
      check_compl(messages[messages.size()-1], command.tag, STATUS_OK, 16'd0);
      if (bira_starts != 1 || ops[3] != 640) begin
        fail($sformatf("%0d starts and %0d operations, want one run of 640", bira_starts,
                       ops[3]));
      end
      if (beats < 64) fail($sformatf("%0d heartbeats, want the 64th sent", beats));
      expect_reg(MbistBase + CREG_MBIST_STATUS, {28'b0, 3'(STATUS_OK), 1'b0});
    end
    repeat (20) @(posedge clk_i);
  endtask

  task automatic wait_edge_tests();
    wait_edge_case("ready in the cycle of the 64th heartbeat", 1'b1, 1'b0, 0);
    wait_edge_case("abort in the cycle of the 64th heartbeat", 1'b0, 1'b1, 0);
    wait_edge_case("ready one cycle after the 64th heartbeat", 1'b1, 1'b0, 1);
    wait_edge_case("abort one cycle after the 64th heartbeat", 1'b0, 1'b1, 1);
  endtask

  task automatic heartbeat_tests();
    cmd_t command;

    // Nothing while idle after reset
    phase = "heartbeat idle";
    repeat (3000) @(posedge clk_i);
    if (heartbeats != 0) fail("HEARTBEAT before any run");

    // 81,920 operations at full message rate, with failing words reported on the way
    phase = "heartbeat long run";
    msg_ready_percent = 100;
    clear_defects();
    add_defect(13, make_cell_defect(DEFECT_SA0, 100, 3, 4));
    add_defect(13, make_cell_defect(DEFECT_SA1, 400, 6, 17));
    add_defect(13, make_cell_defect(DEFECT_NO_RISE, 700, 1, 30));
    add_defect(13, make_cell_defect(DEFECT_NO_FALL, 1000, 7, 2));
    checked_run(13, 10, 3, 2, MARCH_C_MINUS);
    expect_run_beats(160, 160);

    // A program of 61 operations a word over 256 words: 15,616 cycles, messages taken 40 %
    phase = "heartbeat programmed run";
    msg_ready_percent = 40;
    clear_defects();
    plant_mixed_defects(14, 32, 8);
    foreach (program_regs[i]) begin
      program_regs[i] = march_element(1'(i % 2), BG_SOLID, MARCH_OP_R0, MARCH_OP_W1, MARCH_OP_R1,
                                      MARCH_OP_W0, .count(4));
    end
    program_regs[0] = march_element(1'b0, BG_SOLID, MARCH_OP_W0);
    foreach (program_regs[i]) write_reg(MbistBase + CREG_MBIST_PROGRAM + 12'(4 * i),
                                        32'(program_regs[i]), 1'b0);
    checked_run(14, 5, 3, 3, MARCH_PROGRAMMED);
    expect_run_beats(30, 30);
    msg_ready_percent = 100;

    // The count restarts: 1,280 operations then 320, so no heartbeat falls in the second
    phase = "heartbeat restart";
    clear_defects();
    checked_run(15, 4, 3, 1, MARCH_C_MINUS);
    expect_run_beats(2, 2);
    checked_run(15, 2, 3, 1, MARCH_C_MINUS);
    expect_run_beats(0, 0);

    // Refused and short runs send none
    phase = "heartbeat short runs";
    checked_run(4, 11, 0, 1, MARCH_C_MINUS);
    expect_run_beats(0, 0);
    checked_run(4, 3, 3, 4, MARCH_CHECKER);
    expect_run_beats(0, 0);

    // Abort at about 1,300 cycles: two heartbeats, none after the COMPL
    phase = "heartbeat abort";
    start_run(6, 10, 3, 2, MARCH_C_MINUS, command);
    repeat (1300) @(posedge clk_i);
    abort <= 1'b1;
    repeat (2) @(posedge clk_i);
    abort <= 1'b0;
    check_aborted(command);
    expect_run_beats(2, 2);
    repeat (3000) @(posedge clk_i);

    // Power lost at about 2,100 cycles: four heartbeats
    phase = "heartbeat power drop";
    start_run(8, 10, 3, 3, MARCH_CHECKER, command);
    repeat (2100) @(posedge clk_i);
    pwr <= 1'b0;
    foreach (loaded[s]) loaded[s] = '0;
    foreach (refs[s]) refs[s].forget_contents();
    check_aborted(command);
    expect_run_beats(4, 4);
    repeat (3000) @(posedge clk_i);
    pwr <= 1'b1;
    repeat (10) @(posedge clk_i);

    $display("tb_mbist: heartbeats %0d to %0d cycles apart, at most %0d cycles after due",
             beat_gap_min, beat_gap_max, beat_latency_max);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    int unsigned seed;

    #1 rst_ni = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "default";
    void'($urandom(seed));

    foreach (refs[s]) refs[s] = new();
    model      = refs[0];
    foreach (loaded[s]) loaded[s] = '0;
    cmd_valid  = 1'b0;
    cmd        = '0;
    reg_req    = '0;
    abort      = 1'b0;
    repair_ready = 1'b1;
    repair_req = '0;
    foreach (program_regs[i]) program_regs[i] = '0;
    clear_monitors();
    repeat (5) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
    clear_defects();

    if (test_name == "heartbeat") heartbeat_tests();
    else if (test_name == "gate") gate_tests();
    else if (test_name == "wait_edge") wait_edge_tests();
    else default_tests();

    phase = "end";
    repeat (20) @(posedge clk_i);
    if (failures == 0) $display("PASS tb_mbist %s", test_name);
    $finish;
  end

endmodule
