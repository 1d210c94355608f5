// ============================================================================
// tb_top_access.svh  Register, lock and interrupt tests
// ============================================================================

// ============================================================================
// TAP
// ============================================================================

task automatic test_idcode();
  logic   [           31:0] idcode;
  logic   [JtagIrWidth-1:0] captured;
  longint                   periods_ps[3] = '{20_000, 33_334, 27_000};

  // Straight after trst_ni, with no instruction scanned
  jtag_read_idcode(idcode);
  check(idcode === JtagIdcode, $sformatf("IDCODE after trst_ni %08h", idcode));

  // Test-Logic-Reset by TMS loads IDCODE again
  jtag_ir_scan(JtagIrBypass, captured);
  check(captured === JtagIrCapture, $sformatf("Capture-IR %4b", captured));
  jtag_reset_by_tms();
  jtag_read_idcode(idcode);
  check(idcode === JtagIdcode, $sformatf("IDCODE after TMS reset %08h", idcode));

  foreach (periods_ps[i]) begin
    jtag_set_tck(periods_ps[i], 333);
    jtag_reset_by_trst();
    repeat (2) begin
      jtag_read_idcode(idcode);
      check(idcode === JtagIdcode, $sformatf(
            "IDCODE %08h at TCK period %0d ps", idcode, periods_ps[i]));
    end
  end
endtask

