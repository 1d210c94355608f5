// ============================================================================
// hw_ref_scan.svh  Scan scoreboard and packet builder
// ============================================================================

// One cell position of all 16 chains
typedef logic [NumChains-1:0] scan_column_t;

localparam int unsigned ScanLogEntries = 8;
localparam int unsigned ScanMaxFailBits = (1 << FailCountWidth) - 1;

// Capture function of the chain model. Position i of chain k loads
// ~s[k][i] ^ (s[k+1][i] & s[k][i+1]), chain and position indices wrapping.
function automatic scan_column_t scan_capture_cell(ref scan_column_t state[],
                                                   input int unsigned position,
                                                   input int unsigned length);
  scan_column_t here;
  scan_column_t next_cell;
  scan_column_t next_chain;
  here       = state[position];
  next_cell  = state[(position + 1 == length) ? 0 : position + 1];
  next_chain = {here[0], here[NumChains-1:1]};
  return ~here ^ (next_chain & next_cell);
endfunction

// One SCAN packet as flit payloads, head first
class hw_scan_packet;
  logic [PayloadWidth-1:0] flits[$];
  int unsigned             first_slice;
  int unsigned             slices;
  int unsigned             results;
  int                      last_pattern = -1;
  bit                      ends_window;
  bit                      expect_error;

  // The credit rides in a SCAN_RESULT only when the packet's last slice ends
  // a window. A packet whose last result came from an earlier slice is
  // credited by a release.
  function bit credit_in_result();
    return ends_window && !expect_error;
  endfunction
endclass

// Log entry as read from SCAN_LOG[i]
typedef struct packed {
  logic [31:0] word0;
  logic [31:0] word1;
} scan_log_t;

