// ============================================================================
// tb_top_reset.svh  Reset and random-start tests
// ============================================================================

// ============================================================================
// Fabric reset during a JTAG access
// ============================================================================

task automatic test_fabric_reset();
  longint              offsets_ps[4] = '{1_000, 3_000, 5_000, 8_000};
  jtag_status_e        status;
  logic         [31:0] rdata;
  logic         [31:0] value;
  logic         [31:0] stale;
  logic                error;

  // Claim launched, then the fabric reset
  foreach (offsets_ps[i]) begin
    jtag_fabric_start(1'b1, REG_LOCK, lock_word(LOCK_OP_CLAIM));
    #(real'(offsets_ps[i]) / 1000.0);
    fabric_reset(16);
    jtag_fabric_wait(status, rdata);
    check(status == JTAG_ABORTED, $sformatf(
          "claim cut by reset at %0d ps: status %s", offsets_ps[i], status.name()));
    apb_read(REG_LOCK);
    repeat (500) @(posedge clk);
    apb_read(REG_LOCK);
  end

  // SCRATCH write launched, then the fabric reset
  foreach (offsets_ps[i]) begin
    jtag_write(REG_LOCK, lock_word(LOCK_OP_CLAIM));
    value = $urandom;
    stale = ~value;
    jtag_write(REG_SCRATCH, value);
    jtag_fabric_start(1'b1, REG_SCRATCH, stale);
    #(real'(offsets_ps[i]) / 1000.0);
    fabric_reset(16);
    jtag_fabric_wait(status, rdata);
    check(status == JTAG_ABORTED, $sformatf(
          "write cut by reset at %0d ps: status %s", offsets_ps[i], status.name()));
    repeat (2) begin
      apb_transfer(1'b0, REG_SCRATCH, '0, 4'h0, rdata, error);
      check(!error && rdata !== stale, $sformatf(
            "aborted SCRATCH write took effect (%08h, PSLVERR %b)", rdata, error));
      apb_read(REG_LOCK);
      repeat (500) @(posedge clk);
    end
  end

  // Claim launched while the fabric is in reset
  rst_n = 1'b0;
  model.reset();
  jtag_fabric_start(1'b1, REG_LOCK, lock_word(LOCK_OP_CLAIM));
  repeat (64) @(posedge clk);
  #(real'(clk_half_ps) / 1000.0);
  rst_n = 1'b1;
  jtag_fabric_wait(status, rdata);
  check(status == JTAG_ABORTED, $sformatf("claim launched in reset: status %s", status.name()));
  apb_read(REG_LOCK);
  repeat (500) @(posedge clk);
  apb_read(REG_LOCK);

  // The path works again
  jtag_write(REG_LOCK, lock_word(LOCK_OP_CLAIM));
  jtag_write(REG_SCRATCH, 32'h600D_0001);
  jtag_read(REG_SCRATCH);
  apb_read(REG_SCRATCH);
  jtag_write(REG_LOCK, lock_word(LOCK_OP_RELEASE));
endtask

// ============================================================================
// TAP reset during a JTAG write
// ============================================================================

logic [31:0] scratch_history[$];
bit monitor_on;
bit monitor_done;

// APB reads SCRATCH back to back and keeps each new value
task automatic scratch_monitor();
  logic [31:0] value;
  logic        error;
  monitor_done = 1'b0;
  while (monitor_on) begin
    apb_transfer(1'b0, REG_SCRATCH, '0, 4'h0, value, error);
    check(!error, "SCRATCH read refused");
    if (scratch_history.size() == 0 || scratch_history[$] !== value)
      scratch_history.push_back(value);
  end
  monitor_done = 1'b1;
endtask

// A write retried while the TAP answers BUSY
task automatic jtag_retry_write(input logic [11:0] addr, input logic [31:0] wdata,
                                input int unsigned polls, output jtag_status_e status,
                                output int unsigned busy_seen);
  logic [31:0] unused_rdata;
  int unsigned saved_polls;
  saved_polls      = u_harness.u_jtag.max_polls;
  u_harness.u_jtag.max_polls = polls;
  busy_seen        = 0;
  for (int attempt = 0; attempt < 16; attempt++) begin
    jtag_fabric_start(1'b1, addr, wdata);
    jtag_fabric_wait(status, unused_rdata);
    if (status != JTAG_BUSY) break;
    busy_seen++;
  end
  u_harness.u_jtag.max_polls = saved_polls;
endtask

// SCRATCH must go from old to new, through the cut value at most once
task automatic check_history(input string where, input logic [31:0] old_value,
                             input logic [31:0] cut_value, input logic [31:0] new_value,
                             input bit cut_allowed);
  int unsigned position;
  logic [31:0] allowed[$];
  allowed.push_back(old_value);
  if (cut_allowed) allowed.push_back(cut_value);
  allowed.push_back(new_value);
  position = 0;
  foreach (scratch_history[i]) begin
    while (position < allowed.size() && allowed[position] !== scratch_history[i]) position++;
    if (position == allowed.size()) begin
      fail($sformatf(
           "%s: SCRATCH showed %08h out of order (old %08h, cut %08h, new %08h)",
           where,
           scratch_history[i],
           old_value,
           cut_value,
           new_value
           ));
      break;
    end
  end
  check(scratch_history.size() != 0 && scratch_history[$] === new_value, $sformatf(
        "%s: SCRATCH ends at %08h, expected %08h",
        where,
        (scratch_history.size() != 0) ? scratch_history[$] : 32'hx,
        new_value
        ));
endtask

task automatic tap_reset_case(input string where, input longint delay_ps, input int cut_at,
                              input int unsigned polls, input int expect_busy,
                              inout logic [31:0] value);
  logic [31:0] cut_value;
  logic [31:0] new_value;
  jtag_status_e status;
  int unsigned busy_seen;

  cut_value = $urandom;
  new_value = $urandom;
  scratch_history.delete();
  monitor_on = 1'b1;
  fork
    scratch_monitor();
  join_none

  if (cut_at >= 0) begin
    jtag_fabric_start(1'b1, REG_SCRATCH, cut_value, cut_at);
    #(real'(delay_ps) / 1000.0);
    jtag_trst_release();
  end else begin
    jtag_fabric_start(1'b1, REG_SCRATCH, cut_value);
    #(real'(delay_ps) / 1000.0);
    jtag_reset_by_trst(5_000);
  end
  jtag_retry_write(REG_SCRATCH, new_value, polls, status, busy_seen);
  check(status == JTAG_OK, $sformatf(
        "%s: new write ends %s after %0d BUSY", where, status.name(), busy_seen));
  if (expect_busy > 0) check(busy_seen > 0, $sformatf("%s: new write never saw BUSY", where));
  if (expect_busy == 0)
    check(busy_seen == 0, $sformatf("%s: new write saw BUSY %0d times", where, busy_seen));
  void'(model.access(HOST_JTAG, 1'b1, REG_SCRATCH, new_value));

  repeat (100) @(posedge clk);
  monitor_on = 1'b0;
  wait (monitor_done);
  check_history(where, value, cut_value, new_value, cut_at < 0);
  jtag_read(REG_SCRATCH);
  value = new_value;
endtask

task automatic test_tap_reset();
  longint        delays_ps[6] = '{1_000, 4_000, 10_000, 25_000, 60_000, 150_000};
  logic   [31:0] value;

  jtag_write(REG_LOCK, lock_word(LOCK_OP_CLAIM));
  value = $urandom;
  jtag_write(REG_SCRATCH, value);

  // trst_ni after the launch, at several distances
  foreach (delays_ps[i])
    tap_reset_case($sformatf("trst %0d ps after launch", delays_ps[i]), delays_ps[i], -1, 4, -1,
                   value);

  // trst_ni in Shift-DR, so nothing was launched
  tap_reset_case("trst in Shift-DR", 15_000, 20, 4, 0, value);
  tap_reset_case("trst on the start bit", 15_000, JtagFabricWidth - 1, 4, 0, value);

  // A slow fabric clock keeps the old handshake open across the new access
  clk_half_ps = 500_000;
  tap_reset_case("trst with a 1 MHz fabric clock", 1_000, -1, 24, 1, value);
  clk_half_ps = ClkHalfPs;
  repeat (4) @(posedge clk);

  jtag_read(REG_SCRATCH);
  apb_read(REG_SCRATCH);
  jtag_write(REG_LOCK, lock_word(LOCK_OP_RELEASE));
  apb_read(REG_LOCK);
endtask

// ============================================================================
// First access after each reset
// ============================================================================

task automatic test_first_cycle();
  jtag_status_e           status;
  logic            [31:0] rdata;
  logic            [31:0] lock_value;
  logic                   error;
  logic            [31:0] idcode;
  longint unsigned        updates;
  longint unsigned        shifts;

  // APB transfer started in reset waits for its end
  rst_n = 1'b0;
  model.reset();
  fork
    apb_read(REG_ID);
    begin
      repeat (40) begin
        @(posedge clk);
        check(pready !== 1'b1, "PREADY high while rst_ni is low");
      end
      #(real'(clk_half_ps) / 1000.0);
      rst_n = 1'b1;
    end
  join
  apb_write(REG_LOCK, lock_word(LOCK_OP_CLAIM));
  apb_write(REG_SCRATCH, 32'h1357_9BDF);

  // APB setup on the first edge after rst_ni rises
  rst_n = 1'b0;
  model.reset();
  repeat (8) @(posedge clk);
  #0.3;
  rst_n = 1'b1;
  apb_write(REG_LOCK, lock_word(LOCK_OP_CLAIM));
  apb_read(REG_LOCK);
  apb_write(REG_LOCK, lock_word(LOCK_OP_RELEASE));

  rst_n = 1'b0;
  model.reset();
  repeat (8) @(posedge clk);
  #0.3;
  rst_n = 1'b1;
  apb_read(REG_ID);
  apb_read(REG_BUILD);

  // JTAG straight after trst_ni
  jtag_reset_by_trst();
  jtag_read_idcode(idcode);
  check(idcode === JtagIdcode, $sformatf("IDCODE right after trst_ni %08h", idcode));
  jtag_reset_by_trst();
  jtag_read(REG_ID);
  jtag_reset_by_trst();
  jtag_write(REG_LOCK, lock_word(LOCK_OP_CLAIM));
  jtag_write(REG_LOCK, lock_word(LOCK_OP_RELEASE));

  // JTAG launch as rst_ni rises, and one TCK period after it rose
  for (int variant = 0; variant < 2; variant++) begin
    rst_n = 1'b0;
    model.reset();
    updates = u_harness.u_jtag.update_count;
    shifts  = u_harness.u_jtag.shift_count;
    fork
      jtag_fabric_start(1'b1, REG_LOCK, lock_word(LOCK_OP_CLAIM));
      begin
        if (variant == 0) wait (u_harness.u_jtag.update_count != updates);
        else wait (u_harness.u_jtag.shift_count != shifts);
        rst_n = 1'b1;
      end
    join
    jtag_fabric_wait(status, rdata);
    apb_transfer(1'b0, REG_LOCK, '0, 4'h0, lock_value, error);
    check(
        !error && ((status == JTAG_OK && lock_value[1:0] == HOST_JTAG) ||
                     (status == JTAG_ABORTED && lock_value[1:0] == HOST_NONE)),
        $sformatf(
        "claim at reset release (%0d): status %s, LOCK %08h", variant, status.name(), lock_value));
    if (status == JTAG_OK) begin
      void'(model.access(HOST_JTAG, 1'b1, REG_LOCK, lock_word(LOCK_OP_CLAIM)));
      jtag_write(REG_LOCK, lock_word(LOCK_OP_RELEASE));
    end
    apb_read(REG_LOCK);
  end
endtask

// ============================================================================
// Register smoke test, also run from a random initial state
// ============================================================================

task automatic test_smoke();
  // Outputs idle in reset
  rst_n = 1'b0;
  model.reset();
  repeat (4) @(posedge clk);
  check(scan_req == '0 && sram_req == '0 && repair_req == '0, "cluster outputs active in reset");
  check(!axi_req.aw_valid && !axi_req.w_valid && !axi_req.ar_valid, "AXI request in reset");
  check(fuse_req.strobe !== 1'b1, "fuse request in reset");
  check(pready !== 1'b1, "PREADY high in reset");
  #(real'(clk_half_ps) / 1000.0);
  rst_n = 1'b1;
  repeat (8) @(posedge clk);
  check(!$isunknown({pready, pslverr, irq, tdo_oe}), "control output unknown after reset");
  check(!$isunknown({axi_req.aw_valid, axi_req.w_valid, axi_req.ar_valid, fuse_req.strobe}),
        "request valid unknown after reset");

  apb_read(REG_ID);
  apb_read(REG_BUILD);
  apb_read(REG_LOCK);
  jtag_read(REG_ID);
  jtag_read(REG_BUILD);
  jtag_read(REG_LOCK);
  apb_write(REG_LOCK, lock_word(LOCK_OP_CLAIM));
  apb_write(REG_SCRATCH, 32'hA5A5_5A5A);
  apb_read(REG_SCRATCH);
  jtag_read(REG_SCRATCH);
  apb_write(REG_IRQ_ENABLE, 32'h0);
  check_irq("enable cleared");
  apb_write(REG_LOCK, lock_word(LOCK_OP_RELEASE));
  jtag_write(REG_LOCK, lock_word(LOCK_OP_CLAIM));
  jtag_write(REG_SCRATCH, 32'h5A5A_A5A5);
  jtag_read(REG_SCRATCH);
  apb_read(REG_SCRATCH);
  jtag_write(REG_LOCK, lock_word(LOCK_OP_RELEASE));
  apb_read(REG_LOCK);
endtask