task automatic test_ir_walk();
  int                        length;
  logic [JtagMaxDrWidth-1:0] captured;
  logic [   JtagIrWidth-1:0] code;

  for (int value = 0; value < 2 ** JtagIrWidth; value++) begin
    code            = JtagIrWidth'(value);
    u_harness.u_jtag.ir_known = 1'b0;
    jtag_measure_dr(code, length, captured);
    check(length == int'(jtag_dr_width(code)), $sformatf(
          "IR %4b selects a DR of %0d bits, expected %0d", code, length, jtag_dr_width(code)));
    case (code)
      JtagIrIdcode:
      check(captured[31:0] === JtagIdcode, $sformatf("IDCODE captured %08h", captured[31:0]));
      JtagIrFabric:
      check(captured[43:35] === '0, $sformatf("FABRIC captured %011h", captured[43:0]));
      default: check(captured[0] === 1'b0, $sformatf("BYPASS of IR %4b captured 1", code));
    endcase
  end
endtask

// ============================================================================
// Registers and lock
// ============================================================================

task automatic test_regs();
  logic [11:0] readable[6] = '{
      REG_ID,
      REG_BUILD,
      REG_LOCK,
      REG_SCRATCH,
      REG_IRQ_STATUS,
      REG_IRQ_ENABLE
  };

  // Reads while the lock is free
  foreach (readable[i]) begin
    apb_read(readable[i]);
    jtag_read(readable[i]);
  end

  // APB owns the lock
  apb_write(REG_LOCK, lock_word(LOCK_OP_CLAIM));
  repeat (4) begin
    apb_write(REG_SCRATCH, $urandom);
    apb_read(REG_SCRATCH);
    jtag_read(REG_SCRATCH);
  end
  apb_write(REG_IRQ_ENABLE, 32'h0000_00A5);
  apb_read(REG_IRQ_ENABLE);
  jtag_read(REG_IRQ_ENABLE);
  apb_write(REG_IRQ_ENABLE, 32'h0000_0000);
  apb_read(REG_LOCK);
  jtag_read(REG_LOCK);
  apb_write(REG_LOCK, lock_word(LOCK_OP_RELEASE));

  // JTAG owns the lock
  jtag_write(REG_LOCK, lock_word(LOCK_OP_CLAIM));
  repeat (4) begin
    jtag_write(REG_SCRATCH, $urandom);
    jtag_read(REG_SCRATCH);
    apb_read(REG_SCRATCH);
  end
  jtag_write(REG_SCRATCH, 32'hFFFF_FFFF);
  apb_read(REG_SCRATCH);
  jtag_write(REG_SCRATCH, 32'h0000_0000);
  jtag_read(REG_SCRATCH);
  apb_read(REG_LOCK);
  jtag_write(REG_LOCK, lock_word(LOCK_OP_RELEASE));

  foreach (readable[i]) begin
    apb_read(readable[i]);
    jtag_read(readable[i]);
  end
endtask

task automatic test_lock();
  // APB owns: JTAG is refused everything but reads
  apb_write(REG_LOCK, lock_word(LOCK_OP_CLAIM));
  apb_write(REG_SCRATCH, 32'h1234_5678);
  apb_write(REG_LOCK, lock_word(LOCK_OP_CLAIM));
  jtag_write(REG_LOCK, lock_word(LOCK_OP_CLAIM));
  jtag_write(REG_LOCK, lock_word(LOCK_OP_RELEASE));
  jtag_write(REG_LOCK, lock_word(LOCK_OP_BREAK, LockBreakKey));
  jtag_write(REG_SCRATCH, 32'hDEAD_0001);
  jtag_write(REG_IRQ_ENABLE, 32'h0000_00FF);
  jtag_read(REG_SCRATCH);
  jtag_read(REG_LOCK);
  apb_read(REG_SCRATCH);

  // Partial strobes and lock op zero
  apb_write(REG_SCRATCH, 32'hDEAD_0002, 4'h7);
  apb_write(REG_SCRATCH, 32'hDEAD_0003, 4'h1);
  apb_write(REG_SCRATCH, 32'hDEAD_0004, 4'h0);
  apb_write(REG_LOCK, lock_word(LOCK_OP_RELEASE), 4'hE);
  apb_write(REG_LOCK, lock_word(LOCK_OP_NONE));
  apb_read(REG_SCRATCH);
  apb_read(REG_LOCK);

  // Unmapped addresses
  apb_read(12'h500);
  apb_read(12'h018);
  apb_read(12'h0FC);
  apb_write(12'h500, 32'h0000_0001);
  apb_write(12'h018, 32'h0000_0001);
  jtag_read(12'h500);
  jtag_read(12'h018);
  apb_write(REG_LOCK, lock_word(LOCK_OP_RELEASE));
  apb_read(REG_LOCK);

  // JTAG owns: APB is refused, a wrong key breaks nothing
  jtag_write(REG_LOCK, lock_word(LOCK_OP_CLAIM));
  jtag_write(REG_LOCK, lock_word(LOCK_OP_CLAIM));
  jtag_write(REG_SCRATCH, 32'hCAFE_0001);
  jtag_write(12'h500, 32'h0000_0001);
  jtag_write(12'h018, 32'h0000_0001);
  jtag_read(12'h500);
  apb_write(REG_SCRATCH, 32'hDEAD_0005);
  apb_write(REG_LOCK, lock_word(LOCK_OP_CLAIM));
  apb_write(REG_LOCK, lock_word(LOCK_OP_RELEASE));
  apb_write(REG_LOCK, lock_word(LOCK_OP_BREAK, LockBreakKey ^ 16'h0001));
  apb_write(REG_LOCK, lock_word(LOCK_OP_BREAK, 16'h0000));
  jtag_write(REG_LOCK, lock_word(LOCK_OP_BREAK, LockBreakKey));
  apb_read(REG_LOCK);
  jtag_read(REG_SCRATCH);

  // The key takes the lock from JTAG
  apb_write(REG_LOCK, lock_word(LOCK_OP_BREAK, LockBreakKey));
  apb_read(REG_LOCK);
  jtag_read(REG_LOCK);
  jtag_write(REG_SCRATCH, 32'hDEAD_0006);
  jtag_write(REG_LOCK, lock_word(LOCK_OP_RELEASE));
  apb_write(REG_SCRATCH, 32'h0BAD_F00D);
  jtag_read(REG_SCRATCH);
  apb_read(REG_IRQ_STATUS);
  apb_write(REG_LOCK, lock_word(LOCK_OP_RELEASE));
  apb_write(REG_LOCK, lock_word(LOCK_OP_RELEASE));
  apb_read(REG_LOCK);
  jtag_read(REG_LOCK);
endtask

// ============================================================================
// Same-cycle accesses
// ============================================================================

// JTAG access, and an APB access whose setup phase starts on the
// (delay+1)-th fabric clock edge after the JTAG shift ends
task automatic race(
    input logic jtag_is_write, input logic [11:0] jtag_addr, input logic [31:0] jtag_wdata,
    input logic apb_is_write, input logic [11:0] apb_addr, input logic [31:0] apb_wdata,
    input int unsigned delay, output jtag_status_e jtag_status, output logic [31:0] jtag_rdata,
    output logic apb_error, output logic [31:0] apb_rdata);
  longint unsigned shifts;
  shifts = u_harness.u_jtag.shift_count;
  fork
    begin
      jtag_fabric_start(jtag_is_write, jtag_addr, jtag_wdata);
      jtag_fabric_wait(jtag_status, jtag_rdata);
    end
    begin
      wait (u_harness.u_jtag.shift_count != shifts);
      apb_transfer(apb_is_write, apb_addr, apb_wdata, apb_is_write ? 4'hF : 4'h0, apb_rdata,
                     apb_error, delay);
    end
  join
endtask

// Fabric clock edges from the end of the JTAG shift until irq_o is high
task automatic edges_to_irq(input longint unsigned shifts, output int edges);
  wait (u_harness.u_jtag.shift_count != shifts);
  edges = 0;
  do begin
    @(posedge clk);
    edges++;
  end while (irq !== 1'b1 && edges < 400);
endtask

task automatic race_case(input string name, input logic jtag_is_write, input logic [11:0] jtag_addr,
                         input logic [31:0] jtag_wdata, input logic apb_is_write,
                         input logic [11:0] apb_addr, input logic [31:0] apb_wdata,
                         input int unsigned delay, input bit apb_first);
  jtag_status_e        jtag_status;
  logic         [31:0] jtag_rdata;
  logic                apb_error;
  logic         [31:0] apb_rdata;
  hub_result_t         jtag_expected;
  hub_result_t         apb_expected;
  string               mismatch;

  race(jtag_is_write, jtag_addr, jtag_wdata, apb_is_write, apb_addr, apb_wdata, delay, jtag_status,
       jtag_rdata, apb_error, apb_rdata);
  if (apb_first) begin
    apb_expected  = model.access(HOST_APB, apb_is_write, apb_addr, apb_wdata);
    jtag_expected = model.access(HOST_JTAG, jtag_is_write, jtag_addr, jtag_wdata);
  end else begin
    jtag_expected = model.access(HOST_JTAG, jtag_is_write, jtag_addr, jtag_wdata);
    apb_expected  = model.access(HOST_APB, apb_is_write, apb_addr, apb_wdata);
  end
  mismatch = model.check_apb(apb_expected, apb_rdata, apb_error);
  check(mismatch == "", $sformatf("%s, APB: %s", name, mismatch));
  mismatch = model.check_jtag(jtag_expected, jtag_rdata, jtag_status);
  check(mismatch == "", $sformatf("%s, JTAG: %s", name, mismatch));
  apb_read(REG_LOCK);
  apb_read(REG_SCRATCH);
endtask

task automatic test_race();
  localparam int unsigned CalibrationDelay = 4;
  jtag_status_e           status;
  logic            [31:0] rdata;
  logic                   error;
  longint unsigned        shifts;
  int                     jtag_edges;
  int                     apb_edges;
  int                     same;

  // TCK at 8 fabric clocks, 500 ps after a rising fabric edge, so every
  // JTAG launch meets the fabric clock at the same phase
  jtag_set_tck(16 * ClkHalfPs, ClkHalfPs + 500);

  // Lock-broken status set, enable low, JTAG owns
  jtag_write(REG_LOCK, lock_word(LOCK_OP_CLAIM));
  apb_write(REG_LOCK, lock_word(LOCK_OP_BREAK, LockBreakKey));
  apb_write(REG_IRQ_ENABLE, 32'h0);
  apb_write(REG_LOCK, lock_word(LOCK_OP_RELEASE));
  jtag_write(REG_LOCK, lock_word(LOCK_OP_CLAIM));
  check_irq("calibration start");

  // Cycle of a JTAG write, seen on irq_o
  shifts = u_harness.u_jtag.shift_count;
  fork
    begin
      jtag_fabric_start(1'b1, REG_IRQ_ENABLE, 32'h4);
      jtag_fabric_wait(status, rdata);
    end
    edges_to_irq(shifts, jtag_edges);
  join
  void'(model.access(HOST_JTAG, 1'b1, REG_IRQ_ENABLE, 32'h4));
  check(status == JTAG_OK && irq === 1'b1, $sformatf(
        "JTAG calibration: status %s, irq_o %b", status.name(), irq));
  jtag_write(REG_IRQ_ENABLE, 32'h0);
  jtag_write(REG_LOCK, lock_word(LOCK_OP_RELEASE));
  apb_write(REG_LOCK, lock_word(LOCK_OP_CLAIM));
  check_irq("calibration middle");

  // Cycle of an APB write started CalibrationDelay edges later
  shifts = u_harness.u_jtag.shift_count;
  fork
    begin
      jtag_fabric_start(1'b0, REG_ID, 32'h0);
      jtag_fabric_wait(status, rdata);
    end
    begin
      wait (u_harness.u_jtag.shift_count != shifts);
      apb_transfer(1'b1, REG_IRQ_ENABLE, 32'h4, 4'hF, rdata, error, CalibrationDelay);
    end
    edges_to_irq(shifts, apb_edges);
  join
  void'(model.access(HOST_APB, 1'b1, REG_IRQ_ENABLE, 32'h4));
  check(error === 1'b0 && irq === 1'b1, $sformatf(
        "APB calibration: PSLVERR %b, irq_o %b", error, irq));
  apb_write(REG_IRQ_ENABLE, 32'h0);
  apb_write(REG_LOCK, lock_word(LOCK_OP_RELEASE));

  same = jtag_edges - (apb_edges - int'(CalibrationDelay));
  $display("%s: JTAG write seen after %0d edges, APB after %0d with delay %0d, same cycle at %0d",
           test_name, jtag_edges, apb_edges, CalibrationDelay, same);
  if (same < 1 || jtag_edges >= 400 || apb_edges >= 400) begin
    fail($sformatf("no same-cycle delay found (%0d)", same));
    return;
  end

  // Two claims, APB one cycle early, in the same cycle, one cycle late
  race_case("claims, APB early", 1'b1, REG_LOCK, lock_word(LOCK_OP_CLAIM), 1'b1, REG_LOCK,
            lock_word(LOCK_OP_CLAIM), same - 1, 1'b1);
  apb_write(REG_LOCK, lock_word(LOCK_OP_RELEASE));
  race_case("claims, same cycle", 1'b1, REG_LOCK, lock_word(LOCK_OP_CLAIM), 1'b1, REG_LOCK,
            lock_word(LOCK_OP_CLAIM), same, 1'b1);
  apb_write(REG_LOCK, lock_word(LOCK_OP_RELEASE));
  race_case("claims, APB late", 1'b1, REG_LOCK, lock_word(LOCK_OP_CLAIM), 1'b1, REG_LOCK, lock_word(
            LOCK_OP_CLAIM), same + 1, 1'b0);
  jtag_write(REG_LOCK, lock_word(LOCK_OP_RELEASE));

  // Break against a JTAG write
  jtag_write(REG_LOCK, lock_word(LOCK_OP_CLAIM));
  jtag_write(REG_SCRATCH, 32'h5555_0000);
  race_case("break and JTAG write", 1'b1, REG_SCRATCH, 32'h5555_1111, 1'b1, REG_LOCK, lock_word(
            LOCK_OP_BREAK, LockBreakKey), same, 1'b1);
  apb_write(REG_LOCK, lock_word(LOCK_OP_RELEASE));

  // Claim against a JTAG release
  jtag_write(REG_LOCK, lock_word(LOCK_OP_CLAIM));
  race_case("APB claim and JTAG release", 1'b1, REG_LOCK, lock_word(LOCK_OP_RELEASE), 1'b1,
            REG_LOCK, lock_word(LOCK_OP_CLAIM), same, 1'b1);

  // Release against a JTAG claim
  apb_write(REG_LOCK, lock_word(LOCK_OP_CLAIM));
  race_case("APB release and JTAG claim", 1'b1, REG_LOCK, lock_word(LOCK_OP_CLAIM), 1'b1, REG_LOCK,
            lock_word(LOCK_OP_RELEASE), same, 1'b1);

  // Two writes of one register
  race_case("two SCRATCH writes", 1'b1, REG_SCRATCH, 32'hAAAA_0001, 1'b1, REG_SCRATCH,
            32'hBBBB_0002, same, 1'b1);
  jtag_write(REG_LOCK, lock_word(LOCK_OP_RELEASE));
endtask

// ============================================================================
// Staging and interrupts
// ============================================================================

task automatic test_staging();
  inj_commit_t commit;

  jtag_write(REG_LOCK, lock_word(LOCK_OP_CLAIM));
  for (int word = 0; word < 4; word++) jtag_write(REG_INJ_DATA + 12'(4 * word), $urandom);
  for (int word = 0; word < 4; word++) jtag_read(REG_INJ_DATA + 12'(4 * word));
  apb_read(REG_INJ_DATA);
  apb_read(REG_INJ_STATUS);

  // Break with half a packet staged
  apb_write(REG_LOCK, lock_word(LOCK_OP_BREAK, LockBreakKey));
  for (int word = 0; word < 4; word++) jtag_read(REG_INJ_DATA + 12'(4 * word));
  commit = '{vnet: VNET_SCAN, length: 4'd3, default: '0};
  jtag_write(REG_INJ_COMMIT, commit);
  jtag_read(REG_INJ_STATUS);
  jtag_write(REG_INJ_DATA, 32'h1111_2222);

  // The new owner's staging is its own
  apb_write(REG_INJ_DATA, 32'hA0A0_0000);
  apb_write(REG_INJ_DATA + 12'h4, 32'hA0A0_0001);
  apb_read(REG_INJ_DATA);
  apb_read(REG_INJ_DATA + 12'h4);
  jtag_read(REG_INJ_DATA);
  jtag_read(REG_INJ_STATUS);
  apb_read(REG_INJ_STATUS);
  apb_read(REG_IRQ_STATUS);
  apb_write(REG_LOCK, lock_word(LOCK_OP_RELEASE));
  apb_read(REG_INJ_DATA);
endtask

task automatic test_irq();
  apb_write(REG_LOCK, lock_word(LOCK_OP_CLAIM));
  apb_write(REG_IRQ_ENABLE, 32'h0);
  apb_read(REG_IRQ_STATUS);
  check_irq("enable clear");
  apb_write(REG_IRQ_ENABLE, 32'h4);
  apb_read(REG_IRQ_ENABLE);
  check_irq("enable set, no status");
  apb_write(REG_LOCK, lock_word(LOCK_OP_RELEASE));

  // Lock broken raises irq_o
  jtag_write(REG_LOCK, lock_word(LOCK_OP_CLAIM));
  check_irq("JTAG claim");
  apb_write(REG_LOCK, lock_word(LOCK_OP_BREAK, LockBreakKey));
  check_irq("lock broken");
  apb_read(REG_IRQ_STATUS);
  jtag_read(REG_IRQ_STATUS);

  // Enable masks it
  apb_write(REG_IRQ_ENABLE, 32'h0);
  check_irq("enable cleared with status set");
  apb_write(REG_IRQ_ENABLE, 32'h4);
  check_irq("enable set again");

  // Only the owner clears, and only by writing ones
  jtag_write(REG_IRQ_STATUS, 32'h4);
  check_irq("JTAG clear refused");
  apb_write(REG_IRQ_STATUS, 32'h0);
  check_irq("zero written");
  apb_write(REG_IRQ_STATUS, 32'h4, 4'h1);
  check_irq("partial strobes");
  apb_read(REG_IRQ_STATUS);
  apb_write(REG_IRQ_STATUS, 32'h4);
  check_irq("status cleared");
  apb_read(REG_IRQ_STATUS);

  // A second break after the clear
  apb_write(REG_LOCK, lock_word(LOCK_OP_RELEASE));
  jtag_write(REG_LOCK, lock_word(LOCK_OP_CLAIM));
  apb_write(REG_LOCK, lock_word(LOCK_OP_BREAK, LockBreakKey));
  check_irq("second break");
  apb_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  check_irq("all ones written");
  apb_read(REG_IRQ_STATUS);
  apb_write(REG_LOCK, lock_word(LOCK_OP_RELEASE));
endtask

// ============================================================================
// Random sequential traffic
// ============================================================================

task automatic test_random();
  logic [11:0] addresses[10] = '{
      REG_ID,
      REG_BUILD,
      REG_LOCK,
      REG_SCRATCH,
      REG_IRQ_STATUS,
      REG_IRQ_ENABLE,
      12'h018,
      12'h0FC,
      12'h500,
      12'h01C
  };
  logic [11:0] addr;
  logic [31:0] wdata;
  logic [3:0] strb;
  logic [31:0] unused_rdata;
  host_e host;
  int unsigned operations;
  lock_op_e op;

  if (!$value$plusargs("OPERATIONS=%d", operations)) operations = 160;
  for (int step = 0; step < operations; step++) begin
    host  = ($urandom_range(1) == 0) ? HOST_APB : HOST_JTAG;
    addr  = addresses[$urandom_range(9)];
    wdata = $urandom;
    strb  = ($urandom_range(7) == 0) ? 4'($urandom) : 4'hF;

    // Lock writes mostly carry an operation, the break key half the time
    if (addr == REG_LOCK) begin
      op    = lock_op_e'($urandom_range(3));
      wdata = lock_word(op, ($urandom_range(1) == 0) ? LockBreakKey : 16'($urandom));
      if (op == LOCK_OP_BREAK && host == HOST_APB && wdata[31:16] == LockBreakKey &&
          model.owner != HOST_JTAG)
        wdata[1:0] = LOCK_OP_CLAIM;
    end

    case ($urandom_range(
        2
    ))
      0: begin
        if (host == HOST_APB) apb_access(1'b0, addr, '0, unused_rdata);
        else jtag_access(1'b0, addr, '0, unused_rdata);
      end
      default: begin
        if (host == HOST_APB) apb_access(1'b1, addr, wdata, unused_rdata, strb);
        else jtag_access(1'b1, addr, wdata, unused_rdata);
      end
    endcase
    if (addr == REG_IRQ_ENABLE || addr == REG_IRQ_STATUS || addr == REG_LOCK)
      check_irq($sformatf("step %0d", step));
  end
endtask