class hw_ref_scan;

  int unsigned length;
  int unsigned patterns;
  logic [TagWidth-1:0] tag;
  endpoint_t dst;
  endpoint_t src;

  // Per pattern and position
  scan_column_t stimulus[][];
  scan_column_t response[][];
  scan_column_t expected[][];
  scan_column_t mask[][];

  // Window 0 compare fields and window N stimulus, all unused by the scan host
  scan_column_t filler_expected[];
  scan_column_t filler_mask[];
  scan_column_t filler_stimulus[];

  // Expected answers
  scan_result_fields_t results[];
  hw_scan_packet       result_packet[];
  scan_log_t           log_entries[$];
  int unsigned         fail_patterns;
  int unsigned         next_result;
  int unsigned         expected_results;

  function new(int unsigned chain_length, int unsigned pattern_count,
               logic [TagWidth-1:0] run_tag, endpoint_t cluster, endpoint_t controller);
    length   = chain_length;
    patterns = pattern_count;
    tag      = run_tag;
    dst      = cluster;
    src      = controller;
    stimulus = new[patterns];
    response = new[patterns];
    expected = new[patterns];
    mask     = new[patterns];
    foreach (stimulus[p]) begin
      stimulus[p] = new[length];
      response[p] = new[length];
      expected[p] = new[length];
      mask[p]     = new[length];
    end
    filler_expected = new[length];
    filler_mask     = new[length];
    filler_stimulus = new[length];
    results          = new[patterns];
    result_packet    = new[patterns];
    next_result      = 0;
    expected_results = patterns;
  endfunction

  // A run ended by a new set-up sends only the results of its finished windows
  function void truncate(int unsigned count);
    expected_results = count;
  endfunction

  // Random stimulus; mask_percent of the bits compare
  function void fill_random(int unsigned mask_percent);
    foreach (stimulus[p]) begin
      for (int unsigned position = 0; position < length; position++) begin
        stimulus[p][position] = NumChains'($urandom);
        for (int chain = 0; chain < NumChains; chain++) begin
          mask[p][position][chain] = ($urandom_range(99) < mask_percent);
        end
      end
    end
    for (int unsigned position = 0; position < length; position++) begin
      filler_expected[position] = NumChains'($urandom);
      filler_mask[position]     = NumChains'($urandom);
      filler_stimulus[position] = NumChains'($urandom);
    end
    compute_responses();
  endfunction

  function void compute_responses();
    foreach (stimulus[p]) begin
      for (int unsigned position = 0; position < length; position++) begin
        response[p][position] = scan_capture_cell(stimulus[p], position, length);
        expected[p][position] = response[p][position];
      end
    end
  endfunction

  // Mirror of a fault planted in the chain model: the captured bit is flipped
  function void plant_fault(int unsigned pattern, int unsigned chain, int unsigned position);
    response[pattern][position][chain] = !response[pattern][position][chain];
  endfunction

  function void set_compare(int unsigned pattern, int unsigned chain, int unsigned position,
                            bit compare);
    mask[pattern][position][chain] = compare;
  endfunction

  // ==========================================================================
  // Slices and packets
  // ==========================================================================

  function int unsigned total_slices();
    return (patterns + 1) * length;
  endfunction

  // Slice j of window k loads position L-1-j and unloads the bit of position L-1-j
  function scan_slice_t slice(int unsigned index);
    scan_slice_t result;
    int unsigned window;
    int unsigned position;
    window = index / length;
    position   = length - 1 - (index % length);
    result = '0;
    result.stimulus = (window < patterns) ? stimulus[window][position] : filler_stimulus[position];
    if (window == 0 || window > patterns) begin
      result.expected = filler_expected[position];
      result.mask     = filler_mask[position];
    end else begin
      result.expected = expected[window-1][position];
      result.mask     = mask[window-1][position];
    end
    return result;
  endfunction

  function logic [PayloadWidth-1:0] head_word(msg_type_e mtype, int unsigned flits,
                                              logic [FieldsWidth-1:0] fields);
    head_t head;
    head        = '0;
    head.dst    = dst;
    head.src    = src;
    head.mtype  = mtype;
    head.len    = LengthWidth'(flits);
    head.tag    = tag;
    head.fields = fields;
    return head;
  endfunction

  function hw_scan_packet setup_packet();
    hw_scan_packet      packet;
    scan_setup_fields_t fields;
    packet            = new();
    fields            = '0;
    fields.length_m1  = ChainLengthWidth'(length - 1);
    fields.patterns   = PatternWidth'(patterns);
    packet.flits.push_back(head_word(MSG_SCAN_SETUP, 1, fields));
    packet.first_slice = 0;
    packet.slices      = 0;
    packet.results     = 0;
    return packet;
  endfunction

  // Patterns whose unload window ends inside slices [first, first+count)
  function int unsigned results_between(int unsigned first, int unsigned count);
    int unsigned found;
    found = 0;
    for (int unsigned window = 1; window <= patterns; window++) begin
      int unsigned last;
      last = (window + 1) * length - 1;
      if (last >= first && last < first + count) found++;
    end
    return found;
  endfunction

  // The latest packet built for a slice range owns the results that end in it
  function hw_scan_packet data_packet(int unsigned first, int unsigned count);
    hw_scan_packet packet;
    packet = new();
    packet.flits.push_back(head_word(MSG_SCAN_DATA, count + 1, '0));
    for (int unsigned i = 0; i < count; i++) begin
      packet.flits.push_back(PayloadWidth'(slice(first + i)));
    end
    packet.first_slice = first;
    packet.slices      = count;
    packet.results     = results_between(first, count);
    for (int unsigned window = 1; window <= patterns; window++) begin
      int unsigned last;
      last = (window + 1) * length - 1;
      if (last >= first && last < first + count) begin
        result_packet[window-1] = packet;
        packet.last_pattern     = int'(window) - 1;
        packet.ends_window      = (last == first + count - 1);
      end
    end
    return packet;
  endfunction

  // Whole run, SCAN_DATA packets of min_slices to max_slices slices
  function void build_run(int unsigned min_slices, int unsigned max_slices,
                          ref hw_scan_packet packets[$]);
    int unsigned next;
    packets.push_back(setup_packet());
    next = 0;
    while (next < total_slices()) begin
      int unsigned count;
      count = $urandom_range(max_slices, min_slices);
      if (count > total_slices() - next) count = total_slices() - next;
      packets.push_back(data_packet(next, count));
      next += count;
    end
  endfunction

  // ==========================================================================
  // Expected results
  // ==========================================================================

  // First failing bit in unload order: highest position first, then lowest chain
  function void compute_results();
    log_entries.delete();
    fail_patterns = 0;
    foreach (results[p]) begin
      int unsigned count;
      int          first_position;
      int          first_chain;
      count       = 0;
      first_position  = -1;
      first_chain = -1;
      for (int position = int'(length) - 1; position >= 0; position--) begin
        scan_column_t failing;
        failing = (response[p][position] ^ expected[p][position]) & mask[p][position];
        for (int chain = 0; chain < NumChains; chain++) begin
          if (failing[chain]) begin
            count++;
            if (first_position < 0) begin
              first_position  = position;
              first_chain = chain;
            end
          end
        end
      end
      results[p]           = '0;
      results[p].fail      = (count != 0);
      results[p].fail_bits = FailCountWidth'((count > ScanMaxFailBits) ? ScanMaxFailBits : count);
      results[p].pattern   = PatternWidth'(p);
      if (count != 0) begin
        fail_patterns++;
        if (log_entries.size() < ScanLogEntries) begin
          scan_log_t entry;
          entry.word0 = {1'b0, 11'(first_position), 4'(first_chain), 16'(p)};
          entry.word1 = {20'b0, results[p].fail_bits};
          log_entries.push_back(entry);
        end
      end
    end
    next_result = 0;
  endfunction

  // Result of a pattern as it crosses the link, with packets of
  // packet_slices slices from slice 0. A result whose window ends at the last
  // slice of its packet, or of the run, carries the packet's SCAN credit, and
  // the controller clears the bit before it queues the result.
  function scan_result_fields_t link_result(int unsigned pattern, int unsigned packet_slices);
    scan_result_fields_t fields;
    int unsigned         window_end;
    fields        = results[pattern];
    window_end    = (pattern + 2) * length - 1;
    fields.credit = (pattern + 1 == patterns) || ((window_end + 1) % packet_slices == 0);
    return fields;
  endfunction

  // Set only on the result of a window that ends at its packet's last slice
  function bit result_credit(int unsigned pattern);
    hw_scan_packet packet;
    packet = result_packet[pattern];
    return packet != null && packet.credit_in_result() && packet.last_pattern == int'(pattern);
  endfunction

  function string packet_text(int unsigned pattern);
    hw_scan_packet packet;
    packet = result_packet[pattern];
    if (packet == null) return "";
    return $sformatf(
        " (its packet: slices %0d to %0d, last result pattern %0d, ends window %0b, error %0b)",
        packet.first_slice, packet.first_slice + packet.slices - 1, packet.last_pattern,
        packet.ends_window, packet.expect_error);
  endfunction

  // A result as the scan host sends it (as_sent) carries its packet's credit,
  // and as the controller queues it has the credit field clear
  function msg_t expected_msg(int unsigned pattern, bit as_sent = 1'b0);
    msg_t                msg;
    scan_result_fields_t fields;
    fields        = results[pattern];
    fields.credit = as_sent && result_credit(pattern);
    msg           = '0;
    msg.mtype     = MSG_SCAN_RESULT;
    msg.tag       = tag;
    msg.fields    = fields;
    msg.has_data  = 1'b0;
    return msg;
  endfunction

  // Check the next SCAN_RESULT; an empty string means it matched. Without
  // check_credit the credit field is left to the caller.
  function string check_result(msg_t msg, bit as_sent = 1'b0, bit check_credit = 1'b1);
    msg_t                want;
    scan_result_fields_t got_fields;
    scan_result_fields_t want_fields;
    if (next_result >= expected_results) begin
      return $sformatf("unexpected SCAN_RESULT fields %08h beyond %0d patterns", msg.fields,
                       patterns);
    end
    want = expected_msg(next_result, as_sent);
    next_result++;
    got_fields  = msg.fields;
    want_fields = want.fields;
    if (!check_credit) got_fields.credit = want_fields.credit;
    if (msg.mtype != want.mtype || msg.tag != want.tag || got_fields != want_fields ||
        msg.has_data != 1'b0) begin
      return $sformatf("pattern %0d: got type %02h tag %02h fields %08h, want type %02h tag %02h fields %08h%s",
                       next_result - 1, msg.mtype, msg.tag, msg.fields, want.mtype, want.tag,
                       want.fields, packet_text(next_result - 1));
    end
    return "";
  endfunction

  function bit all_results_seen();
    return next_result == expected_results;
  endfunction

  function scan_log_t log_entry(int unsigned index);
    return (index < log_entries.size()) ? log_entries[index] : '0;
  endfunction

endclass
