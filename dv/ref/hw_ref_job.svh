// ============================================================================
// hw_ref_job.svh  Test jobs of the pattern DMA: descriptors, ends and log
// ============================================================================

localparam int unsigned JobDescWords    = DescBytes / 4;
localparam int unsigned JobLogWords     = LogRecordBytes / 4;
localparam int unsigned JobSlotSlices   = SlotBytes / 8;
localparam int unsigned JobStatusOffset = 16;
localparam int unsigned JobMaxFailing   = 65535;

// Ways of writing a descriptor, one well-formed and the malformed kinds
typedef enum int unsigned {
  JOB_FORM_GOOD,
  JOB_FORM_MISALIGNED,
  JOB_FORM_LENGTH,
  JOB_FORM_PAST_END,
  JOB_FORM_NO_PATTERNS,
  JOB_FORM_SETUP_BITS,
  JOB_FORM_CTRL_LOW_BITS,
  JOB_FORM_CTRL_HIGH_BITS,
  JOB_FORM_NO_COST
} job_form_e;

// Results that a job's end can show
typedef enum int unsigned {
  JOB_END_WHOLE,
  JOB_END_PREFIX,
  JOB_END_NONE
} job_end_e;

// One miscompare record, as the DMA writes it
typedef struct packed {
  logic [31:0] word3;
  logic [31:0] word2;
  logic [31:0] word1;
  logic [31:0] word0;
} job_log_words_t;

// ============================================================================
// Answers reserved per packet
// ============================================================================

// Most results that one SCAN_DATA packet of 8 slices can cause at chain
// length L
function automatic int unsigned job_answer_bound(int unsigned length);
  int unsigned answers;
  answers = 1 + (JobSlotSlices - 1) / length;
  return (answers > SlicesPerPacket) ? SlicesPerPacket : answers;
endfunction

// Answers that packet k of a job gives the scheduler, 0 the SCAN_SETUP.
// A chain of 8 cells or more gets the count of windows 1 to N that end in
// the packet's slices, found here by walking the windows. Shorter chains
// keep the bound.
function automatic int unsigned job_packet_answers(int unsigned length, int unsigned patterns,
                                                   int unsigned packet);
  int unsigned     first;
  int unsigned     after;
  int unsigned     found;
  longint unsigned window_end;
  if (packet == 0) return 1;
  if (length < JobSlotSlices) return job_answer_bound(length);
  first = (packet - 1) * JobSlotSlices;
  after = first + JobSlotSlices;
  if (after > (patterns + 1) * length) after = (patterns + 1) * length;
  found = 0;
  for (int unsigned window = first / length; window <= patterns; window++) begin
    window_end = longint'(window + 1) * length - 1;
    if (window_end >= after) break;
    if (window >= 1 && window_end >= first) found++;
  end
  return found;
endfunction

// ============================================================================
// One job
// ============================================================================

