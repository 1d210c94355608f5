// ============================================================================
// tb_scanhost.sv  Scan host unit testbench
// ============================================================================

module tb_scanhost;

  import hw_pkg::*;
  import hw_reg_pkg::*;
  import hw_ref_pkg::*;

  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam logic [RegAddrWidth-1:0] ScanBase = 12'h100;

  // ==========================================================================
  // Clock, reset and the unit
  // ==========================================================================

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  always #5 clk_i = !clk_i;

  logic      scan_valid;
  logic      scan_ready;
  pkt_flit_t scan_flit;
  logic      scan_release;
  logic      msg_valid;
  logic      msg_ready;
  msg_t      msg;
  reg_req_t  reg_req;
  reg_rsp_t  reg_rsp;
  logic      abort;
  scan_req_t scan_req;
  scan_rsp_t scan_rsp;

  hw_scanhost u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .scan_valid_i  (scan_valid),
      .scan_ready_o  (scan_ready),
      .scan_flit_i   (scan_flit),
      .scan_release_o(scan_release),
      .msg_valid_o   (msg_valid),
      .msg_ready_i   (msg_ready),
      .msg_o         (msg),
      .reg_req_i     (reg_req),
      .reg_rsp_o     (reg_rsp),
      .abort_i       (abort),
      .scan_req_o    (scan_req),
      .scan_rsp_i    (scan_rsp)
  );

  hw_scan_chain_model u_chains (
      .clk_i     (clk_i),
      .pwr_i     (1'b1),
      .scan_req_i(scan_req),
      .scan_rsp_o(scan_rsp)
  );

  // ==========================================================================
  // Failure bookkeeping
  // ==========================================================================

  int unsigned failures = 0;
  string       test_name = "default";
  string       first_failure = "";
  string       phase = "start";
  longint unsigned cycle = 0;

  // The first failure ends the test, so its line is the final one in both simulators
  function automatic void fail(string reason);
    failures++;
    if (failures > 1) return;
    first_failure = $sformatf("%s: %s", phase, reason);
    $display("FAIL tb_scanhost: %s", first_failure);
    $error("%s", first_failure);
    $finish;
  endfunction

  always @(posedge clk_i) begin
    cycle++;
    if (cycle > WatchdogCycles) fail("watchdog expired");
  end

  // ==========================================================================
  // Packet driver
  // ==========================================================================

  hw_scan_packet tx_queue[$];
  hw_scan_packet sent[$];
  hw_scan_packet current;
  int unsigned   flit_index;
  int unsigned   valid_percent = 100;
  bit            offer_in_reset = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (offer_in_reset && current == null && tx_queue.size() != 0) begin
        current    = tx_queue.pop_front();
        flit_index = 0;
      end
      if (offer_in_reset && current != null) begin
        scan_valid        <= 1'b1;
        scan_flit.head    <= 1'b1;
        scan_flit.tail    <= (current.flits.size() == 1);
        scan_flit.payload <= current.flits[0];
      end else begin
        scan_valid <= 1'b0;
        current = null;
      end
    end else begin
      if (scan_valid && scan_ready) begin
        flit_index++;
        if (flit_index == current.flits.size()) begin
          sent.push_back(current);
          current = null;
        end
      end
      if (current == null && tx_queue.size() != 0) begin
        current    = tx_queue.pop_front();
        flit_index = 0;
      end
      if (current != null && ((scan_valid && !scan_ready) ||
                              $urandom_range(99) < valid_percent)) begin
        scan_valid      <= 1'b1;
        scan_flit.head  <= (flit_index == 0);
        scan_flit.tail  <= (flit_index == current.flits.size() - 1);
        scan_flit.payload <= current.flits[flit_index];
      end else begin
        scan_valid <= 1'b0;
        scan_flit  <= pkt_flit_t'({$urandom, $urandom, $urandom});
      end
    end
  end

  // While in reset the unit must take nothing
  always @(posedge clk_i) begin
    if (!rst_ni && scan_ready) fail("scan_ready_o high in reset");
  end

  // ==========================================================================
  // Message and credit checker
  // ==========================================================================

  // Every packet handed over is credited exactly once and in order, by the
  // credit field of the result whose window ends at its last slice or else by
  // a release pulse.
  hw_ref_scan    runs[$];
  msg_t          error_tags[$];
  int unsigned   msg_ready_percent = 100;
  int unsigned   results_seen;
  int unsigned   errors_seen;
  int unsigned   heartbeats;
  int unsigned   credited;
  int unsigned   credit_results;
  int unsigned   credit_releases;
  int unsigned   results_due;
  int unsigned   errors_due;
  bit            lenient;

  task automatic clear_expectations();
    runs.delete();
    error_tags.delete();
    sent.delete();
    tx_queue.delete();
    results_seen = 0;
    errors_seen  = 0;
    credited     = 0;
    results_due  = 0;
    errors_due   = 0;
  endtask

  // Credit of the oldest packet not yet credited
  function automatic void take_credit(bit in_result, msg_t m);
    string how;
    how = in_result ? $sformatf("credit in SCAN_RESULT %08h", m.fields) : "release pulse";
    if (credited >= sent.size()) begin
      fail($sformatf("%s with no packet fully handed over (%0d credited)", how, credited));
      return;
    end
    results_due += sent[credited].results;
    errors_due  += sent[credited].expect_error;
    if (!lenient) begin
      if (in_result && !sent[credited].credit_in_result()) begin
        fail($sformatf("%s for packet %0d, whose credit is due by release", how, credited));
      end
      if (!in_result && sent[credited].credit_in_result()) begin
        fail($sformatf("%s for packet %0d, whose last slice ends a window", how, credited));
      end
      if (results_seen < results_due || errors_seen < errors_due) begin
        fail($sformatf("%s for packet %0d after %0d of %0d results and %0d of %0d errors", how,
                       credited, results_seen, results_due, errors_seen, errors_due));
      end
    end
    if (in_result) credit_results++;
    else credit_releases++;
    credited++;
  endfunction

  // Under abort the model does not know which window ends were shifted, so
  // the credit field is left unchecked there and only the count is kept.
  function automatic void check_message(msg_t m);
    if (m.mtype == MSG_SCAN_RESULT) begin
      string               why;
      scan_result_fields_t fields;
      fields = m.fields;
      while (runs.size() != 0 && runs[0].all_results_seen()) void'(runs.pop_front());
      if (runs.size() == 0) begin
        if (!lenient) fail($sformatf("SCAN_RESULT %08h with no run", m.fields));
      end else begin
        why = runs[0].check_result(m, 1'b1, !lenient);
        if (why != "") fail(why);
        results_seen++;
      end
      if (fields.credit) take_credit(1'b1, m);
    end else if (m.mtype == MSG_COMPL) begin
      compl_fields_t fields;
      fields = m.fields;
      if (error_tags.size() == 0) begin
        if (!lenient) fail($sformatf("unexpected COMPL tag %02h fields %08h", m.tag, m.fields));
        return;
      end
      if (m.tag != error_tags[0].tag || m.fields != error_tags[0].fields || m.has_data) begin
        fail($sformatf("COMPL tag %02h fields %08h, want tag %02h fields %08h", m.tag, m.fields,
                       error_tags[0].tag, error_tags[0].fields));
      end
      void'(error_tags.pop_front());
      errors_seen++;
    end else if (m.mtype == MSG_HEARTBEAT) begin
      if (m.tag != '0 || m.fields[1:0] != UNIT_SCAN) begin
        fail($sformatf("HEARTBEAT tag %02h fields %08h", m.tag, m.fields));
      end
      heartbeats++;
    end else begin
      fail($sformatf("unexpected message type %02h", m.mtype));
    end
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      msg_ready <= 1'b0;
    end else begin
      if (msg_valid && msg_ready) check_message(msg);
      if (scan_release) take_credit(1'b0, '0);
      msg_ready <= ($urandom_range(99) < msg_ready_percent);
    end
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

  // A heartbeat is due after every 512 shifts of a run and never counts a
  // capture. While the run boundaries are known (beat_exact) each heartbeat is
  // matched to its due shift; otherwise only the total is bounded.
  localparam int unsigned HeartbeatLate = 16;

  bit              beat_exact = 1'b0;
  int unsigned     beat_runs[$];
  int unsigned     run_shifts = 0;
  longint unsigned beat_due[$];
  int unsigned     beat_due_run[$];
  int unsigned     beats_per_run[$];
  int unsigned     runs_checked = 0;
  bit              beat_offered = 1'b0;
  int unsigned     shifts_seen = 0;
  int unsigned     captures_seen = 0;
  int unsigned     beats_seen = 0;
  longint unsigned beat_latency_min = '1;
  longint unsigned beat_latency_max = 0;

  task automatic beat_start(bit exact);
    beat_exact = exact;
    beat_runs.delete();
    beat_due.delete();
    beat_due_run.delete();
    beats_per_run = '{0};
    runs_checked  = 0;
    run_shifts    = 0;
    shifts_seen   = 0;
    captures_seen = 0;
    beats_seen    = 0;
  endtask

  function automatic void beat_close_run();
    beats_per_run.push_back(0);
    run_shifts = 0;
    if (beat_runs.size() != 0) void'(beat_runs.pop_front());
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      beat_offered = 1'b0;
      beat_due.delete();
      beat_due_run.delete();
      run_shifts    = 0;
      shifts_seen   = 0;
      captures_seen = 0;
      beats_seen    = 0;
    end else begin
      // Offer and take, checked before this edge's shift is counted
      if (msg_valid && msg.mtype == MSG_HEARTBEAT) begin
        if (!beat_offered) begin
          if ((beats_seen + 1) * HeartbeatPeriod > shifts_seen) begin
            fail($sformatf("HEARTBEAT %0d offered after %0d shifts", beats_seen + 1, shifts_seen));
          end
          if (beat_exact) begin
            if (beat_due.size() == 0) begin
              fail($sformatf("HEARTBEAT offered after %0d shifts of the run", run_shifts));
            end else begin
              if (msg_ready_percent == 100 && cycle > beat_due[0] + HeartbeatLate) begin
                fail($sformatf("HEARTBEAT offered %0d cycles after its 512th shift",
                               cycle - beat_due[0]));
              end
              if (cycle - beat_due[0] > beat_latency_max) beat_latency_max = cycle - beat_due[0];
              if (cycle - beat_due[0] < beat_latency_min) beat_latency_min = cycle - beat_due[0];
            end
          end
          beat_offered = 1'b1;
        end
        if (msg_ready) begin
          beat_offered = 1'b0;
          beats_seen++;
          if (beat_exact && beat_due.size() != 0) begin
            beats_per_run[beat_due_run[0]]++;
            void'(beat_due.pop_front());
            void'(beat_due_run.pop_front());
          end
        end
      end

      // A due heartbeat must not wait long while messages are taken at once
      if (beat_exact && msg_ready_percent == 100 && beat_due.size() != 0 && !beat_offered &&
          cycle > beat_due[0] + HeartbeatLate) begin
        fail($sformatf("no HEARTBEAT %0d cycles after the 512th shift", cycle - beat_due[0]));
      end

      if (scan_req.capture && scan_rsp.ready) captures_seen++;
      if (scan_req.shift && scan_rsp.ready) begin
        shifts_seen++;
        if (beat_exact) begin
          run_shifts++;
          if (run_shifts % HeartbeatPeriod == 0) begin
            beat_due.push_back(cycle);
            beat_due_run.push_back(beats_per_run.size() - 1);
          end
          if (beat_runs.size() != 0 && run_shifts == beat_runs[0]) beat_close_run();
        end
      end

      // An abort ends the run in progress, so the next run counts from zero
      if (abort && beat_exact && run_shifts != 0) beat_close_run();
    end
  end

  // ==========================================================================
  // Register access
  // ==========================================================================

  task automatic reg_read(logic [RegAddrWidth-1:0] address, output logic [31:0] data,
                          output logic error);
    @(posedge clk_i);
    reg_req       <= '0;
    reg_req.valid <= 1'b1;
    reg_req.host  <= HOST_APB;
    reg_req.addr  <= address;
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
    reg_read(address, data, error);
    if (error || ((data ^ want) & mask) != 0) begin
      fail($sformatf("register %03h reads %08h error %0b, want %08h under mask %08h", address,
                     data, error, want, mask));
    end
  endtask

  // ==========================================================================
  // Sequences
  // ==========================================================================

  endpoint_t cluster_ep;
  endpoint_t ctrl_ep;
  logic [TagWidth-1:0] next_tag = 8'h10;

  function automatic hw_ref_scan new_run(int unsigned length, int unsigned patterns,
                                         int unsigned mask_percent);
    hw_ref_scan run;
    run = new(length, patterns, next_tag, cluster_ep, ctrl_ep);
    next_tag++;
    run.fill_random(mask_percent);
    return run;
  endfunction

  // Queue a whole run; faults are planted in the chain model and the reference
  task automatic queue_run(hw_ref_scan run, int unsigned min_slices, int unsigned max_slices);
    hw_scan_packet packets[$];
    run.compute_results();
    runs.push_back(run);
    beat_runs.push_back(run.total_slices());
    run.build_run(min_slices, max_slices, packets);
    foreach (packets[i]) tx_queue.push_back(packets[i]);
  endtask

  function automatic msg_t compl_msg(logic [TagWidth-1:0] tag, status_e status);
    msg_t          m;
    compl_fields_t fields;
    fields        = '0;
    fields.unit   = UNIT_SCAN;
    fields.status = status;
    m             = '0;
    m.mtype       = MSG_COMPL;
    m.tag         = tag;
    m.fields      = fields;
    return m;
  endfunction

  // A one-flit packet of any type that the scan host must answer with a COMPL
  task automatic send_refused(hw_ref_scan owner, msg_type_e mtype, logic [FieldsWidth-1:0] fields,
                              status_e status, int unsigned flits = 1);
    hw_scan_packet packet;
    packet = new();
    packet.flits.push_back(owner.head_word(mtype, flits, fields));
    for (int i = 1; i < flits; i++) packet.flits.push_back({$urandom, $urandom});
    packet.expect_error = 1'b1;
    error_tags.push_back(compl_msg(owner.tag, status));
    tx_queue.push_back(packet);
  endtask

  task automatic wait_idle(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while ((tx_queue.size() != 0 || current != null || credited != sent.size()) &&
           waited < limit) begin
      @(posedge clk_i);
      waited++;
    end
    repeat (20) @(posedge clk_i);
    if (waited >= limit) begin
      fail($sformatf("not idle after %0d cycles: %0d queued, %0d of %0d credited", limit,
                     tx_queue.size(), credited, sent.size()));
    end
  endtask

  // Every heartbeat that fell due has been sent, and no run boundary is left open
  function automatic void check_beats();
    if (beat_exact && beat_due.size() != 0) begin
      fail($sformatf("%0d heartbeats due and not sent", beat_due.size()));
    end
    if (beat_exact && run_shifts != 0) begin
      fail($sformatf("%0d shifts past the end of the runs queued", run_shifts));
    end
  endfunction

  task automatic check_run_end(hw_ref_scan run, int unsigned length, int unsigned patterns);
    if (!run.all_results_seen()) begin
      fail($sformatf("run tag %02h: %0d of %0d results", run.tag, run.next_result, patterns));
    end
    if (u_chains.shifts != (patterns + 1) * length) begin
      fail($sformatf("run tag %02h: %0d shifts, want %0d", run.tag, u_chains.shifts,
                     (patterns + 1) * length));
    end
    if (u_chains.captures != patterns) begin
      fail($sformatf("run tag %02h: %0d captures, want %0d", run.tag, u_chains.captures,
                     patterns));
    end
    if (error_tags.size() != 0) fail($sformatf("%0d error completions missing", error_tags.size()));
    check_beats();
    expect_reg(ScanBase + CREG_SCAN_STATUS, 32'h0, 32'h1);
    expect_reg(ScanBase + CREG_SCAN_PATTERNS, patterns);
    expect_reg(ScanBase + CREG_SCAN_FAILS, run.fail_patterns);
    for (int i = 0; i < ScanLogEntries; i++) begin
      if (i < run.log_entries.size()) begin
        expect_reg(ScanBase + CREG_SCAN_LOG + 12'(8 * i), run.log_entries[i].word0);
        expect_reg(ScanBase + CREG_SCAN_LOG + 12'(8 * i + 4), run.log_entries[i].word1);
      end
    end
  endtask

  task automatic full_run(int unsigned length, int unsigned patterns, int unsigned faults,
                          int unsigned min_slices, int unsigned max_slices);
    hw_ref_scan run;
    phase = $sformatf("run L=%0d N=%0d", length, patterns);
    prepare_chains(length);
    run = new_run(length, patterns, 90);
    for (int f = 0; f < faults; f++) begin
      int unsigned pattern;
      int unsigned chain;
      int unsigned position;
      pattern  = $urandom_range(patterns - 1);
      chain    = $urandom_range(NumChains - 1);
      position = $urandom_range(length - 1);
      u_chains.add_fault(pattern, chain, position);
      run.plant_fault(pattern, chain, position);
      if (f % 3 == 0) run.set_compare(pattern, chain, position, 1'b1);
    end
    queue_run(run, min_slices, max_slices);
    wait_idle(40 * (patterns + 2) * length + 20000);
    check_run_end(run, length, patterns);
  endtask

  task automatic prepare_chains(int unsigned length);
    u_chains.set_length(length);
    u_chains.clear_faults();
  endtask

  task automatic do_reset(int unsigned cycles);
    @(negedge clk_i);
    rst_ni = 1'b0;
    repeat (cycles) @(posedge clk_i);
    clear_expectations();
    @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  // ==========================================================================
  // Default sequence
  // ==========================================================================

  task automatic default_tests();
    logic [31:0] data;
    logic        error;

    beat_start(1'b1);

    // Directed runs at full rate, then with backpressure everywhere
    full_run(1, 5, 0, 1, 8);
    full_run(5, 4, 2, 1, 8);
    valid_percent     = 70;
    msg_ready_percent = 60;
    u_chains.set_ready(65);
    full_run(1, 12, 11, 1, 3);
    full_run(37, 12, 14, 1, 8);
    for (int i = 0; i < 3; i++) begin
      full_run($urandom_range(300, 2), $urandom_range(6, 1), $urandom_range(4), 1, 8);
    end

    // Longest chains, heartbeats while shifting
    valid_percent     = 95;
    msg_ready_percent = 80;
    u_chains.set_ready(90);
    runs_checked = beats_per_run.size() - 1;
    full_run(MaxChainLength, 2, 3, 8, 8);
    expect_run_beats(12);

    // Register map edges
    phase = "registers";
    reg_read(ScanBase + 12'h0FC, data, error);
    if (!error) fail("unmapped scan register 0x1FC answered without error");

    // Waiting for data
    phase = "waiting";
    begin
      hw_ref_scan    run;
      hw_scan_packet packets[$];
      prepare_chains(20);
      run = new_run(20, 2, 80);
      run.compute_results();
      runs.push_back(run);
      beat_runs.push_back(run.total_slices());
      run.build_run(4, 4, packets);
      tx_queue.push_back(packets[0]);
      tx_queue.push_back(packets[1]);
      repeat (200) @(posedge clk_i);
      expect_reg(ScanBase + CREG_SCAN_STATUS, 32'h3, 32'h3);
      for (int i = 2; i < packets.size(); i++) tx_queue.push_back(packets[i]);
      wait_idle(20000);
      check_run_end(run, 20, 2);
    end

    // SCAN_DATA outside a run
    phase = "data outside a run";
    begin
      hw_ref_scan    stray;
      hw_scan_packet packet;
      prepare_chains(4);
      stray  = new_run(4, 1, 50);
      packet = stray.data_packet(0, 3);
      packet.expect_error = 1'b1;
      error_tags.push_back(compl_msg(stray.tag, STATUS_ERROR));
      tx_queue.push_back(packet);
      wait_idle(5000);
      if (errors_seen != 1) fail($sformatf("%0d error completions, want 1", errors_seen));
      if (u_chains.shifts != 0) fail("stray slices were shifted");
    end

    // Slices beyond the end of a run
    phase = "slices beyond the run";
    begin
      hw_ref_scan    run;
      hw_scan_packet packets[$];
      hw_scan_packet last;
      int unsigned   errors_before;
      errors_before = errors_seen;
      prepare_chains(6);
      run = new_run(6, 2, 90);
      run.compute_results();
      runs.push_back(run);
      beat_runs.push_back(run.total_slices());
      run.build_run(6, 6, packets);
      last = packets[packets.size()-1];
      packets[packets.size()-1] = run.data_packet(last.first_slice, last.slices + 3);
      packets[packets.size()-1].expect_error = 1'b1;
      error_tags.push_back(compl_msg(run.tag, STATUS_ERROR));
      foreach (packets[i]) tx_queue.push_back(packets[i]);
      wait_idle(20000);
      check_run_end(run, 6, 2);
      if (errors_seen != errors_before + 1) begin
        fail($sformatf("%0d error completions, want 1", errors_seen - errors_before));
      end
    end

    // Set-up cases and foreign packets; from here on only the total is bounded
    phase = "set-up cases";
    beat_start(1'b0);
    begin
      hw_ref_scan    first;
      hw_ref_scan    second;
      hw_scan_packet packets[$];
      hw_scan_packet setup;
      scan_setup_fields_t fields;

      // A set-up in mid-run ends the run after its finished windows
      prepare_chains(10);
      first = new_run(10, 4, 90);
      first.compute_results();
      first.truncate(1);
      runs.push_back(first);
      first.build_run(5, 5, packets);
      for (int i = 0; i < 5; i++) tx_queue.push_back(packets[i]);
      second = new_run(10, 3, 90);
      second.compute_results();
      runs.push_back(second);
      packets.delete();
      second.build_run(1, 8, packets);
      packets[0].expect_error = 1'b1;
      error_tags.push_back(compl_msg(second.tag, STATUS_ERROR));
      foreach (packets[i]) tx_queue.push_back(packets[i]);
      wait_idle(20000);
      if (!first.all_results_seen() || !second.all_results_seen()) begin
        fail("results missing around a set-up in mid-run");
      end
      expect_reg(ScanBase + CREG_SCAN_PATTERNS, 3);

      // N = 0, a foreign type, and a set-up under abort
      fields = '0;
      send_refused(second, MSG_SCAN_SETUP, fields, STATUS_ERROR);
      send_refused(second, MSG_REG_RD, 32'h104, STATUS_ERROR, 2);
      wait_idle(2000);
      abort <= 1'b1;
      fields.patterns = 16'd2;
      send_refused(second, MSG_SCAN_SETUP, fields, STATUS_ABORTED);
      wait_idle(2000);
      abort <= 1'b0;
      expect_reg(ScanBase + CREG_SCAN_STATUS, 32'h0, 32'h1);

      // A two-flit set-up and a head-only data packet inside a run
      prepare_chains(7);
      first = new_run(7, 2, 90);
      first.compute_results();
      runs.push_back(first);
      packets.delete();
      first.build_run(3, 3, packets);
      packets[0].flits.push_back({$urandom, $urandom});
      packets[0].flits[0][46:43] = 4'd2;
      setup = new();
      setup.flits.push_back(first.head_word(MSG_SCAN_DATA, 1, '0));
      packets.insert(2, setup);
      foreach (packets[i]) tx_queue.push_back(packets[i]);
      wait_idle(20000);
      check_run_end(first, 7, 2);
    end

    // Abort in mid-run, then a clean run
    phase = "abort";
    begin
      hw_ref_scan run;
      prepare_chains(64);
      run = new_run(64, 6, 90);
      queue_run(run, 2, 8);
      repeat (900) @(posedge clk_i);
      lenient = 1'b1;
      tx_queue.delete();
      @(posedge clk_i);
      abort <= 1'b1;
      repeat (3) @(posedge clk_i);
      abort <= 1'b0;
      wait_idle(5000);
      expect_reg(ScanBase + CREG_SCAN_STATUS, 32'h0, 32'h1);
      runs.delete();
      error_tags.delete();
      lenient = 1'b0;
      full_run(9, 4, 2, 1, 8);
    end

    // Under abort the stream is taken and released while the chains hold ready low
    phase = "abort with chains not ready";
    begin
      hw_ref_scan    run;
      hw_scan_packet packets[$];
      prepare_chains(30);
      u_chains.hold_ready_low(1'b1);
      run = new_run(30, 4, 90);
      run.compute_results();
      run.build_run(4, 8, packets);
      foreach (packets[i]) tx_queue.push_back(packets[i]);
      repeat (300) @(posedge clk_i);
      if (tx_queue.size() == 0 && current == null) fail("whole run taken with no shift");
      lenient = 1'b1;
      @(posedge clk_i);
      abort <= 1'b1;
      wait_idle(3000);
      if (u_chains.shifts != 0 || u_chains.captures != 0) begin
        fail($sformatf("%0d shifts and %0d captures with ready held low", u_chains.shifts,
                       u_chains.captures));
      end
      abort <= 1'b0;
      u_chains.hold_ready_low(1'b0);
      repeat (5) @(posedge clk_i);
      clear_expectations();
      lenient = 1'b0;
      full_run(11, 3, 1, 1, 8);
    end

    // Reset under traffic, then an access in the first cycle after reset
    phase = "reset under traffic";
    begin
      hw_ref_scan run;
      prepare_chains(50);
      run = new_run(50, 5, 90);
      queue_run(run, 1, 8);
      repeat (700) @(posedge clk_i);
      lenient = 1'b1;
      do_reset(3);
      reg_req.valid = 1'b1;
      reg_req.host  = HOST_APB;
      reg_req.addr  = ScanBase + CREG_SCAN_STATUS;
      @(posedge clk_i);
      reg_req <= '0;
      @(posedge clk_i);
      if (reg_rsp.error || reg_rsp.rdata[0] != 1'b0) begin
        fail($sformatf("SCAN_STATUS in the first cycle after reset reads %08h error %0b",
                       reg_rsp.rdata, reg_rsp.error));
      end
      repeat (20) @(posedge clk_i);
      lenient = 1'b0;
      expect_reg(ScanBase + CREG_SCAN_PATTERNS, 32'h0);
      expect_reg(ScanBase + CREG_SCAN_FAILS, 32'h0);
      full_run(13, 3, 2, 1, 8);
    end

    // A packet offered in the first cycle after reset
    phase = "packet at reset release";
    begin
      hw_ref_scan    run;
      hw_scan_packet packets[$];
      @(negedge clk_i);
      rst_ni = 1'b0;
      repeat (2) @(posedge clk_i);
      clear_expectations();
      offer_in_reset = 1'b1;
      prepare_chains(3);
      run = new_run(3, 2, 90);
      run.compute_results();
      runs.push_back(run);
      run.build_run(1, 8, packets);
      foreach (packets[i]) tx_queue.push_back(packets[i]);
      valid_percent = 100;
      repeat (3) @(posedge clk_i);
      @(negedge clk_i);
      rst_ni = 1'b1;
      offer_in_reset = 1'b0;
      wait_idle(20000);
      check_run_end(run, 3, 2);
    end
  endtask

  // ==========================================================================
  // Heartbeat sequence
  // ==========================================================================

  // Heartbeats counted for the oldest closed run not yet checked
  function automatic void expect_run_beats(int unsigned want);
    if (runs_checked + 1 >= beats_per_run.size()) begin
      fail("no run closed by the heartbeat monitor");
    end else begin
      if (beats_per_run[runs_checked] != want) begin
        fail($sformatf("%0d heartbeats in the run, want %0d", beats_per_run[runs_checked], want));
      end
      runs_checked++;
    end
  endfunction

  task automatic wait_shifts(int unsigned count, int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (run_shifts < count && waited < limit) begin
      @(posedge clk_i);
      waited++;
    end
    if (run_shifts < count) fail($sformatf("%0d of %0d shifts after %0d cycles", run_shifts, count,
                                           limit));
  endtask

  task automatic quiet_stall(int unsigned cycles, string what);
    int unsigned beats_before;
    int unsigned shifts_before;
    repeat (5) @(posedge clk_i);
    beats_before  = beats_seen;
    shifts_before = shifts_seen;
    repeat (cycles) @(posedge clk_i);
    if (shifts_seen != shifts_before) fail($sformatf("%0d shifts %s", shifts_seen - shifts_before,
                                                     what));
    if (beats_seen != beats_before) fail($sformatf("%0d heartbeats %s", beats_seen - beats_before,
                                                   what));
  endtask

  // A run of which only the set-up and the first slices are sent
  task automatic partial_run(hw_ref_scan run, int unsigned slices, int unsigned windows_done);
    hw_scan_packet packets[$];
    run.compute_results();
    run.truncate(windows_done);
    runs.push_back(run);
    beat_runs.push_back(slices);
    run.build_run(5, 5, packets);
    for (int i = 0; i <= slices / 5; i++) tx_queue.push_back(packets[i]);
  endtask

  task automatic heartbeat_tests();
    hw_ref_scan    run;
    hw_ref_scan    second;
    hw_scan_packet packets[$];
    int unsigned   captures_before;

    valid_percent     = 100;
    msg_ready_percent = 100;
    u_chains.set_ready(100);
    beat_start(1'b1);

    // Longest chains at full rate: every heartbeat within a few cycles of its shift
    phase = "heartbeat spacing";
    full_run(MaxChainLength, 3, 2, 8, 8);
    expect_run_beats(16);

    // Captures outnumber shifts and never count
    phase = "heartbeat captures";
    captures_before = captures_seen;
    full_run(1, 1100, 0, 8, 8);
    expect_run_beats(2);
    full_run(2, 600, 0, 8, 8);
    expect_run_beats(2);
    if (captures_seen - captures_before != 1700) begin
      fail($sformatf("%0d captures, want 1700", captures_seen - captures_before));
    end

    // Backpressure everywhere: exact count, none early
    phase = "heartbeat backpressure";
    valid_percent     = 70;
    msg_ready_percent = 50;
    u_chains.set_ready(60);
    full_run(700, 2, 2, 1, 8);
    expect_run_beats(4);
    full_run(300, 1, 1, 1, 8);
    expect_run_beats(1);
    valid_percent     = 100;
    msg_ready_percent = 100;
    u_chains.set_ready(100);
    repeat (20) @(posedge clk_i);

    // Chains held not ready, before and after the first heartbeat
    phase = "heartbeat ready stall";
    prepare_chains(200);
    run = new_run(200, 6, 90);
    queue_run(run, 8, 8);
    wait_shifts(300, 20000);
    u_chains.hold_ready_low(1'b1);
    quiet_stall(3000, "while the chains held ready low");
    u_chains.hold_ready_low(1'b0);
    wait_shifts(700, 20000);
    u_chains.hold_ready_low(1'b1);
    quiet_stall(3000, "while the chains held ready low");
    u_chains.hold_ready_low(1'b0);
    wait_idle(40000);
    check_run_end(run, 200, 6);
    expect_run_beats(2);

    // No slice to shift: no heartbeat
    phase = "heartbeat data stall";
    prepare_chains(100);
    run = new_run(100, 9, 90);
    run.compute_results();
    runs.push_back(run);
    beat_runs.push_back(run.total_slices());
    run.build_run(5, 5, packets);
    for (int i = 0; i <= 60; i++) tx_queue.push_back(packets[i]);
    wait_shifts(300, 20000);
    quiet_stall(3000, "while waiting for data");
    for (int i = 61; i < packets.size(); i++) tx_queue.push_back(packets[i]);
    wait_idle(40000);
    check_run_end(run, 100, 9);
    expect_run_beats(1);

    // The count restarts with each run: 700 then 500 shifts
    phase = "heartbeat restart";
    full_run(100, 6, 0, 8, 8);
    expect_run_beats(1);
    full_run(100, 4, 0, 8, 8);
    expect_run_beats(0);

    // A set-up in mid-run starts a new count
    phase = "heartbeat set-up in mid-run";
    prepare_chains(100);
    run = new_run(100, 9, 90);
    partial_run(run, 700, 6);
    second = new_run(100, 3, 90);
    second.compute_results();
    runs.push_back(second);
    beat_runs.push_back(second.total_slices());
    packets.delete();
    second.build_run(8, 8, packets);
    packets[0].expect_error = 1'b1;
    error_tags.push_back(compl_msg(second.tag, STATUS_ERROR));
    foreach (packets[i]) tx_queue.push_back(packets[i]);
    wait_idle(40000);
    if (!run.all_results_seen() || !second.all_results_seen()) begin
      fail("results missing around a set-up in mid-run");
    end
    if (error_tags.size() != 0) fail("set-up in mid-run not answered with ERROR");
    check_beats();
    expect_run_beats(1);
    expect_run_beats(0);

    // An abort ends the count; the next run starts from zero
    phase = "heartbeat abort";
    prepare_chains(100);
    run = new_run(100, 9, 90);
    partial_run(run, 700, 6);
    wait_idle(40000);
    check_beats();
    @(posedge clk_i);
    abort <= 1'b1;
    repeat (3) @(posedge clk_i);
    abort <= 1'b0;
    quiet_stall(3000, "after the abort");
    expect_run_beats(1);
    full_run(50, 7, 0, 8, 8);
    expect_run_beats(0);

    phase = "heartbeat end";
    quiet_stall(2000, "outside a run");
    $display("tb_scanhost: %0d heartbeats over %0d shifts and %0d captures since the last count",
             beats_seen, shifts_seen, captures_seen);
    $display("tb_scanhost: heartbeat offered %0d to %0d cycles after its 512th shift",
             beat_latency_min, beat_latency_max);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    int unsigned seed;

    // Reset falls after time zero so that the asynchronous reset sees an edge
    #1 rst_ni = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "default";
    void'($urandom(seed));

    cluster_ep = '{x: 2'd1, y: 2'd0, port: EP_CLUSTER};
    ctrl_ep    = '{x: 2'd0, y: 2'd0, port: EP_CTRL};
    scan_valid = 1'b0;
    scan_flit  = '0;
    reg_req    = '0;
    abort      = 1'b0;
    msg_ready  = 1'b0;
    lenient    = 1'b0;
    heartbeats = 0;
    credit_results  = 0;
    credit_releases = 0;
    clear_expectations();
    u_chains.set_ready(100);

    repeat (5) @(posedge clk_i);
    do_reset(2);

    if (test_name == "heartbeat") heartbeat_tests();
    else default_tests();

    // Both ways of returning a credit must have been seen
    $display("tb_scanhost: %0d credits in SCAN_RESULT, %0d by release pulse", credit_results,
             credit_releases);
    if (credit_results == 0 || credit_releases == 0) fail("a way of returning credits unused");

    if (failures == 0) $display("PASS tb_scanhost %s", test_name);
    $finish;
  end

endmodule
