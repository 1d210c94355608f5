// ============================================================================
// tb_bira_tests.svh  Test bodies of the redundancy analyser testbench
// ============================================================================

// ==========================================================================
// Helpers
// ==========================================================================

function automatic void add_cells(ref fail_word_t words[$], input int unsigned keys[$]);
  foreach (keys[i]) words.push_back(cell_word(bira_key_row(keys[i]), bira_key_phys(keys[i])));
endfunction

// Physical column of bit b in word column c
function automatic int unsigned phys_of(int unsigned bit_index, int unsigned col);
  return bit_index * SramMaxCols + col;
endfunction

task automatic map_run(string label, int unsigned index, logic [3:0] taken, map_t map,
                       int unsigned elements, bira_verdict_e want);
  fail_word_t  words[$];
  int unsigned gaps[$];
  phase = label;
  emit_map(map, elements, words, gaps);
  set_used(index, taken);
  drive_run(index, words, gaps);
  wait_result();
  if (current.verdict != want) begin
    fail($sformatf("verdict %s, want %s: %s", current.verdict.name(), want.name(),
                   current.reason));
  end
endtask

// ==========================================================================
// Directed cases
// ==========================================================================

task automatic test_directed();
  fail_word_t words[$];
  map_t       map;

  // No fail, all spares free and all taken
  words.delete();
  checked_run("no fail", 3, 4'b0000, words, BIRA_NO_FAIL_OK);
  checked_run("no fail, no spare", 4, 4'b1111, words, BIRA_NO_FAIL_OK);

  // One cell, with each mix of spares taken
  for (int taken = 0; taken < 16; taken++) begin
    words.delete();
    words.push_back(cell_word(17, phys_of(9, 2)));
    checked_run($sformatf("one cell, taken %04b", taken), 5, 4'(taken), words,
                (taken == 15) ? BIRA_AGREED : BIRA_REPAIRED);
  end

  // Must-repair row: three failing bits in one word, then the same row in
  // two other words, and cells on two columns
  words.delete();
  words.push_back(word_of(20, 1, 32'h0000_0124));
  words.push_back(cell_word(40, phys_of(5, 0)));
  words.push_back(cell_word(41, phys_of(5, 0)));
  words.push_back(word_of(20, 3, 32'h8000_0001));
  words.push_back(cell_word(90, phys_of(30, 7)));
  checked_run("must row in one word", 6, 4'b0000, words, BIRA_REPAIRED);

  words.delete();
  words.push_back(cell_word(33, phys_of(0, 0)));
  words.push_back(cell_word(33, phys_of(4, 1)));
  words.push_back(cell_word(2, phys_of(11, 6)));
  words.push_back(cell_word(33, phys_of(8, 2)));
  checked_run("must row over three words", 6, 4'b0000, words, BIRA_REPAIRED);

  // Must-repair column: one physical column in three rows
  words.delete();
  words.push_back(cell_word(1, phys_of(12, 5)));
  words.push_back(cell_word(500, phys_of(12, 5)));
  words.push_back(cell_word(64, phys_of(3, 3)));
  words.push_back(cell_word(1023, phys_of(12, 5)));
  checked_run("must column", 7, 4'b0000, words, BIRA_REPAIRED);

  // A forced line that finds no spare of its kind
  words.delete();
  words.push_back(word_of(8, 0, 32'h0000_0007));
  checked_run("must row without a row", 8, 4'b0011, words, BIRA_AGREED);
  words.delete();
  words.push_back(cell_word(1, phys_of(2, 2)));
  words.push_back(cell_word(2, phys_of(2, 2)));
  words.push_back(cell_word(3, phys_of(2, 2)));
  checked_run("must column without a column", 8, 4'b1100, words, BIRA_AGREED);

  // One free column: a row with two failing columns needs a row
  words.delete();
  words.push_back(word_of(70, 4, 32'h0001_0001));
  words.push_back(cell_word(300, phys_of(7, 7)));
  checked_run("row forced by one free column", 9, 4'b0100, words, BIRA_REPAIRED);

  // Eight listed fails that fill the list exactly, then the ninth
  words.delete();
  words.push_back(word_of(100, 0, 32'h0000_0003));
  words.push_back(word_of(200, 1, 32'h0000_0030));
  words.push_back(cell_word(5, phys_of(20, 6)));
  words.push_back(cell_word(6, phys_of(20, 6)));
  words.push_back(cell_word(7, phys_of(21, 6)));
  words.push_back(cell_word(8, phys_of(21, 6)));
  checked_run("list exactly full", 10, 4'b0000, words, BIRA_REPAIRED);
  words.push_back(cell_word(9, phys_of(22, 6)));
  checked_run("ninth fail finds the list full", 10, 4'b0000, words, BIRA_AGREED);

  // Full list, then a third fail in a listed row frees two entries
  words.delete();
  words.push_back(word_of(100, 0, 32'h0000_0003));
  words.push_back(word_of(200, 1, 32'h0000_0030));
  words.push_back(cell_word(5, phys_of(20, 6)));
  words.push_back(cell_word(6, phys_of(20, 6)));
  words.push_back(cell_word(7, phys_of(21, 6)));
  words.push_back(cell_word(8, phys_of(21, 6)));
  words.push_back(cell_word(100, phys_of(9, 3)));
  words.push_back(cell_word(100, phys_of(31, 3)));
  words.push_back(cell_word(9, phys_of(20, 6)));
  checked_run("list full, then must-repair", 10, 4'b0000, words, BIRA_REPAIRED);

  // Nine scattered cells
  words.delete();
  for (int i = 0; i < 9; i++) words.push_back(cell_word(10 * i + 1, phys_of(i, i % 8)));
  checked_run("nine scattered cells", 11, 4'b0000, words, BIRA_AGREED);

  // Repeated fails of listed and covered cells, as March elements give them
  words.delete();
  for (int pass = 0; pass < 5; pass++) begin
    words.push_back(word_of(100, 0, 32'h0000_0003));
    words.push_back(word_of(200, 1, 32'h0000_0030));
    words.push_back(cell_word(5, phys_of(20, 6)));
    words.push_back(cell_word(6, phys_of(20, 6)));
    words.push_back(cell_word(7, phys_of(21, 6)));
    words.push_back(cell_word(8, phys_of(21, 6)));
  end
  checked_run("eight cells repeated", 12, 4'b0000, words, BIRA_REPAIRED);

  words.delete();
  for (int pass = 0; pass < 4; pass++) begin
    words.push_back(word_of(44, 2, 32'hFFFF_FFFF));
    words.push_back(cell_word(10, phys_of(1, 1)));
    words.push_back(word_of(44, 2, 32'h0F0F_0F0F));
    words.push_back(cell_word(11, phys_of(1, 1)));
    words.push_back(cell_word(12, phys_of(1, 1)));
  end
  checked_run("fails covered by forced spares repeated", 12, 4'b0000, words, BIRA_REPAIRED);

  // Whole lines
  map.delete();
  for (int c = 0; c < 8; c++) for (int b = 0; b < 32; b++) map_cell(map, 300, phys_of(b, c));
  for (int r = 0; r < 256; r++) map_cell(map, r, phys_of(17, 5));
  map_run("full row and full column", 13, 4'b0000, map, 3, BIRA_REPAIRED);

  map.delete();
  for (int r = 0; r < 3; r++) begin
    for (int c = 0; c < 8; c++) for (int b = 0; b < 32; b++) map_cell(map, 50 + r, phys_of(b, c));
  end
  map_run("three full rows", 13, 4'b0000, map, 2, BIRA_AGREED);

  map.delete();
  for (int r = 0; r < 128; r++) begin
    map_cell(map, r, phys_of(0, 0));
    map_cell(map, r, phys_of(31, 7));
  end
  map_cell(map, 5, phys_of(9, 4));
  map_cell(map, 6, phys_of(9, 4));
  map_run("two full columns and a row pair", 14, 4'b0000, map, 4, BIRA_REPAIRED);

  // Two words failing on every bit and two columns
  words.delete();
  words.push_back(word_of(3, 0, 32'hFFFF_FFFF));
  words.push_back(cell_word(9, phys_of(4, 4)));
  words.push_back(word_of(600, 7, 32'hFFFF_FFFF));
  words.push_back(cell_word(10, phys_of(4, 4)));
  words.push_back(cell_word(11, phys_of(4, 4)));
  words.push_back(cell_word(12, phys_of(5, 4)));
  checked_run("two full words and columns", 15, 4'b0000, words, BIRA_REPAIRED);

  // Spares partly taken: the free indices must be used
  words.delete();
  words.push_back(cell_word(3, phys_of(1, 0)));
  words.push_back(cell_word(3, phys_of(2, 0)));
  words.push_back(cell_word(9, phys_of(6, 1)));
  words.push_back(cell_word(10, phys_of(6, 1)));
  checked_run("rows 0 and columns 0 taken", 16, 4'b0101, words, BIRA_REPAIRED);
  checked_run("rows 1 and columns 1 taken", 16, 4'b1010, words, BIRA_REPAIRED);
  checked_run("both rows taken", 16, 4'b0011, words, BIRA_AGREED);

  // A forced column lowers the columns left, which then forces a row
  words.delete();
  words.push_back(cell_word(1, phys_of(8, 2)));
  words.push_back(cell_word(2, phys_of(8, 2)));
  words.push_back(cell_word(3, phys_of(8, 2)));
  words.push_back(cell_word(40, phys_of(0, 0)));
  words.push_back(cell_word(40, phys_of(1, 0)));
  words.push_back(cell_word(41, phys_of(2, 0)));
  words.push_back(cell_word(41, phys_of(3, 0)));
  checked_run("forced column, then two rows", 17, 4'b0000, words, BIRA_REPAIRED);
  words.push_back(cell_word(42, phys_of(4, 0)));
  words.push_back(cell_word(42, phys_of(5, 0)));
  checked_run("forced column, then three rows", 17, 4'b0000, words, BIRA_AGREED);

  // Highest SRAM index
  words.delete();
  words.push_back(cell_word(1023, phys_of(31, 7)));
  checked_run("last SRAM, last cell", MaxSrams - 1, 4'b0000, words, BIRA_REPAIRED);
endtask

// ==========================================================================
// Search orders
// ==========================================================================

task automatic test_orders();
  string      orders[$];
  logic [3:0] takens[$];

  // With one spare of each kind free, a map without a forced line always
  // has both orders, so the two-step orders are not listed
  orders.delete();
  orders.push_back("RRCC");
  orders.push_back("RCRC");
  orders.push_back("RCCR");
  orders.push_back("CRRC");
  orders.push_back("CRCR");
  orders.push_back("CCRR");
  orders.push_back("RCC");
  orders.push_back("CRC");
  orders.push_back("CCR");
  orders.push_back("RRC");
  orders.push_back("RCR");
  orders.push_back("CRR");
  takens.delete();
  takens.push_back(4'b0000);
  takens.push_back(4'b0000);
  takens.push_back(4'b0000);
  takens.push_back(4'b0000);
  takens.push_back(4'b0000);
  takens.push_back(4'b0000);
  takens.push_back(4'b0001);
  takens.push_back(4'b0010);
  takens.push_back(4'b0001);
  takens.push_back(4'b0100);
  takens.push_back(4'b1000);
  takens.push_back(4'b0100);
  foreach (orders[i]) begin
    int unsigned cells[$];
    fail_word_t  words[$];
    map_for_order(orders[i], takens[i], cells);
    words.delete();
    add_cells(words, cells);
    checked_run($sformatf("order %s, taken %04b", orders[i], takens[i]), i, takens[i], words,
                BIRA_REPAIRED);
  end
endtask

// ==========================================================================
// Power, fence and abort
// ==========================================================================

function automatic void small_map(ref fail_word_t words[$]);
  words.delete();
  words.push_back(cell_word(12, phys_of(3, 1)));
  words.push_back(word_of(30, 2, 32'h0000_0500));
  words.push_back(cell_word(31, phys_of(3, 1)));
  words.push_back(cell_word(77, phys_of(19, 4)));
endfunction

// The first cycle of a two-cycle power drop, relative to the end pulse
task automatic power_drop_run(int offset, fail_word_t words[$]);
  int unsigned gaps[$];
  fork
    drive_run(21, words, gaps);
    begin
      wait (end_pulse === 1'b1);
      if (offset < 0) begin
        pwr_ok <= 1'b0;
        repeat (2) @(posedge clk_i);
        pwr_ok <= 1'b1;
      end
    end
  join
  if (offset >= 0) begin
    repeat (offset) @(posedge clk_i);
    pwr_ok <= 1'b0;
    repeat (2) @(posedge clk_i);
    pwr_ok <= 1'b1;
  end
endtask

task automatic test_power();
  fail_word_t  words[$];
  int unsigned gaps[$];
  int unsigned offer;
  longint unsigned handed;

  small_map(words);
  set_used(21, 4'b0000);

  // Reference run: the cycle of the hand-over after the end pulse
  phase = "clean run";
  drive_run(21, words, gaps);
  wait_result();
  offer = int'(latency_max);
  check_balance();

  // Mailbox Protocol test 14: two cycles of low power from every cycle
  // around the end of the analysis
  for (int offset = -1; offset <= int'(offer) + 2; offset++) begin
    phase = $sformatf("power low for two cycles from end offset %0d", offset);
    power_drop_run(offset, words);
    check_balance();
    if (offset + 1 <= int'(offer) && current.taken) fail("result handed over across a power drop");
  end

  // Power drop in mid-run
  phase = "power drop in mid-run";
  fork
    drive_run(21, words, gaps);
    begin
      repeat (6) @(posedge clk_i);
      pwr_ok <= 1'b0;
      @(posedge clk_i);
      pwr_ok <= 1'b1;
    end
  join
  expect_discard();

  // Power low at the start pulse
  phase = "power low at the start";
  fork
    drive_run(21, words, gaps);
    begin
      pwr_ok <= 1'b0;
      repeat (2) @(posedge clk_i);
      pwr_ok <= 1'b1;
    end
  join
  expect_discard();

  // A held result is cleared by a power drop
  phase = "held result and power drop";
  ready_percent = 0;
  drive_run(21, words, gaps);
  wait (result_valid === 1'b1);
  repeat (5) @(posedge clk_i);
  pwr_ok <= 1'b0;
  @(posedge clk_i);
  pwr_ok <= 1'b1;
  repeat (3) @(posedge clk_i);
  ready_percent = 100;
  expect_discard();

  // A clean run afterwards
  phase = "clean run after drops";
  drive_run(21, words, gaps);
  wait_result();
  if (current.verdict != BIRA_REPAIRED) fail(current.reason);
endtask

task automatic test_fence();
  fail_word_t  words[$];
  int unsigned gaps[$];

  small_map(words);
  set_used(22, 4'b0000);

  // Mailbox Protocol test 15: fence during the run of a failing SRAM
  for (int at = 0; at < 4; at++) begin
    phase = $sformatf("fence during the run, case %0d", at);
    fork
      drive_run(22, words, gaps);
      begin
        repeat (2 + 4 * at) @(posedge clk_i);
        fence <= 1'b1;
        repeat (1 + at) @(posedge clk_i);
        fence <= 1'b0;
      end
    join
    expect_discard();
  end

  // Fence held from the run's end to beyond the hand-over time
  phase = "fence over the end";
  fork
    drive_run(22, words, gaps);
    begin
      wait (end_pulse === 1'b1);
      fence <= 1'b1;
      repeat (ResultBound) @(posedge clk_i);
      fence <= 1'b0;
    end
  join
  expect_discard();

  // A held result is cleared by a fence
  phase = "held result and fence";
  ready_percent = 0;
  drive_run(22, words, gaps);
  wait (result_valid === 1'b1);
  repeat (3) @(posedge clk_i);
  fence <= 1'b1;
  @(posedge clk_i);
  fence <= 1'b0;
  repeat (3) @(posedge clk_i);
  ready_percent = 100;
  expect_discard();

  // A fence while idle discards nothing
  phase = "fence while idle";
  fence <= 1'b1;
  repeat (20) @(posedge clk_i);
  fence <= 1'b0;
  check_balance();

  phase = "clean run after fences";
  drive_run(22, words, gaps);
  wait_result();
  if (current.verdict != BIRA_REPAIRED) fail(current.reason);
endtask

task automatic test_abort();
  fail_word_t  words[$];
  int unsigned gaps[$];

  small_map(words);
  set_used(23, 4'b0000);

  phase = "run ended unusable";
  drive_run(23, words, gaps, 1'b0);
  expect_discard();

  phase = "run without fails ended unusable";
  words.delete();
  drive_run(23, words, gaps, 1'b0);
  expect_discard();

  // A run that never ends is discarded by the next start
  phase = "run replaced by a new start";
  small_map(words);
  drive_start(23);
  repeat (4) @(posedge clk_i);
  drive_words(23, words, gaps);
  repeat (4) @(posedge clk_i);
  words.delete();
  words.push_back(cell_word(2, phys_of(2, 2)));
  drive_run(24, words, gaps);
  wait_result();
  if (current.verdict != BIRA_REPAIRED) fail(current.reason);
  check_balance();
  if (discards != 3) fail($sformatf("%0d discards, want 3", discards));
endtask

// ==========================================================================
// LRC busy, back-to-back runs and reset
// ==========================================================================

task automatic test_busy();
  fail_word_t  words[$];
  int unsigned gaps[$];

  small_map(words);
  set_used(25, 4'b0000);
  set_used(26, 4'b0010);

  // The result waits while the LRC is busy
  phase = "result held while lrc_busy";
  lrc_busy <= 1'b1;
  drive_run(25, words, gaps);
  repeat (3 * ResultBound) @(posedge clk_i);
  if (current.taken) fail("result taken while lrc_busy");
  if (!busy) fail("busy_o low with a result held");
  lrc_busy <= 1'b0;
  wait_result();
  if (current.verdict != BIRA_REPAIRED) fail(current.reason);
  check_balance();

  // A new run that starts while a result waits discards it
  phase = "held result replaced by a new run";
  lrc_busy <= 1'b1;
  drive_run(25, words, gaps);
  repeat (ResultBound) @(posedge clk_i);
  words.delete();
  words.push_back(cell_word(700, phys_of(30, 0)));
  words.push_back(cell_word(701, phys_of(30, 0)));
  drive_run(26, words, gaps);
  repeat (ResultBound) @(posedge clk_i);
  if (discards != 1) fail($sformatf("%0d discards, want 1", discards));
  lrc_busy <= 1'b0;
  wait_result();
  if (current.verdict != BIRA_REPAIRED || current.sram != 26) fail(current.reason);
  check_balance();

  // A spare that the LRC takes while the result waits discards the result;
  // a spare taken that the result does not use changes nothing
  phase = "chosen spare taken while the result waits";
  set_used(29, 4'b0000);
  words.delete();
  words.push_back(word_of(5, 0, 32'h0000_0007));
  lrc_busy <= 1'b1;
  drive_run(29, words, gaps);
  repeat (ResultBound) @(posedge clk_i);
  set_used(29, 4'b0001);
  @(posedge clk_i);
  lrc_busy <= 1'b0;
  expect_discard();

  phase = "other spare taken while the result waits";
  set_used(29, 4'b0000);
  lrc_busy <= 1'b1;
  drive_run(29, words, gaps);
  repeat (ResultBound) @(posedge clk_i);
  set_used(29, 4'b1000);
  @(posedge clk_i);
  lrc_busy <= 1'b0;
  wait_result();
  if (current.verdict != BIRA_REPAIRED) fail(current.reason);
  check_balance();

  // lrc_busy toggling while the result is offered, with back-pressure
  phase = "lrc_busy toggling";
  ready_percent = 30;
  for (int run = 0; run < 20; run++) begin
    small_map(words);
    fork
      drive_run(25, words, gaps);
      begin
        lrc_busy <= 1'b1;
        repeat ($urandom_range(60, 5)) @(posedge clk_i);
        lrc_busy <= 1'b0;
      end
    join
    wait_result(4 * ResultBound);
  end
  ready_percent = 100;
  check_balance();
endtask

task automatic test_back_to_back();
  fail_word_t  words[$];
  int unsigned gaps[$];
  map_t        map;

  foreach (used_table[s]) set_used(s, random_used());

  // Runs started soon after the previous result was taken
  for (int run = 0; run < 40; run++) begin
    int unsigned index;
    phase = $sformatf("back-to-back run %0d", run);
    index = $urandom_range(MaxSrams - 1);
    if (free_of(used_table[index], 0) + free_of(used_table[index], 1) == 0) continue;
    repairable_map(free_of(used_table[index], 0), free_of(used_table[index], 1), 6, 2,
                   shape_e'($urandom_range(Shapes - 1)), map);
    emit_map(map, $urandom_range(3, 1), words, gaps);
    drive_run(index, words, gaps);
    wait_result();
    if (current.verdict != BIRA_REPAIRED) begin
      fail($sformatf("verdict %s: %s; %s", current.verdict.name(), current.reason,
                     current.model.describe()));
    end
  end
  check_balance();

  // A new start a few cycles after the previous end: the earlier analysis
  // is either handed over before the start or discarded
  for (int run = 0; run < 20; run++) begin
    phase = $sformatf("start after end, run %0d", run);
    small_map(words);
    set_used(27, 4'b0000);
    drive_run(27, words, gaps);
    repeat (run % 6) @(posedge clk_i);
  end
  wait_result();
  check_balance();
endtask

task automatic test_reset();
  fail_word_t  words[$];
  int unsigned gaps[$];

  small_map(words);
  set_used(28, 4'b0000);

  // Reset in mid-run, then a start in the first cycle after reset
  phase = "reset in mid-run";
  fork
    drive_run(28, words, gaps);
    begin
      repeat (7) @(posedge clk_i);
      @(negedge clk_i);
      rst_ni = 1'b0;
    end
  join
  repeat (3) @(posedge clk_i);
  drive_idle();
  @(negedge clk_i);
  clear_counts();
  start  = 1'b1;
  sram   = 28;
  rst_ni = 1'b1;
  @(posedge clk_i);
  start <= 1'b0;
  phase = "start in the first cycle after reset";
  repeat (3) @(posedge clk_i);
  drive_words(28, words, gaps);
  repeat (4) @(posedge clk_i);
  drive_end(1'b1);
  wait_result();
  if (current.verdict != BIRA_REPAIRED) fail(current.reason);
  check_balance();

  // Reset while a result is offered
  phase = "reset with a result offered";
  ready_percent = 0;
  drive_run(28, words, gaps);
  wait (result_valid === 1'b1);
  repeat (2) @(posedge clk_i);
  apply_reset();
  ready_percent = 100;
  repeat (10) @(posedge clk_i);
  if (result_valid || busy) fail("result or busy after reset");

  phase = "run after reset";
  drive_run(28, words, gaps);
  wait_result();
  if (current.verdict != BIRA_REPAIRED) fail(current.reason);
endtask

// ==========================================================================
// Random runs with disturbances
// ==========================================================================

task automatic test_random();
  int unsigned allowed_misses;
  allowed_misses = 0;

  for (int run = 0; run < 1200; run++) begin
    fail_word_t    words[$];
    int unsigned   gaps[$];
    map_t          map;
    int unsigned   index;
    int unsigned   kind;
    int unsigned   disturb;
    logic [3:0]    taken;
    bit            usable_end;

    phase         = $sformatf("random run %0d", run);
    index         = $urandom_range(MaxSrams - 1);
    taken         = random_used();
    ready_percent = $urandom_range(100, 20);
    kind          = $urandom_range(9);
    disturb       = $urandom_range(19);
    usable_end    = (disturb != 0);
    set_used(index, taken);
    map.delete();

    if (kind < 5 && free_of(taken, 0) + free_of(taken, 1) != 0) begin
      repairable_map(free_of(taken, 0), free_of(taken, 1), $urandom_range(10, 2),
                     $urandom_range(3), shape_e'($urandom_range(Shapes - 1)), map);
    end else if (kind < 9) begin
      int unsigned cells;
      cells = $urandom_range(14, 1);
      for (int k = 0; k < cells; k++) begin
        map_cell(map, $urandom_range(15) * 3, $urandom_range(31) * SramMaxCols + $urandom_range(1));
      end
    end
    emit_map(map, $urandom_range(5, 1), words, gaps);

    fork
      drive_run(index, words, gaps, usable_end);
      begin
        case (disturb)
          1: begin
            repeat ($urandom_range(words.size() + 8, 1)) @(posedge clk_i);
            fence <= 1'b1;
            repeat ($urandom_range(4, 1)) @(posedge clk_i);
            fence <= 1'b0;
          end
          2: begin
            repeat ($urandom_range(words.size() + 8, 1)) @(posedge clk_i);
            pwr_ok <= 1'b0;
            repeat ($urandom_range(3, 1)) @(posedge clk_i);
            pwr_ok <= 1'b1;
          end
          3, 4: begin
            lrc_busy <= 1'b1;
            repeat ($urandom_range(words.size() + 80, 1)) @(posedge clk_i);
            lrc_busy <= 1'b0;
          end
          default: ;
        endcase
      end
    join

    if (disturb == 5) begin
      // Next run starts before this one is handed over, most of the time
      repeat ($urandom_range(4)) @(posedge clk_i);
      continue;
    end
    if (disturb == 0 || disturb == 1 || disturb == 2) begin
      check_balance();
    end else begin
      wait_result(4 * ResultBound);
      if (current.verdict == BIRA_MISS_ALLOWED) begin
        allowed_misses++;
        $display("bira_random: miss allowed by the fail-list rule: %s", current.model.describe());
      end
    end
  end
  ready_percent = 100;
  check_balance();
  $display("bira_random: %0d runs, %0d results, %0d discards, %0d allowed misses", starts,
           transfers, discards, allowed_misses);
  $display("bira_random: result latency after the end pulse up to %0d cycles", latency_max);
endtask

// ==========================================================================
// Measurement over repairable maps
// ==========================================================================

task automatic test_measure();
  int unsigned repaired;
  int unsigned missed;
  int unsigned shape_maps[Shapes];
  int unsigned shape_misses[Shapes];
  int unsigned words_driven;
  int unsigned cells_max;
  real         share;

  misses_fail = 1'b0;
  repaired     = 0;
  missed       = 0;
  words_driven = 0;
  cells_max    = 0;
  foreach (shape_maps[i]) begin
    shape_maps[i]   = 0;
    shape_misses[i] = 0;
  end

  for (int map_index = 0; map_index < MeasureMaps; map_index++) begin
    fail_word_t  words[$];
    int unsigned gaps[$];
    map_t        map;
    logic [3:0]  taken;
    shape_e      shape;
    int unsigned row_bits;
    int unsigned index;
    hw_ref_bira  check_model;
    bira_cover_t lines;

    phase = $sformatf("map %0d", map_index);
    do taken = random_used(); while (free_of(taken, 0) + free_of(taken, 1) == 0);
    shape    = shape_e'($urandom_range(Shapes - 1));
    row_bits = (shape == SHAPE_FULL_COLUMN) ? $urandom_range(8, 3) : $urandom_range(10, 3);
    index    = $urandom_range(MaxSrams - 1);
    repairable_map(free_of(taken, 0), free_of(taken, 1), row_bits, $urandom_range(3), shape, map);
    emit_map(map, $urandom_range(6, 1), words, gaps);

    // The map must be repairable, or the generator is wrong
    check_model = new();
    check_model.clear(taken);
    foreach (words[i]) check_model.add_word(words[i]);
    if (!check_model.find_repair(lines)) fail($sformatf("generated map is not repairable: %s",
                                                        check_model.describe()));

    set_used(index, taken);
    words_driven += words.size();
    if (check_model.cells.size() > cells_max) cells_max = check_model.cells.size();
    drive_run(index, words, gaps);
    wait_result();
    shape_maps[shape]++;
    if (current.verdict == BIRA_REPAIRED) begin
      repaired++;
    end else begin
      missed++;
      shape_misses[shape]++;
      $display("bira_measure: miss at map %0d (%s, %s): %s; %s", map_index, shape.name(),
               current.verdict == BIRA_MISS_ALLOWED ? "allowed by the fail-list rule" :
               "not allowed by the specification", current.reason, current.model.describe());
    end
  end

  share = 100.0 * real'(repaired) / real'(MeasureMaps);
  for (int s = 0; s < Shapes; s++) begin
    shape_e shape;
    shape = shape_e'(s);
    $display("bira_measure: %s %0d maps, %0d missed", shape.name(), shape_maps[s],
             shape_misses[s]);
  end
  $display("bira_measure: %0d failing words driven, up to %0d failing cells in one map",
           words_driven, cells_max);
  $display("bira_measure: repaired %0d of %0d repairable maps (%0.2f%%), target %0.1f%%",
           repaired, MeasureMaps, share, MeasureTarget);
  $display("bira_measure: result latency after the end pulse up to %0d cycles", latency_max);
  if (share < MeasureTarget) fail($sformatf("repaired %0.2f%%, below the target of %0.1f%%",
                                            share, MeasureTarget));
endtask
