// ============================================================================
// hw_ref_repair.svh  Repair analysis rules, cache model and report scoreboard
// ============================================================================

// ============================================================================
// Redundancy analysis as the analyser document lays it down
// ============================================================================

// The exhaustive solver of hw_ref_bira judges whether a result is valid. This
// class gives the one result that the must-repair rules, the slot order of
// the fail list and the lane order of the search select.
class hw_ref_bira_rules;

  localparam int unsigned Slots = BiraFailEntries;

  bit                      slot_valid[Slots];
  logic [RowWidth-1:0]     slot_row  [Slots];
  logic [PhysColWidth-1:0] slot_col  [Slots];

  bit                      row_free  [SparesPerKind];
  bit                      col_free  [SparesPerKind];
  bit                      row_en    [SparesPerKind];
  logic [RowWidth-1:0]     row_addr  [SparesPerKind];
  bit                      col_en    [SparesPerKind];
  logic [PhysColWidth-1:0] col_addr  [SparesPerKind];
  bit                      unrepairable;

  function int unsigned rows_left();
    int unsigned count;
    count = 0;
    for (int k = 0; k < SparesPerKind; k++) if (row_free[k] && !row_en[k]) count++;
    return count;
  endfunction

  function int unsigned cols_left();
    int unsigned count;
    count = 0;
    for (int k = 0; k < SparesPerKind; k++) if (col_free[k] && !col_en[k]) count++;
    return count;
  endfunction

  function bit covered(int unsigned row, int unsigned phys);
    for (int k = 0; k < SparesPerKind; k++) begin
      if (row_en[k] && row_addr[k] == RowWidth'(row)) return 1'b1;
      if (col_en[k] && col_addr[k] == PhysColWidth'(phys)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit listed(int unsigned row, int unsigned phys);
    for (int i = 0; i < Slots; i++) begin
      if (slot_valid[i] && slot_row[i] == RowWidth'(row) && slot_col[i] == PhysColWidth'(phys)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void take_row(int unsigned row);
    for (int k = 0; k < SparesPerKind; k++) begin
      if (row_free[k] && !row_en[k]) begin
        row_en[k]   = 1'b1;
        row_addr[k] = RowWidth'(row);
        break;
      end
    end
    for (int i = 0; i < Slots; i++) if (slot_row[i] == RowWidth'(row)) slot_valid[i] = 1'b0;
  endfunction

  function void take_col(int unsigned phys);
    for (int k = 0; k < SparesPerKind; k++) begin
      if (col_free[k] && !col_en[k]) begin
        col_en[k]   = 1'b1;
        col_addr[k] = PhysColWidth'(phys);
        break;
      end
    end
    for (int i = 0; i < Slots; i++) if (slot_col[i] == PhysColWidth'(phys)) slot_valid[i] = 1'b0;
  endfunction

  // Must-repair front end, one failing word
  function void apply_word(fail_word_t word);
    int unsigned fresh[$];
    int unsigned keep[$];
    int unsigned free_slots[$];
    int unsigned on_row;
    int unsigned free_rows;

    if (unrepairable) return;
    for (int b = 0; b < SramDataWidth; b++) begin
      int unsigned phys;
      if (!word.bits[b]) continue;
      phys = {BitWidth'(b), word.col};
      if (covered(word.row, phys) || listed(word.row, phys)) continue;
      fresh.push_back(b);
    end
    if (fresh.size() == 0) return;

    on_row = 0;
    for (int i = 0; i < Slots; i++) if (slot_valid[i] && slot_row[i] == word.row) on_row++;
    if (fresh.size() + on_row > cols_left()) begin
      if (rows_left() == 0) begin
        unrepairable = 1'b1;
        return;
      end
      take_row(word.row);
      return;
    end

    // Column counts and free slots as they stood before this word
    for (int i = 0; i < Slots; i++) if (!slot_valid[i]) free_slots.push_back(i);
    free_rows = rows_left();
    foreach (fresh[j]) begin
      int unsigned phys;
      int unsigned in_column;
      phys      = {BitWidth'(fresh[j]), word.col};
      in_column = 0;
      for (int i = 0; i < Slots; i++) begin
        if (slot_valid[i] && slot_col[i] == PhysColWidth'(phys)) in_column++;
      end
      if (in_column >= free_rows) begin
        if (cols_left() == 0) begin
          unrepairable = 1'b1;
          return;
        end
        take_col(phys);
      end else begin
        keep.push_back(phys);
      end
    end
    if (keep.size() > free_slots.size()) begin
      unrepairable = 1'b1;
      return;
    end
    foreach (keep[j]) begin
      slot_valid[free_slots[j]] = 1'b1;
      slot_row[free_slots[j]]   = word.row;
      slot_col[free_slots[j]]   = PhysColWidth'(keep[j]);
    end
  endfunction

  // Lane s takes a column at its k-th choice when bit k of s is one
  function bit run_lane(int unsigned lane, ref int unsigned rows[$], ref int unsigned cols[$]);
    int unsigned choice;
    int unsigned rows_spare;
    int unsigned cols_spare;
    rows.delete();
    cols.delete();
    choice     = 0;
    rows_spare = rows_left();
    cols_spare = cols_left();
    for (int i = 0; i < Slots; i++) begin
      bit done;
      if (!slot_valid[i]) continue;
      done = 1'b0;
      foreach (rows[r]) if (rows[r] == slot_row[i]) done = 1'b1;
      foreach (cols[c]) if (cols[c] == slot_col[i]) done = 1'b1;
      if (done) continue;
      if (choice < 4 && lane[choice]) begin
        if (cols.size() >= cols_spare) return 1'b0;
        cols.push_back(slot_col[i]);
      end else begin
        if (choice >= 4 || rows.size() >= rows_spare) return 1'b0;
        rows.push_back(slot_row[i]);
      end
      choice++;
    end
    return 1'b1;
  endfunction

  function bira_result_t predict(int unsigned sram, fail_word_t words[$], logic [3:0] used);
    bira_result_t result;
    int unsigned  rows[$];
    int unsigned  cols[$];
    int           winner;

    for (int i = 0; i < Slots; i++) begin
      slot_valid[i] = 1'b0;
      slot_row[i]   = '0;
      slot_col[i]   = '0;
    end
    for (int k = 0; k < SparesPerKind; k++) begin
      row_free[k] = !used[k];
      col_free[k] = !used[SparesPerKind+k];
      row_en[k]   = 1'b0;
      col_en[k]   = 1'b0;
      row_addr[k] = '0;
      col_addr[k] = '0;
    end
    unrepairable = 1'b0;

    foreach (words[w]) apply_word(words[w]);

    result      = '0;
    result.sram = SramWidth'(sram);
    winner      = -1;
    if (!unrepairable) begin
      for (int lane = 0; lane < 16; lane++) begin
        if (run_lane(lane, rows, cols)) begin
          winner = lane;
          break;
        end
      end
    end
    if (winner < 0) begin
      result.unrepairable = 1'b1;
      return result;
    end

    // Must-repair spares keep their index, lane spares take the free ones left
    for (int k = 0; k < SparesPerKind; k++) begin
      result.row_en[k] = row_en[k];
      result.row[k]    = row_addr[k];
      result.col_en[k] = col_en[k];
      result.col[k]    = col_addr[k];
    end
    foreach (rows[r]) begin
      for (int k = 0; k < SparesPerKind; k++) begin
        if (row_free[k] && !result.row_en[k]) begin
          result.row_en[k] = 1'b1;
          result.row[k]    = RowWidth'(rows[r]);
          break;
        end
      end
    end
    foreach (cols[c]) begin
      for (int k = 0; k < SparesPerKind; k++) begin
        if (col_free[k] && !result.col_en[k]) begin
          result.col_en[k] = 1'b1;
          result.col[k]    = PhysColWidth'(cols[c]);
          break;
        end
      end
    end
    return result;
  endfunction

endclass

// ============================================================================
// Local repair cache of one cluster
// ============================================================================

typedef enum int unsigned {
  LRC_VERDICT_NONE         = 0,
  LRC_VERDICT_NO_FAIL      = 1,
  LRC_VERDICT_REPAIR       = 2,
  LRC_VERDICT_UNREPAIRABLE = 3
} lrc_verdict_e;

class hw_ref_lrc;

  int unsigned      cluster;
  int unsigned      srams;

  lrc_entry_state_e state       [LrcEntries];
  repair_t          repair      [LrcEntries];
  logic [7:0]       seq;
  logic [63:0]      unrepaired;
  bit               boot_done;
  bit               no_entry;
  int unsigned      boot_records;

  // Soft-repair enable, sampled when a result is taken
  bit               soft_enable;

  // Spares of the result being requested, in request order
  repair_t          to_request  [$];
  int               reserved;

  // LRC_LAST
  lrc_verdict_e     verdict;
  bira_result_t     last;

  // Reports the cache must send, oldest first
  lrc_report_fields_t reports   [$];

  function new(int unsigned cluster, int unsigned srams);
    this.cluster = cluster;
    this.srams   = srams;
    reset();
  endfunction

  function void reset();
    foreach (state[i]) begin
      state[i]  = ENTRY_FREE;
      repair[i] = '0;
    end
    seq          = '0;
    unrepaired   = '0;
    boot_done    = 1'b0;
    no_entry     = 1'b0;
    boot_records = 0;
    soft_enable  = 1'b0;
    to_request.delete();
    reserved     = -1;
    verdict      = LRC_VERDICT_NONE;
    last         = '0;
    reports.delete();
  endfunction

  function int lowest_free();
    foreach (state[i]) if (state[i] == ENTRY_FREE) return i;
    return -1;
  endfunction

  function int unsigned entries_used();
    int unsigned count;
    count = 0;
    foreach (state[i]) if (state[i] != ENTRY_FREE) count++;
    return count;
  endfunction

  function void boot_record(repair_t value);
    int entry;
    entry = lowest_free();
    boot_records++;
    if (entry < 0) return;
    state[entry]  = ENTRY_FUSE;
    repair[entry] = value;
  endfunction

  function void finish_boot();
    boot_done = 1'b1;
  endfunction

  static function repair_t make_repair(int unsigned sram, repair_kind_e kind, int unsigned spare,
                                       int unsigned address);
    repair_t value;
    value         = '0;
    value.sram    = SramWidth'(sram);
    value.kind    = kind;
    value.spare   = 1'(spare);
    value.address = RowWidth'(address);
    return value;
  endfunction

  // Spares of an SRAM already taken by soft, fuse or reserved entries
  function logic [3:0] spare_used(int unsigned sram);
    logic [3:0] used;
    used = '0;
    foreach (state[i]) begin
      if (state[i] == ENTRY_FREE || repair[i].sram != SramWidth'(sram)) continue;
      used[(repair[i].kind == REPAIR_COL ? SparesPerKind : 0) + int'(repair[i].spare)] = 1'b1;
    end
    return used;
  endfunction

  function lrc_report_fields_t report(lrc_event_e code, int unsigned sram,
                                      refuse_reason_e reason = REFUSE_CEILING);
    lrc_report_fields_t fields;
    fields            = '0;
    fields.event_code = code;
    fields.seq        = seq;
    fields.sram       = SramWidth'(sram);
    if (code == LRC_EV_REFUSED || code == LRC_EV_SOFT_REFUSED) fields.reason = reason;
    return fields;
  endfunction

  // A result handed over by the analyser
  function void take_result(bira_result_t result);
    last = result;
    to_request.delete();
    if (result.unrepairable) begin
      verdict = LRC_VERDICT_UNREPAIRABLE;
      unrepaired[result.sram] = 1'b1;
      reports.push_back(report(LRC_EV_UNREPAIRABLE, result.sram));
      return;
    end
    if (result.row_en == '0 && result.col_en == '0) begin
      verdict = LRC_VERDICT_NO_FAIL;
      return;
    end
    verdict = LRC_VERDICT_REPAIR;
    for (int k = 0; k < SparesPerKind; k++) begin
      if (result.row_en[k]) to_request.push_back(make_repair(result.sram, REPAIR_ROW, k,
                                                             result.row[k]));
    end
    for (int k = 0; k < SparesPerKind; k++) begin
      if (result.col_en[k]) to_request.push_back(make_repair(result.sram, REPAIR_COL, k,
                                                             {2'b00, result.col[k]}));
    end
    if (soft_enable) enter_soft(result.sram);
  endfunction

  function int unsigned free_entries();
    return LrcEntries - entries_used();
  endfunction

  // Soft repair: every chosen spare entered at once, or none when the free
  // entries do not hold them all
  function void enter_soft(int unsigned sram);
    if (free_entries() < to_request.size()) begin
      no_entry         = 1'b1;
      unrepaired[sram] = 1'b1;
      reports.push_back(report(LRC_EV_NO_ENTRY, sram));
      to_request.delete();
      return;
    end
    while (to_request.size() != 0) begin
      int entry;
      entry         = lowest_free();
      state[entry]  = ENTRY_SOFT_QUEUED;
      repair[entry] = to_request.pop_front();
    end
  endfunction

  function int lowest_soft_queued();
    foreach (state[i]) if (state[i] == ENTRY_SOFT_QUEUED) return i;
    return -1;
  endfunction

  // Next request of the current result, with its entry reserved; 0 when none
  function bit next_request(output repair_t value, output logic [7:0] number);
    while (to_request.size() != 0) begin
      value = to_request.pop_front();
      reserved = lowest_free();
      if (reserved < 0) begin
        no_entry = 1'b1;
        unrepaired[value.sram] = 1'b1;
        reports.push_back(report(LRC_EV_NO_ENTRY, value.sram));
        continue;
      end
      state[reserved]  = ENTRY_RESERVED;
      repair[reserved] = value;
      number           = seq;
      return 1'b1;
    end
    reserved = lowest_soft_queued();
    if (reserved < 0) return 1'b0;
    state[reserved] = ENTRY_SOFT_REQUESTED;
    value           = repair[reserved];
    number          = seq;
    return 1'b1;
  endfunction

  function void granted();
    state[reserved] = ENTRY_GRANTED;
    reserved        = -1;
    seq++;
  endfunction

  function void refused(refuse_reason_e reason);
    if (state[reserved] == ENTRY_SOFT_REQUESTED) begin
      reports.push_back(report(LRC_EV_SOFT_REFUSED, repair[reserved].sram, reason));
      state[reserved] = ENTRY_SOFT_REFUSED;
      reserved        = -1;
      seq++;
      return;
    end
    unrepaired[repair[reserved].sram] = 1'b1;
    reports.push_back(report(LRC_EV_REFUSED, repair[reserved].sram, reason));
    state[reserved]  = ENTRY_FREE;
    repair[reserved] = '0;
    reserved         = -1;
    seq++;
  endfunction

  function void clear_sticky();
    unrepaired = '0;
    no_entry   = 1'b0;
  endfunction

  // ==========================================================================
  // Register and chain values
  // ==========================================================================

  function logic [31:0] entry_word(int unsigned index);
    if (state[index] == ENTRY_FREE) return '0;
    return {11'b0, 3'(state[index]), 18'(repair[index])};
  endfunction

  function logic [31:0] last_word();
    logic [31:0] word;
    word = '0;
    if (verdict == LRC_VERDICT_NONE) return word;
    word[5:0]   = last.sram;
    word[7:6]   = 2'(verdict);
    word[9:8]   = last.row_en;
    word[11:10] = last.col_en;
    return word;
  endfunction

  // LRC_STATUS of a quiet cache: no result held, no request, chain loaded
  function logic [31:0] quiet_status();
    lrc_status_t status;
    status              = '0;
    status.boot_done    = boot_done;
    status.chain_loaded = 1'b1;
    status.seq          = seq;
    status.entries      = 6'(entries_used());
    status.no_entry     = no_entry;
    status.repair_ready = boot_done;
    return status;
  endfunction

  static function bit applied(lrc_entry_state_e value);
    return value != ENTRY_FREE && value != ENTRY_RESERVED;
  endfunction

  // Word that a chain load writes into the wrapper of an SRAM
  function repair_word_t chain_word(int unsigned sram);
    repair_word_t word;
    bit           row_set[SparesPerKind];
    bit           col_set[SparesPerKind];
    word = '0;
    foreach (row_set[k]) begin
      row_set[k] = 1'b0;
      col_set[k] = 1'b0;
    end
    foreach (state[i]) begin
      int unsigned k;
      if (!applied(state[i])) continue;
      if (repair[i].sram != SramWidth'(sram)) continue;
      k = repair[i].spare;
      if (repair[i].kind == REPAIR_ROW && !row_set[k]) begin
        row_set[k] = 1'b1;
        if (k == 0) begin
          word.row0_en = 1'b1;
          word.row0    = repair[i].address;
        end else begin
          word.row1_en = 1'b1;
          word.row1    = repair[i].address;
        end
      end
      if (repair[i].kind == REPAIR_COL && !col_set[k]) begin
        col_set[k] = 1'b1;
        if (k == 0) begin
          word.col0_en = 1'b1;
          word.col0    = repair[i].address[PhysColWidth-1:0];
        end else begin
          word.col1_en = 1'b1;
          word.col1    = repair[i].address[PhysColWidth-1:0];
        end
      end
    end
    return word;
  endfunction

  function string entries_text();
    string text;
    text = "";
    foreach (state[i]) begin
      if (state[i] == ENTRY_FREE) continue;
      text = {text, $sformatf(" [%0d] %s %05h", i, state[i].name(), repair[i])};
    end
    return (text == "") ? " none" : text;
  endfunction

endclass

// ============================================================================
// Path model that also takes the caches' reports
// ============================================================================

// Reports come without a command and are queued without a reservation, so
// the scheduler may drop them when the completion queue is nearly full. With
// drops allowed, a report may match any expected report of its cluster, and
// the ones never seen are counted as dropped.
class hw_ref_repair_path extends hw_ref_path;

  lrc_report_fields_t expected_reports[int unsigned][$];
  bit                 drops_allowed;
  int unsigned        reports_seen;
  int unsigned        reports_bad;

  function new(int unsigned mesh_x, int unsigned mesh_y);
    super.new(mesh_x, mesh_y);
    drops_allowed = 1'b0;
    reports_seen  = 0;
    reports_bad   = 0;
  endfunction

  function void reset();
    super.reset();
    expected_reports.delete();
    reports_seen = 0;
    reports_bad  = 0;
  endfunction

  function void expect_report(int unsigned cluster, lrc_report_fields_t fields);
    expected_reports[cluster].push_back(fields);
  endfunction

  function int unsigned reports_open();
    int unsigned count;
    count = 0;
    foreach (expected_reports[c]) count += expected_reports[c].size();
    return count;
  endfunction

  // Reports never seen are written off as dropped
  function int unsigned write_off_reports();
    int unsigned count;
    count = reports_open();
    expected_reports.delete();
    return count;
  endfunction

  static function string report_text(lrc_report_fields_t fields);
    return $sformatf("%s seq %02h sram %0d reason %0d", lrc_event_e'(fields.event_code),
                     fields.seq, fields.sram, fields.reason);
  endfunction

  function string check_entry(cq_entry_t entry, longint unsigned cycle);
    lrc_report_fields_t seen;
    int                 found;
    int unsigned        cluster;
    if (entry.mtype != MSG_LRC_REPORT) return super.check_entry(entry, cycle);

    entries_checked++;
    reports_seen++;
    seen    = lrc_report_fields_t'(entry.fields);
    cluster = entry.cluster;
    found   = -1;
    if (entry.tag == '0 && expected_reports.exists(cluster)) begin
      for (int i = 0; i < expected_reports[cluster].size(); i++) begin
        if (expected_reports[cluster][i] == seen) begin
          found = i;
          break;
        end
        if (!drops_allowed) break;
      end
    end
    if (found < 0) begin
      reports_bad++;
      unexpected++;
      return $sformatf("c%0d LRC_REPORT tag %02h %s not expected, next expected %s", cluster,
                       entry.tag, report_text(seen),
                       (expected_reports.exists(cluster) && expected_reports[cluster].size() != 0) ?
                       report_text(expected_reports[cluster][0]) : "none");
    end
    expected_reports[cluster].delete(found);
    return "";
  endfunction

endclass
