// ============================================================================
// tb_bira.sv  Redundancy analyser unit testbench
// ============================================================================

module tb_bira;

  import hw_pkg::*;
  import hw_reg_pkg::*;
  import hw_ref_pkg::*;

  localparam longint unsigned WatchdogCycles = 40_000_000;
  localparam int unsigned ResultBound = 100;
  localparam int unsigned MeasureMaps = 20_000;
  localparam real MeasureTarget = 99.5;

  // ==========================================================================
  // Clock, reset and the unit
  // ==========================================================================

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  always #5 clk_i = !clk_i;

  logic                 start;
  logic [SramWidth-1:0] sram;
  logic                 fail_valid;
  fail_word_t           fail_word;
  logic                 end_pulse;
  logic                 usable;
  logic                 pwr_ok;
  logic                 fence;
  logic [3:0]           spare_used;
  logic [SramWidth-1:0] sram_out;
  logic                 lrc_busy;
  logic                 result_valid;
  logic                 result_ready;
  bira_result_t         result;
  logic                 discard;
  logic                 busy;

  logic [3:0]  used_table[MaxSrams];
  int unsigned used_epoch = 0;

  // The LRC answers the lookup from its entries without a register stage.
  // The epoch makes a table write visible to the lookup in both simulators.
  always @(sram_out or used_epoch) spare_used = used_table[sram_out];

  task automatic set_used(int unsigned index, logic [3:0] taken);
    used_table[index] = taken;
    used_epoch++;
  endtask

  hw_bira u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start),
      .sram_i        (sram),
      .fail_valid_i  (fail_valid),
      .fail_i        (fail_word),
      .end_i         (end_pulse),
      .usable_i      (usable),
      .pwr_ok_i      (pwr_ok),
      .fence_i       (fence),
      .spare_used_i  (spare_used),
      .sram_o        (sram_out),
      .lrc_busy_i    (lrc_busy),
      .result_valid_o(result_valid),
      .result_ready_i(result_ready),
      .result_o      (result),
      .discard_o     (discard),
      .busy_o        (busy)
  );

  // ==========================================================================
  // Failure bookkeeping
  // ==========================================================================

  string           test_name = "bira";
  string           phase = "start";
  int unsigned     failures = 0;
  longint unsigned cycle = 0;

  // The first failure ends the test, so its line is the final one in both simulators
  function automatic void fail(string reason);
    failures++;
    if (failures > 1) return;
    $display("FAIL %s: %s: %s", test_name, phase, reason);
    $error("%s: %s", phase, reason);
    $finish;
  endfunction

  always @(posedge clk_i) begin
    cycle++;
    if (cycle > WatchdogCycles) fail("watchdog expired");
  end

  // ==========================================================================
  // Analyses as seen at the ports
  // ==========================================================================

  class analysis_c;
    int unsigned     sram;
    hw_ref_bira      model;
    bit              clean;
    bit              ended;
    bit              usable;
    bit              taken;
    longint unsigned start_cycle;
    longint unsigned end_cycle;
    bira_verdict_e   verdict;
    string           reason;
    bira_result_t    result;
    function new();
      model = new();
    endfunction
  endclass

  analysis_c   current;
  int unsigned starts;
  int unsigned transfers;
  int unsigned discards;
  int unsigned latency_max;

  // A repair missed where the specification forbids it fails the test,
  // except in the measurement, which counts it
  bit          misses_fail = 1'b1;
  int unsigned ready_percent = 100;

  task automatic clear_counts();
    current     = null;
    starts      = 0;
    transfers   = 0;
    discards    = 0;
  endtask

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (result_valid !== 1'b0 || discard !== 1'b0) fail("result or discard out of reset");
    end else begin
      if (start) begin
        starts++;
        current             = new();
        current.sram        = sram;
        current.clean       = pwr_ok && !fence;
        current.start_cycle = cycle;
        current.model.clear(used_table[sram]);
      end else if (current != null) begin
        current.clean &= pwr_ok && !fence;
      end

      if (fail_valid && current != null && !current.ended) current.model.add_word(fail_word);
      if (end_pulse && current != null) begin
        current.ended     = 1'b1;
        current.usable    = usable;
        current.end_cycle = cycle;
      end

      if (discard) discards++;

      if (result_valid && result_ready) begin
        transfers++;
        if (current == null || current.taken) fail("result without an analysis");
        else if (!current.ended || !current.usable) fail("result of a run that did not end usable");
        else if (!current.clean) fail("result handed over after power low or a fence");
        else if (cycle < current.end_cycle + 3) fail("result handed over within 3 cycles of end");
        else begin
          current.taken   = 1'b1;
          current.result  = result;
          current.verdict = current.model.check(result, current.sram, current.reason);
          if (cycle - current.end_cycle > latency_max) latency_max = cycle - current.end_cycle;
          if (current.verdict == BIRA_WRONG) begin
            fail($sformatf("%s; %s", current.reason, current.model.describe()));
          end
          if (current.verdict == BIRA_MISS && misses_fail) begin
            fail($sformatf("missed repair: %s; %s", current.reason, current.model.describe()));
          end
        end
      end
    end
  end

  // ==========================================================================
  // Port rules
  // ==========================================================================

  bira_result_t result_held;
  logic         offer_waiting = 1'b0;
  logic [2:0]   clear_events = '0;
  logic         lrc_busy_before = 1'b0;

  always @(posedge clk_i) begin
    logic clear_now;
    clear_now = start || fence || !pwr_ok;
    if (rst_ni) begin
      // A held result may drop only when a fence, a power fall or a new run clears it
      if (offer_waiting && clear_events == '0 && !clear_now &&
          (!result_valid || result != result_held)) begin
        fail("result dropped or changed before result_ready");
      end
      if (result_valid && lrc_busy && lrc_busy_before) fail("result offered while lrc_busy");
      if (result_valid && !busy) fail("result offered while busy_o is low");
      if (current != null && !current.taken && current.clean && cycle >= current.start_cycle + 2 &&
          !(current.ended && !current.usable) && sram_out != SramWidth'(current.sram)) begin
        fail($sformatf("sram_o %0d during the analysis of SRAM %0d", sram_out, current.sram));
      end
      if (current != null && !current.taken && current.clean && !current.ended &&
          cycle >= current.start_cycle + 2 && !busy) begin
        fail("busy_o low during a run");
      end
    end
    offer_waiting   <= rst_ni && result_valid && !result_ready;
    result_held     <= result;
    clear_events    <= {clear_events[1:0], clear_now};
    lrc_busy_before <= lrc_busy;
  end

  // The LRC takes a result only while it is not busy
  always @(posedge clk_i) begin
    result_ready <= rst_ni && !lrc_busy && ($urandom_range(99) < ready_percent);
  end

  // ==========================================================================
  // MBIST-side driver
  // ==========================================================================

  task automatic drive_start(int unsigned index);
    @(posedge clk_i);
    start <= 1'b1;
    sram  <= SramWidth'(index);
    @(posedge clk_i);
    start <= 1'b0;
  endtask

  // Words at up to one a cycle. Valid is lowered only before a gap, so no
  // signal takes two non-blocking writes in one time step, which Verilator
  // can lose when the writes come from a task called in a loop.
  task automatic drive_words(int unsigned index, fail_word_t words[$], int unsigned gaps[$]);
    foreach (words[i]) begin
      int unsigned gap;
      gap = (i < gaps.size()) ? gaps[i] : 0;
      if (gap != 0) begin
        fail_valid <= 1'b0;
        fail_word  <= fail_word_t'({$urandom, $urandom});
        repeat (gap) @(posedge clk_i);
      end
      words[i].sram = SramWidth'(index);
      fail_valid <= 1'b1;
      fail_word  <= words[i];
      @(posedge clk_i);
    end
    fail_valid <= 1'b0;
    fail_word  <= fail_word_t'({$urandom, $urandom});
  endtask

  task automatic drive_end(bit is_usable);
    end_pulse <= 1'b1;
    usable    <= is_usable;
    @(posedge clk_i);
    end_pulse <= 1'b0;
    usable    <= 1'($urandom);
  endtask

  // A run with the MBIST's spacing: first fail 4 cycles after the start at
  // the earliest, the end 5 cycles after the last fail
  task automatic drive_run(int unsigned index, fail_word_t words[$], int unsigned gaps[$],
                           bit is_usable = 1'b1);
    drive_start(index);
    repeat (3) @(posedge clk_i);
    drive_words(index, words, gaps);
    repeat (4) @(posedge clk_i);
    drive_end(is_usable);
  endtask

  // Waits until the current analysis is handed over or the bound passes
  task automatic wait_result(int unsigned bound = ResultBound);
    int unsigned waited;
    waited = 0;
    while (current != null && !current.taken && waited < bound) begin
      @(posedge clk_i);
      if (!lrc_busy) waited++;
    end
    if (current == null || !current.taken) fail($sformatf("no result within %0d cycles", bound));
    @(posedge clk_i);
  endtask

  // Every analysis ends either handed over or discarded
  task automatic check_balance();
    repeat (ResultBound) @(posedge clk_i);
    if (transfers + discards != starts) begin
      fail($sformatf("%0d runs, %0d results and %0d discards", starts, transfers, discards));
    end
    if (busy) fail("busy_o high with no analysis left");
  endtask

  task automatic expect_discard();
    check_balance();
    if (current != null && current.taken) fail("result handed over for a discarded analysis");
  endtask

  // One run with its expectation class
  task automatic checked_run(string label, int unsigned index, logic [3:0] taken,
                             fail_word_t words[$], bira_verdict_e want);
    int unsigned gaps[$];
    phase = label;
    set_used(index, taken);
    drive_run(index, words, gaps);
    wait_result();
    if (current.verdict != want &&
        !(want == BIRA_REPAIRED && current.verdict == BIRA_MISS_ALLOWED && !misses_fail)) begin
      fail($sformatf("verdict %s, want %s: %s; result %p; %s", current.verdict.name(),
                     want.name(), current.reason, current.result, current.model.describe()));
    end
  endtask

  function automatic fail_word_t word_of(int unsigned row, int unsigned col, logic [31:0] bits);
    fail_word_t word;
    word      = '0;
    word.row  = RowWidth'(row);
    word.col  = ColWidth'(col);
    word.bits = bits;
    return word;
  endfunction

  // One failing cell as a word, physical column {bit, col}
  function automatic fail_word_t cell_word(int unsigned row, int unsigned phys);
    return word_of(row, phys % (1 << ColWidth), 32'h1 << (phys >> ColWidth));
  endfunction

  // ==========================================================================
  // Fault maps
  // ==========================================================================

  // Failing bits of a map, keyed by row * 8 + col (address order)
  typedef logic [SramDataWidth-1:0] map_t[int unsigned];

  function automatic void map_cell(ref map_t map, input int unsigned row, int unsigned phys);
    int unsigned key;
    key = row * SramMaxCols + phys % (1 << ColWidth);
    if (!map.exists(key)) map[key] = '0;
    map[key][phys>>ColWidth] = 1'b1;
  endfunction

  // March-like emission: every cell fails in a random non-empty set of the
  // read elements, each element walks the addresses up or down
  task automatic emit_map(map_t map, int unsigned elements, output fail_word_t words[$],
                          output int unsigned gaps[$]);
    logic [SramDataWidth-1:0] masks[int unsigned][$];
    int unsigned keys[$];
    words.delete();
    gaps.delete();
    foreach (map[key]) begin
      keys.push_back(key);
      masks[key] = {};
      for (int e = 0; e < elements; e++) masks[key].push_back('0);
      for (int b = 0; b < SramDataWidth; b++) begin
        int unsigned set;
        if (!map[key][b]) continue;
        set = $urandom_range((1 << elements) - 1, 1);
        for (int e = 0; e < elements; e++) if (set[e]) masks[key][e][b] = 1'b1;
      end
    end
    for (int e = 0; e < elements; e++) begin
      bit down;
      bit first;
      down  = 1'($urandom);
      first = 1'b1;
      for (int k = 0; k < keys.size(); k++) begin
        int unsigned key;
        key = down ? keys[keys.size()-1-k] : keys[k];
        if (masks[key][e] == '0) continue;
        words.push_back(word_of(key / SramMaxCols, key % SramMaxCols, masks[key][e]));
        if (first) gaps.push_back($urandom_range(6, 2));
        else gaps.push_back(($urandom_range(1) == 0) ? 0 : $urandom_range(3, 1));
        first = 1'b0;
      end
    end
  endtask

  typedef enum int unsigned {
    SHAPE_SINGLES,
    SHAPE_FULL_ROW,
    SHAPE_FULL_COLUMN,
    SHAPE_CLUSTER,
    SHAPE_TIGHT,
    SHAPE_MIX
  } shape_e;

  localparam int unsigned Shapes = 6;

  function automatic logic [3:0] random_used();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 60) return 4'b0000;
    return 4'($urandom);
  endfunction

  function automatic int unsigned distinct_pick(ref int unsigned taken[$],
                                                input int unsigned limit);
    int unsigned value;
    do value = $urandom_range(limit - 1); while (value inside {taken});
    taken.push_back(value);
    return value;
  endfunction

  // A map that the chosen lines repair by construction: rows_free spare
  // rows and cols_free spare columns, geometry 2^row_bits x 2^col_bits
  task automatic repairable_map(int unsigned rows_free, int unsigned cols_free,
                                int unsigned row_bits, int unsigned col_bits, shape_e shape,
                                output map_t map);
    int unsigned rows[$];
    int unsigned cols[$];
    int unsigned row_count;
    int unsigned col_count;
    int unsigned row_limit;
    int unsigned col_limit;

    map.delete();
    row_limit = 1 << row_bits;
    col_limit = 1 << col_bits;

    do begin
      row_count = $urandom_range(rows_free);
      col_count = $urandom_range(cols_free);
    end while (row_count + col_count == 0);
    if (shape == SHAPE_FULL_ROW && row_count == 0) row_count = 1;
    if (shape == SHAPE_FULL_COLUMN && col_count == 0) col_count = 1;
    if (row_count > rows_free || col_count > cols_free) begin
      shape     = SHAPE_SINGLES;
      row_count = (rows_free > 0) ? 1 : 0;
      col_count = (row_count == 0) ? 1 : 0;
    end
    if (shape == SHAPE_TIGHT) begin
      row_count = rows_free;
      col_count = cols_free;
    end

    // Lines, adjacent ones for a cluster
    if (shape == SHAPE_CLUSTER && row_count == 2 && row_limit > 1) begin
      int unsigned base;
      base = $urandom_range(row_limit - 2);
      rows.push_back(base);
      rows.push_back(base + 1);
    end else begin
      for (int i = 0; i < row_count; i++) void'(distinct_pick(rows, row_limit));
    end
    if (shape == SHAPE_CLUSTER && col_count == 2) begin
      int unsigned bit_index;
      int unsigned col;
      bit_index = $urandom_range(SramDataWidth - 2);
      col       = $urandom_range(col_limit - 1);
      cols.push_back(bit_index * SramMaxCols + col);
      cols.push_back((bit_index + 1) * SramMaxCols + col);
    end else begin
      for (int i = 0; i < col_count; i++) begin
        int unsigned value;
        do value = $urandom_range(SramDataWidth - 1) * SramMaxCols + $urandom_range(col_limit - 1);
        while (value inside {cols});
        cols.push_back(value);
      end
    end

    foreach (rows[i]) begin
      bit full;
      full = (shape == SHAPE_FULL_ROW && i == 0) || (shape == SHAPE_MIX && $urandom_range(3) == 0);
      if (full) begin
        for (int c = 0; c < col_limit; c++) begin
          for (int b = 0; b < SramDataWidth; b++) map_cell(map, rows[i], b * SramMaxCols + c);
        end
      end else if (shape == SHAPE_CLUSTER) begin
        int unsigned phys;
        int unsigned width;
        phys  = $urandom_range(SramDataWidth - 4) * SramMaxCols + $urandom_range(col_limit - 1);
        width = $urandom_range(4, 1);
        for (int k = 0; k < width; k++) map_cell(map, rows[i], phys + k * SramMaxCols);
      end else if (shape == SHAPE_TIGHT) begin
        int unsigned used_phys[$];
        used_phys = cols;
        for (int k = 0; k < ((cols_free == 0) ? 1 : cols_free); k++) begin
          int unsigned phys;
          do phys = $urandom_range(SramDataWidth - 1) * SramMaxCols + $urandom_range(col_limit - 1);
          while (phys inside {used_phys});
          used_phys.push_back(phys);
          map_cell(map, rows[i], phys);
        end
      end else begin
        int unsigned cells;
        cells = ($urandom_range(3) == 0) ? $urandom_range(12, 1) : $urandom_range(3, 1);
        for (int k = 0; k < cells; k++) begin
          map_cell(map, rows[i], $urandom_range(SramDataWidth - 1) * SramMaxCols +
                   $urandom_range(col_limit - 1));
        end
      end
    end

    foreach (cols[i]) begin
      bit full;
      full = (shape == SHAPE_FULL_COLUMN && i == 0) ||
          (shape == SHAPE_MIX && $urandom_range(5) == 0 && row_limit <= 256);
      if (full) begin
        for (int r = 0; r < row_limit; r++) map_cell(map, r, cols[i]);
      end else if (shape == SHAPE_CLUSTER) begin
        int unsigned base;
        int unsigned height;
        height = (row_limit < 4) ? row_limit : $urandom_range(4, 1);
        base   = $urandom_range(row_limit - height);
        for (int k = 0; k < height; k++) map_cell(map, base + k, cols[i]);
      end else if (shape == SHAPE_TIGHT) begin
        int unsigned used_rows[$];
        used_rows = rows;
        for (int k = 0; k < ((rows_free == 0) ? 1 : rows_free) && used_rows.size() < row_limit;
             k++) begin
          map_cell(map, distinct_pick(used_rows, row_limit), cols[i]);
        end
      end else begin
        int unsigned cells;
        cells = ($urandom_range(3) == 0) ? $urandom_range(12, 1) : $urandom_range(3, 1);
        for (int k = 0; k < cells; k++) map_cell(map, $urandom_range(row_limit - 1), cols[i]);
      end
    end

    // Crossings of a chosen row and a chosen column
    if (rows.size() != 0 && cols.size() != 0 && $urandom_range(3) == 0) begin
      map_cell(map, rows[$urandom_range(rows.size() - 1)], cols[$urandom_range(cols.size() - 1)]);
    end
  endtask

  function automatic int unsigned free_of(logic [3:0] taken, bit columns);
    return columns ? (32'(!taken[2]) + 32'(!taken[3])) : (32'(!taken[0]) + 32'(!taken[1]));
  endfunction

  // ==========================================================================
  // Search orders
  // ==========================================================================

  // Successful decision sequences of the search over the list in arrival
  // order; used only to pick maps whose repair needs exactly one order
  function automatic int unsigned search_paths(int unsigned cells[$], int unsigned rows_left,
                                               int unsigned cols_left, int unsigned row_taken[$],
                                               int unsigned col_taken[$], string prefix,
                                               ref string found);
    int first;
    int unsigned total;
    first = -1;
    foreach (cells[i]) begin
      if (bira_key_row(cells[i]) inside {row_taken}) continue;
      if (bira_key_phys(cells[i]) inside {col_taken}) continue;
      first = i;
      break;
    end
    if (first < 0) begin
      found = prefix;
      return 1;
    end
    total = 0;
    if (rows_left > 0) begin
      int unsigned more[$];
      more = row_taken;
      more.push_back(bira_key_row(cells[first]));
      total += search_paths(cells, rows_left - 1, cols_left, more, col_taken, {prefix, "R"},
                            found);
    end
    if (cols_left > 0) begin
      int unsigned more[$];
      more = col_taken;
      more.push_back(bira_key_phys(cells[first]));
      total += search_paths(cells, rows_left, cols_left - 1, row_taken, more, {prefix, "C"},
                            found);
    end
    return total;
  endfunction

  // Finds a map of single-cell words, with no forced line, whose only
  // successful sequence is the given one
  task automatic map_for_order(string order, logic [3:0] taken, output int unsigned cells[$]);
    int unsigned rows_free;
    int unsigned cols_free;
    rows_free = free_of(taken, 1'b0);
    cols_free = free_of(taken, 1'b1);
    for (int attempt = 0; attempt < 200_000; attempt++) begin
      int unsigned count;
      int unsigned row_count[int unsigned];
      int unsigned col_count[int unsigned];
      bit          forced;
      string       found;
      int unsigned none[$];
      cells.delete();
      count = $urandom_range(8, order.len());
      while (cells.size() < count) begin
        int unsigned key;
        key = bira_key($urandom_range(5) * 37 + 3, $urandom_range(5) * 9 + 1);
        if (!(key inside {cells})) cells.push_back(key);
      end
      forced = 1'b0;
      foreach (cells[i]) begin
        int unsigned row;
        int unsigned phys;
        row  = bira_key_row(cells[i]);
        phys = bira_key_phys(cells[i]);
        row_count[row]  = row_count.exists(row) ? row_count[row] + 1 : 1;
        col_count[phys] = col_count.exists(phys) ? col_count[phys] + 1 : 1;
        if (row_count[row] > cols_free || col_count[phys] > rows_free) forced = 1'b1;
      end
      if (forced) continue;
      if (search_paths(cells, rows_free, cols_free, none, none, "", found) == 1 &&
          found == order) begin
        return;
      end
    end
    fail($sformatf("no map found for order %s", order));
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================

  task automatic drive_idle();
    start      <= 1'b0;
    sram       <= '0;
    fail_valid <= 1'b0;
    fail_word  <= '0;
    end_pulse  <= 1'b0;
    usable     <= 1'b0;
    pwr_ok     <= 1'b1;
    fence      <= 1'b0;
    lrc_busy   <= 1'b0;
  endtask

  task automatic apply_reset();
    @(negedge clk_i);
    rst_ni = 1'b0;
    drive_idle();
    repeat (4) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
    clear_counts();
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  `include "tb_bira_tests.svh"

  initial begin
    int unsigned seed;
    string       name;

    #1 rst_ni = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", name)) name = "directed";
    void'($urandom(seed));
    test_name = {"bira_", name};
    foreach (used_table[s]) used_table[s] = '0;
    used_epoch++;
    latency_max = 0;
    clear_counts();
    drive_idle();
    repeat (5) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (2) @(posedge clk_i);

    case (name)
      "directed":    test_directed();
      "orders":      test_orders();
      "power":       test_power();
      "fence":       test_fence();
      "abort":       test_abort();
      "busy":        test_busy();
      "back_to_back": test_back_to_back();
      "reset":       test_reset();
      "random":      test_random();
      "measure":     test_measure();
      default:       fail($sformatf("unknown test %s", name));
    endcase

    phase = "end";
    check_balance();
    if (failures == 0) $display("PASS %s", test_name);
    $finish;
  end

endmodule
