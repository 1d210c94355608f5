// ============================================================================
// hw_ref_allowance.svh  Answer allowance of one cluster, slot by slot
// ============================================================================

localparam int unsigned AllowanceLimit    = 128;
localparam int unsigned AllowanceQuarters = 4;

// Next packet of a job: its SCAN_SETUP, a SCAN_DATA packet by number from
// 0, or a SCAN_DATA packet whose number is not known
localparam int AllowanceSetup  = -1;
localparam int AllowanceNumber = -2;

// Answer entries that SCAN_DATA packet `number` of a job reserves. Below 8
// cells every packet gives the bound. From 8 cells on a packet gives 1 when
// it carries the last slice of a window k of 1 to N, and window k ends at
// slice (k + 1) * L - 1.
function automatic int unsigned allowance_entries(int unsigned cells, int unsigned patterns,
                                                  int unsigned number);
  longint unsigned slices;
  longint unsigned first;
  longint unsigned last;
  longint unsigned window;
  if (cells < 8) return 1 + 7 / cells;
  slices = longint'(patterns + 1) * cells;
  first  = 8 * longint'(number);
  if (first >= slices) return 0;
  last   = (first + 8 <= slices) ? first + 7 : slices - 1;
  window = first / cells;
  return (window >= 1 && window <= patterns && (window + 1) * cells - 1 <= last) ? 1 : 0;
endfunction

// ============================================================================
// Tracker
// ============================================================================

// The allowance is kept as the set of values that the slots seen so far
// allow, so a tracker that joins a job in mid-run starts with every value
// and narrows them slot by slot. Each slot's S is given as two values that
// are equal unless a SLOT_CTRL write makes the cycle of its placement
// uncertain, and then both are followed.
class hw_ref_allowance;

  int unsigned cells;
  int unsigned patterns;
  int          packet;
  bit          candidate[AllowanceLimit+1];

  function new(int unsigned cells, int unsigned patterns);
    this.cells    = cells;
    this.patterns = patterns;
    lose();
  endfunction

  // Admission: cleared, with the SCAN_SETUP next
  function void admit();
    foreach (candidate[v]) candidate[v] = (v == 0);
    packet = AllowanceSetup;
  endfunction

  // Any value, with a data packet of unknown number next
  function void lose();
    foreach (candidate[v]) candidate[v] = 1'b1;
    packet = AllowanceNumber;
  endfunction

  function int unsigned candidates();
    int unsigned count;
    count = 0;
    foreach (candidate[v]) count += candidate[v];
    return count;
  endfunction

  function bit pinned();
    return candidates() == 1;
  endfunction

  // Lowest value left
  function int unsigned value();
    foreach (candidate[v]) if (candidate[v]) return v;
    return 0;
  endfunction

  function string text();
    if (candidates() == 0) return "none";
    if (pinned()) return $sformatf("%0d", value());
    return $sformatf("%0d values from %0d", candidates(), value());
  endfunction

  // Entries of the next packet, lowest and highest possible
  function void next_entries(output int unsigned low, output int unsigned high);
    if (packet == AllowanceSetup) begin
      low  = 1;
      high = 1;
    end else if (packet >= 0) begin
      low  = allowance_entries(cells, patterns, packet);
      high = low;
    end else begin
      low  = (cells < 8) ? allowance_entries(cells, patterns, 0) : 0;
      high = (cells < 8) ? low : 1;
    end
  endfunction

  // Whether the next packet goes in a slot of the given S: 1 for every
  // value left, 0 for none, -1 when they differ
  function int predict(int unsigned first_s, int unsigned second_s);
    int unsigned low;
    int unsigned high;
    int unsigned s;
    bit          some_sent;
    bit          some_held;
    next_entries(low, high);
    some_sent = 1'b0;
    some_held = 1'b0;
    foreach (candidate[v]) begin
      if (!candidate[v]) continue;
      for (int k = 0; k < 2; k++) begin
        s = (k == 0) ? first_s : second_s;
        for (int unsigned q = low; q <= high; q++) begin
          if (q == 0 || v + s >= AllowanceQuarters * q) some_sent = 1'b1;
          else some_held = 1'b1;
        end
      end
    end
    if (some_sent && !some_held) return 1;
    if (some_held && !some_sent) return 0;
    return -1;
  endfunction

  // One slot as seen: a packet sent, or a held slot. A held slot adds S only
  // while the packet is beyond the allowance. With judged low a slot may
  // also be held for want of a credit or answer room, with the allowance
  // left as it was. Returns 0 when no value left explains the slot, and the
  // tracker then starts again from every value.
  function bit observe(int unsigned first_s, int unsigned second_s, bit sent, bit judged);
    bit          next[AllowanceLimit+1];
    int unsigned low;
    int unsigned high;
    int unsigned s;
    int unsigned after;
    bit          covered;
    bit          any;
    next_entries(low, high);
    foreach (next[v]) next[v] = 1'b0;
    any = 1'b0;
    foreach (candidate[v]) begin
      if (!candidate[v]) continue;
      for (int k = 0; k < 2; k++) begin
        s = (k == 0) ? first_s : second_s;
        for (int unsigned q = low; q <= high; q++) begin
          covered = (q == 0 || v + s >= AllowanceQuarters * q);
          if (sent && covered) after = v + s - AllowanceQuarters * q;
          else if (!sent && !covered) after = v + s;
          else if (!sent && !judged) after = v;
          else continue;
          if (after > AllowanceLimit) after = AllowanceLimit;
          next[after] = 1'b1;
          any         = 1'b1;
        end
      end
    end

    // The packet that comes next
    if (sent && packet == AllowanceSetup) packet = 0;
    else if (sent && packet >= 0) packet++;
    if (!any) begin
      foreach (candidate[v]) candidate[v] = 1'b1;
      return 1'b0;
    end
    candidate = next;
    return 1'b1;
  endfunction

endclass
