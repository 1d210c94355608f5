// ============================================================================
// tb_share_allowance.svh  Answer allowance in the answer room windows
// ============================================================================

// ============================================================================
// Allowance rule
// ============================================================================

// Allowance ceiling in quarter entries, and quarters in one answer entry
localparam int unsigned AllowanceCeiling = 128;
localparam int unsigned QuartersPerEntry = 4;

// Packets that the controller NI can hold between hand-over and the link
localparam int unsigned HandedPackets = 2;

// SLOT_IDLE and the monitor's launches off the grid, read at each end of
// the window, with the cycles at which each read started and ended
int unsigned     idle_open;
int unsigned     idle_close;
longint unsigned idle_open_start;
longint unsigned idle_close_done;
longint unsigned off_grid_open;
longint unsigned off_grid_close;

// Entries that each SCAN_DATA packet of a run reserves. Chains of 8 cells or
// more give 0 or 1 from packet to packet, and 0 is returned for them.
function automatic int unsigned packet_entries(int unsigned cells);
  return (cells >= 8) ? 0 : 1 + 7 / cells;
endfunction

task automatic read_held(output int unsigned count);
  logic [31:0] value;
  host_read(HOST_APB, REG_SLOT_IDLE, value, "SLOT_IDLE");
  count = value[15:0];
  check(value[31:16] == '0, $sformatf("SLOT_IDLE %08h, bits [31:16] not zero", value));
  check(value[15:0] != 16'hFFFF, "SLOT_IDLE saturated");
endtask

// Called just before the first link sample of the window
task automatic allowance_window_open();
  idle_open_start = cycle;
  off_grid_open   = u_link.off_grid;
  read_held(idle_open);
endtask

// Called just after the last link sample of the window
task automatic allowance_window_close();
  read_held(idle_close);
  off_grid_close  = u_link.off_grid;
  idle_close_done = cycle;
endtask

// ============================================================================
// SCAN_DATA packets and held slots against the allowance
// ============================================================================

// Each slot of a cluster adds S quarter entries and each packet takes 4k, so
// over a whole number of rounds a backlogged cluster of weight w sends
// rounds * w * S / 4k packets. The allowance at either end of the window
// lies between 0 and the ceiling, which bounds the difference by
// 128 / 4k packets, and one more covers a packet taken on one side of an
// edge and counted on the link on the other. A slip can take one slot out
// of the window, so every launch off the grid widens the bound by one. A
// cluster whose own answer room can bind (room_can_bind) may send fewer,
// so its count is held only against the ceiling, and the held slots then
// only against their floor.
task automatic check_allowance(input int unsigned cells, input link_sample_t first,
                               input link_sample_t last);
  int unsigned     entries;
  int unsigned     quarters;
  int unsigned     weight;
  longint unsigned cycles;
  longint unsigned round;
  longint unsigned rounds;
  longint unsigned slots;
  longint unsigned seen;
  longint unsigned sent;
  longint unsigned slips;
  longint unsigned edges;
  int unsigned     held;
  int unsigned     skew;
  real             per_slot;
  real             expected;
  real             tolerance;
  real             expected_sum;
  real             tolerance_sum;
  real             held_expected;
  real             held_tolerance;
  real             link_held;
  real             link_tolerance;
  real             error;
  bit              judged;
  bit              bound;
  bit              any_bound;
  string           what;

  entries  = packet_entries(cells);
  quarters = QuartersPerEntry * entries;
  cycles   = last.at - first.at;
  round    = longint'(refill_weight_sum) * slot_length;
  rounds   = cycles / round;
  slots    = rounds * refill_weight_sum;
  slips    = off_grid_close - off_grid_open;
  what     = $sformatf("chains of %0d cells, %0d clusters", cells, refill_count);
  check(cycles % round == 0, $sformatf("allowance: window of %0d cycles is not whole rounds of %0d",
                                       cycles, round));

  // Beyond 8 clusters the staging slots bind first and the rule gives no
  // figure, and chains of 8 cells or more never run short of allowance
  judged = refill_count <= RefillMax && entries != 0;
  if (entries == 0) begin
    $display("MEASURE answer allowance not judged, chains of %0d cells give packet counts of 0 or 1, %s",
             cells, what);
    return;
  end

  per_slot      = (quarters <= slot_length) ? 1.0 : real'(slot_length) / real'(quarters);
  expected_sum  = 0.0;
  tolerance_sum = 0.0;
  sent          = 0;
  any_bound     = 1'b0;
  for (int c = 0; c < refill_count; c++) begin
    weight    = refill_weights[c];
    seen      = last.packets[c] - first.packets[c];
    expected  = real'(rounds * weight) * per_slot;
    tolerance = real'(AllowanceCeiling) / real'(quarters) + 1.0 + real'(slips);
    bound     = room_can_bind(cells, weight, slot_length);
    any_bound |= bound;
    error     = real'(seen) - expected;
    if (error < 0.0 && !bound) error = -error;
    expected_sum  += expected;
    tolerance_sum += tolerance;
    sent          += seen;
    if (!judged) begin
      $display("MEASURE answer allowance cluster %0d = %0d SCAN_DATA packets, at most %.1f by the allowance, not judged (staging slots bind), weight %0d, %0d rounds, count %0d, S = %0d, %s",
               c, seen, expected, weight, rounds, entries, slot_length, what);
      continue;
    end
    $display("MEASURE answer allowance cluster %0d = %0d SCAN_DATA packets, expected %.1f within %.1f%s, weight %0d, %0d rounds, count %0d, S = %0d, %s",
             c, seen, expected, tolerance, bound ? " as a ceiling, own answer room can bind" : "",
             weight, rounds, entries, slot_length, what);
    check(error <= tolerance,
          $sformatf("allowance: cluster %0d sent %0d SCAN_DATA packets in %0d rounds, expected %.1f within %.1f%s",
                    c, seen, rounds, expected, tolerance, bound ? " as a ceiling" : ""));
  end

  // Held slots of the window. The reads of SLOT_IDLE lie outside it, and
  // the slots started during them can be held too.
  held  = idle_close - idle_open;
  edges = (first.at - idle_open_start) + (idle_close_done - last.at);
  skew  = int'((edges + slot_length - 1) / slot_length) + 1;
  held_expected  = real'(slots) - expected_sum;
  held_tolerance = tolerance_sum + real'(skew);
  link_held      = real'(slots) - real'(sent);
  link_tolerance = real'(skew + HandedPackets + slips);
  if (!judged) begin
    $display("MEASURE allowance held slots = %0d (SLOT_IDLE %0d to %0d), %0d slots less %0d SCAN_DATA packets, not judged, %s",
             held, idle_open, idle_close, slots, sent, what);
    return;
  end
  $display("MEASURE allowance held slots = %0d (SLOT_IDLE %0d to %0d), expected %.1f within %.1f by the allowance%s, %0d slots less %0d SCAN_DATA packets %.0f within %.0f, %0d launches off the grid, %s",
           held, idle_open, idle_close, held_expected, held_tolerance,
           any_bound ? " as a floor, own answer room can bind" : "", slots, sent, link_held,
           link_tolerance, slips, what);
  error = held_expected - real'(held);
  if (error < 0.0 && !any_bound) error = -error;
  check(error <= held_tolerance,
        $sformatf("allowance: %0d held slots in %0d rounds, expected %.1f within %.1f", held,
                  rounds, held_expected, held_tolerance));
  error = real'(held) - link_held;
  if (error < 0.0) error = -error;
  check(error <= link_tolerance,
        $sformatf("allowance: %0d held slots in %0d rounds, %0d slots carried %0d SCAN_DATA packets",
                  held, rounds, slots, sent));
endtask