class hw_ref_job;

  int unsigned     cluster;
  int unsigned     index;
  logic [31:0]     desc_addr;
  logic [31:0]     data_addr;
  job_form_e       form;
  pdma_desc_t      desc;
  logic [31:0]     words[JobDescWords];
  hw_ref_scan      run;
  int unsigned     length;
  int unsigned     patterns;
  string           name;

  // Expected end
  status_e         want_status;
  job_cause_e      want_cause;
  job_end_e        want_end;
  int unsigned     max_results;
  bit              status_write_fails;
  bit              log_unchecked;

  // End as read from memory
  int unsigned     results;
  int unsigned     failing;

  function new(int unsigned cluster, int unsigned index, logic [31:0] desc_addr,
               logic [31:0] data_addr, int unsigned length, int unsigned patterns,
               int unsigned cost, bit irq, bit stop);
    this.cluster   = cluster;
    this.index     = index;
    this.desc_addr = desc_addr;
    this.data_addr = data_addr;
    this.length    = length;
    this.patterns  = patterns;
    form           = JOB_FORM_GOOD;
    name           = $sformatf("c%0d job %0d", cluster, index);
    run            = new(length, patterns, TagWidth'(index), '0, '0);
    run.fill_random(85);

    desc                 = '0;
    desc.addr            = data_addr;
    desc.length          = 32'(8 * (patterns + 1) * length);
    desc.setup.length_m1 = ChainLengthWidth'(length - 1);
    desc.setup.patterns  = PatternWidth'(patterns);
    desc.ctrl.cost       = JobCostWidth'(cost);
    desc.ctrl.irq        = irq;
    desc.ctrl.stop       = stop;

    want_status        = STATUS_OK;
    want_cause         = JOB_CAUSE_NONE;
    want_end           = JOB_END_WHOLE;
    max_results        = patterns;
    status_write_fails = 1'b0;
    log_unchecked      = 1'b0;
  endfunction

  function int unsigned slices();
    return (patterns + 1) * length;
  endfunction

  function int unsigned data_bytes();
    return 8 * slices();
  endfunction

  function int unsigned data_packets();
    return (slices() + JobSlotSlices - 1) / JobSlotSlices;
  endfunction

  function logic [63:0] slice_word(int unsigned slice);
    return 64'(run.slice(slice));
  endfunction

  // ==========================================================================
  // Failures
  // ==========================================================================

  // A wrong expected bit that compares, as a faulty die shows it
  function void flip_expected(int unsigned pattern, int unsigned chain, int unsigned position);
    run.expected[pattern][position][chain] = !run.expected[pattern][position][chain];
    run.mask[pattern][position][chain]     = 1'b1;
  endfunction

  // Every compared bit of a pattern fails
  function void fail_pattern(int unsigned pattern);
    for (int unsigned position = 0; position < length; position++) begin
      run.expected[pattern][position] = ~run.expected[pattern][position];
    end
    run.mask[pattern][0][0] = 1'b1;
  endfunction

  // Mirror of a capture fault planted in the chain model
  function void capture_fault(int unsigned pattern, int unsigned chain, int unsigned position);
    run.plant_fault(pattern, chain, position);
    run.set_compare(pattern, chain, position, 1'b1);
  endfunction

  // ==========================================================================
  // Descriptor
  // ==========================================================================

  function void malform(job_form_e kind);
    form = kind;
    case (kind)
      JOB_FORM_MISALIGNED:     desc.addr = data_addr + 32'(8 * $urandom_range(7, 1));
      JOB_FORM_LENGTH:         desc.length = desc.length + 32'(8 * $urandom_range(8, 1));
      JOB_FORM_PAST_END:       desc.addr = 32'hFFFF_FFC0;
      JOB_FORM_NO_PATTERNS: begin
        desc.setup.patterns = '0;
        desc.length         = 32'(8 * length);
      end
      JOB_FORM_SETUP_BITS:     desc.setup.zero = 5'($urandom_range(31, 1));
      JOB_FORM_CTRL_LOW_BITS:  desc.ctrl.zero_low = 4'($urandom_range(15, 1));
      JOB_FORM_CTRL_HIGH_BITS: desc.ctrl.zero_high = 14'(1 << $urandom_range(13, 0));
      JOB_FORM_NO_COST:        desc.ctrl.cost = '0;
      default: ;
    endcase
    if (kind != JOB_FORM_GOOD) expect_error(JOB_CAUSE_MALFORMED, JOB_END_NONE);
    name = $sformatf("%s (%s)", name, kind.name());
  endfunction

  function void expect_error(job_cause_e cause, job_end_e end_kind, int unsigned bound = 0);
    want_status = STATUS_ERROR;
    want_cause  = cause;
    want_end    = end_kind;
    max_results = (end_kind == JOB_END_PREFIX) ? bound : 0;
  endfunction

  // Fenced before admission (no result) or while it runs (a prefix)
  function void expect_fenced(bit while_running);
    want_status = STATUS_FENCED;
    want_cause  = JOB_CAUSE_NONE;
    want_end    = while_running ? JOB_END_PREFIX : JOB_END_NONE;
    max_results = while_running ? patterns : 0;
  endfunction

  // Expected results and the memory image, once the failures are planted.
  // Word 4 starts with its done bit clear, so an end is never read early.
  function void prepare();
    run.compute_results();
    words[0] = desc.addr;
    words[1] = desc.length;
    words[2] = desc.setup;
    words[3] = desc.ctrl;
    words[4] = $urandom & ~32'h0000_0080;
    words[5] = $urandom;
    words[6] = $urandom;
    words[7] = $urandom;
    if (want_status == STATUS_OK && run.fail_patterns != 0) want_status = STATUS_FAIL;
  endfunction

  // Packet k as the DMA offers it: length, answers and last flag
  function pdma_pkt_t packet_info(int unsigned packet);
    pdma_pkt_t   info;
    int unsigned slices_left;
    slices_left  = (packet == 0) ? 0 : slices() - (packet - 1) * JobSlotSlices;
    info.len     = LengthWidth'(((slices_left > JobSlotSlices) ? JobSlotSlices : slices_left) + 1);
    info.answers = 4'(job_packet_answers(length, patterns, packet));
    info.last    = (packet == data_packets());
    return info;
  endfunction

  // Entries reserved for the data packets by the exact count and by the
  // bound alone
  function int unsigned answers_exact();
    int unsigned total;
    total = 0;
    for (int unsigned packet = 1; packet <= data_packets(); packet++) begin
      total += job_packet_answers(length, patterns, packet);
    end
    return total;
  endfunction

  function int unsigned answers_bound();
    return data_packets() * job_answer_bound(length);
  endfunction

  // Results that packets before data slot k can cause
  function int unsigned results_before_slot(int unsigned slot);
    int unsigned found;
    found = 0;
    for (int unsigned window = 1; window <= patterns; window++) begin
      if ((window + 1) * length <= slot * JobSlotSlices) found++;
    end
    return found;
  endfunction

  function int unsigned failing_in_prefix(int unsigned count);
    int unsigned found;
    found = 0;
    for (int unsigned p = 0; p < count && p < patterns; p++) begin
      if (run.results[p].fail) found++;
    end
    return found;
  endfunction

  // ==========================================================================
  // End
  // ==========================================================================

  // Words 0 to 7 as read from memory, an empty string when they match
  function string check_end(logic [31:0] image[JobDescWords]);
    pdma_desc_status_t status;
    int unsigned       want_failing;
    for (int w = 0; w < int'(JobDescWords); w++) begin
      if ((w < 4 || w > 5 || status_write_fails) && image[w] !== words[w]) begin
        return $sformatf("%s: word %0d is %08h, written %08h", name, w, image[w], words[w]);
      end
    end
    if (status_write_fails) return "";
    status  = pdma_desc_status_t'(image[4]);
    results = image[5];
    failing = status.failing;
    if (!status.done || status.zero != '0) begin
      return $sformatf("%s: status word %08h, done clear or bits [6:3] set", name, image[4]);
    end
    if (status.status != want_status || status.cause != want_cause) begin
      return $sformatf("%s: ended %s cause %0d, want %s cause %0d", name, status.status.name(),
                       status.cause, want_status.name(), want_cause);
    end
    case (want_end)
      JOB_END_WHOLE: begin
        want_failing = (run.fail_patterns > JobMaxFailing) ? JobMaxFailing : run.fail_patterns;
        if (results != patterns || failing != want_failing) begin
          return $sformatf("%s: %0d results, %0d failing, want %0d and %0d", name, results,
                           failing, patterns, want_failing);
        end
      end
      JOB_END_PREFIX: begin
        if (results > max_results || failing != failing_in_prefix(results)) begin
          return $sformatf("%s: %0d results, %0d failing, want at most %0d results and %0d failing among them",
                           name, results, failing, max_results, failing_in_prefix(results));
        end
      end
      default: begin
        if (results != 0 || failing != 0) begin
          return $sformatf("%s: %0d results, %0d failing, want none", name, results, failing);
        end
      end
    endcase
    return "";
  endfunction

  // Records of the failing results that the job received, in order
  function void log_records(ref job_log_words_t records[$]);
    pdma_log_t record;
    for (int unsigned p = 0; p < results && p < patterns; p++) begin
      if (!run.results[p].fail) continue;
      record           = '0;
      record.cluster   = ClusterWidth'(cluster);
      record.index     = RingIndexWidth'(index);
      record.pattern   = PatternWidth'(p);
      record.fail_bits = run.results[p].fail_bits;
      record.addr      = desc.addr;
      records.push_back(job_log_words_t'(record));
    end
  endfunction

  // Cells of every chain after a whole run: the stimulus of window N
  function scan_column_t final_cell(int unsigned position);
    return run.filler_stimulus[position];
  endfunction

endclass

// ============================================================================
// Log scoreboard
// ============================================================================

class hw_ref_job_log;

  logic [31:0]    base;
  int unsigned    size;
  int unsigned    head;
  int unsigned    tail;
  longint unsigned seq_next;
  int unsigned    dropped;
  job_log_words_t expected[MaxClusters][$];
  int unsigned    records_checked;

  function new();
    seq_next        = 0;
    records_checked = 0;
    dropped         = 0;
    program_ring(32'h0, 2);
  endfunction

  // A write of LOG_SIZE sets head and tail to zero
  function void program_ring(logic [31:0] ring_base, int unsigned records);
    base = ring_base;
    size = records;
    head = 0;
    tail = 0;
  endfunction

  function logic [31:0] record_addr(int unsigned slot);
    return base + 32'(LogRecordBytes * slot);
  endfunction

  // The failing results of a job whose end has been read
  function void add_job(hw_ref_job job);
    job.log_records(expected[job.cluster]);
  endfunction

  function int unsigned outstanding();
    int unsigned count;
    count = 0;
    foreach (expected[c]) count += expected[c].size();
    return count;
  endfunction

  // Records found between the head and the tail, oldest first, with the
  // records dropped meanwhile. Drops can be placed only when a single
  // cluster failed, so the caller keeps to one cluster then. The first
  // problem is returned, and the model moves past every record either way.
  function string check_records(job_log_words_t found[$], int unsigned dropped_now,
                                int unsigned new_tail);
    pdma_log_t   got;
    pdma_log_t   want;
    int unsigned clusters_failing;
    int unsigned total;
    string       problem;
    problem          = "";
    clusters_failing = 0;
    foreach (expected[c]) if (expected[c].size() != 0) clusters_failing++;
    total = outstanding();
    if (dropped_now != 0 && clusters_failing > 1) problem = "drops with more than one cluster failing";
    if (found.size() + dropped_now != total) begin
      problem = $sformatf("%0d records and %0d dropped, %0d failing results expected",
                          found.size(), dropped_now, total);
    end
    if (new_tail != (tail + found.size()) % size) begin
      problem = $sformatf("LOG_TAIL %0d after %0d records from %0d in a ring of %0d", new_tail,
                          found.size(), tail, size);
    end
    foreach (found[i]) begin
      got = pdma_log_t'(found[i]);
      if (32'(got.cluster) >= MaxClusters || expected[got.cluster].size() == 0) begin
        if (problem == "") begin
          problem = $sformatf("record %0d: no failing result of cluster %0d expected, %032h", i,
                              got.cluster, found[i]);
        end
      end else begin
        want            = pdma_log_t'(expected[got.cluster].pop_front());
        want.seq_number = 32'(seq_next);
        if (got != want && problem == "") begin
          problem = $sformatf("record %0d: %032h, want %032h (seq, addr, bits, pattern, index, cluster)",
                              i, found[i], job_log_words_t'(want));
        end
      end
      seq_next++;
      records_checked++;
    end
    foreach (expected[c]) expected[c].delete();
    seq_next += dropped_now;
    dropped += dropped_now;
    tail = new_tail;
    return problem;
  endfunction

  // Failing results that were seen but whose records are not checked
  function void skip(int unsigned count);
    seq_next += count;
  endfunction

endclass

// ============================================================================
// Host packet that ends a cluster's unfinished scan run
// ============================================================================

// A SCAN_SETUP with no patterns ends a run in progress and starts none. It
// is answered by a COMPL with status ERROR in the completion queue.
function automatic logic [PayloadWidth-1:0] job_end_run_head(int unsigned cluster,
                                                             int unsigned mesh_x,
                                                             logic [TagWidth-1:0] tag);
  head_t              head;
  scan_setup_fields_t fields;
  fields           = '0;
  fields.length_m1 = '0;
  fields.patterns  = '0;
  head             = '0;
  head.dst.x       = CoordWidth'(cluster % mesh_x);
  head.dst.y       = CoordWidth'(cluster / mesh_x);
  head.dst.port    = EP_CLUSTER;
  head.src.port    = EP_CTRL;
  head.mtype       = MSG_SCAN_SETUP;
  head.len         = LengthWidth'(1);
  head.tag         = tag;
  head.fields      = fields;
  return head;
endfunction
