// ============================================================================
// hw_ref_path.svh  Host injection and completion path model
// ============================================================================

// ============================================================================
// Completion entries and injected packets
// ============================================================================

localparam int unsigned PathUnitBits = 8;
localparam int unsigned ScanDataAnswers = 8;
localparam int unsigned CreditFieldWidth = 3;

// One completion queue entry as read through CQ_INFO, CQ_FIELDS and CQ_DATA
typedef struct packed {
  logic [ClusterWidth-1:0] cluster;
  msg_type_e               mtype;
  logic [TagWidth-1:0]     tag;
  logic [FieldsWidth-1:0]  fields;
  logic                    has_data;
  logic [31:0]             data;
} cq_entry_t;

// Expected answer, fields and data compared under their masks
typedef struct packed {
  cq_entry_t   entry;
  logic [31:0] fields_mask;
  logic [31:0] data_mask;
} cq_expect_t;

// CL_STATUS[c]
typedef struct packed {
  logic [19:0]                 zero;
  logic [3:0]                  units;
  logic [CreditFieldWidth-1:0] scan_credits;
  logic [CreditFieldWidth-1:0] ctrl_credits;
  logic                        fenced;
  logic                        pwr_ok;
} cl_status_t;

// INJ_STATUS of one host
typedef struct packed {
  logic [15:0] zero_high;
  logic [7:0]  injected;
  logic [5:0]  zero_low;
  logic        error;
  logic        pending;
} inj_status_t;

class hw_path_packet;
  string                   name;
  logic [PayloadWidth-1:0] flits[$];
  vnet_e                   vnet;
  int unsigned             cluster;
  msg_type_e               mtype;
  logic [TagWidth-1:0]     tag;
  unit_e                   unit;
  int unsigned             max_answers;

  // CTRL commands: every answer in order, the last one final
  cq_expect_t answers[$];
  int unsigned seen;

  // SCAN packets: the run they belong to and the results they cause
  hw_ref_scan  scan;
  int unsigned scan_results;

  bit              committed;
  bit              injected;
  bit              done;
  longint unsigned commit_cycle;
  longint unsigned inject_cycle;
  longint unsigned done_cycle;

  function new(string name);
    this.name    = name;
    seen         = 0;
    scan         = null;
    scan_results = 0;
    committed    = 1'b0;
    injected     = 1'b0;
    done         = 1'b0;
  endfunction

  function int unsigned length();
    return flits.size();
  endfunction

  function bit is_command();
    return vnet == VNET_CTRL;
  endfunction
endclass

typedef hw_path_packet path_packet_queue_t[$];

// ============================================================================
// Path model
// ============================================================================

class hw_ref_path;

  int unsigned mesh_x;
  int unsigned mesh_y;

  // Packets committed and not yet answered in full, in commit order
  hw_path_packet open[$];

  // Scan runs by cluster and tag
  hw_ref_scan scan_runs[int unsigned][int unsigned];

  // Commits and injections per host
  int unsigned commits[3];
  int unsigned injected_count[3];
  hw_path_packet pending[3];

  int unsigned entries_checked;
  int unsigned unexpected;

  // Clusters that a test holds fenced
  bit fenced[int unsigned];

  function new(int unsigned mesh_x, int unsigned mesh_y);
    this.mesh_x = mesh_x;
    this.mesh_y = mesh_y;
    reset();
  endfunction

  // Fabric reset: every packet in flight is lost
  function void reset();
    open.delete();
    scan_runs.delete();
    for (int host = 0; host < 3; host++) begin
      commits[host]        = 0;
      injected_count[host] = 0;
      pending[host]        = null;
    end
    entries_checked = 0;
    unexpected      = 0;
    fenced.delete();
  endfunction

  function void set_fenced(int unsigned cluster, bit value);
    fenced[cluster] = value;
  endfunction

  function bit fence_expected(int unsigned cluster);
    return fenced.exists(cluster) && fenced[cluster];
  endfunction

  function int unsigned clusters();
    return mesh_x * mesh_y;
  endfunction

  // ==========================================================================
  // Endpoints and heads
  // ==========================================================================

  function endpoint_t cluster_endpoint(int unsigned cluster);
    endpoint_t endpoint;
    endpoint.x    = CoordWidth'(cluster % mesh_x);
    endpoint.y    = CoordWidth'(cluster / mesh_x);
    endpoint.port = EP_CLUSTER;
    return endpoint;
  endfunction

  function endpoint_t controller_endpoint();
    endpoint_t endpoint;
    endpoint.x    = '0;
    endpoint.y    = '0;
    endpoint.port = EP_CTRL;
    return endpoint;
  endfunction

  function logic [PayloadWidth-1:0] head_word(int unsigned cluster, msg_type_e mtype,
                                              int unsigned flits, logic [TagWidth-1:0] tag,
                                              logic [FieldsWidth-1:0] fields);
    head_t head;
    head        = '0;
    head.dst    = cluster_endpoint(cluster);
    head.src    = controller_endpoint();
    head.mtype  = mtype;
    head.len    = LengthWidth'(flits);
    head.tag    = tag;
    head.fields = fields;
    return head;
  endfunction

  static function cq_expect_t expect_entry(int unsigned cluster, msg_type_e mtype,
                                           logic [TagWidth-1:0] tag,
                                           logic [FieldsWidth-1:0] fields,
                                           logic [31:0] fields_mask = '1, bit has_data = 1'b0,
                                           logic [31:0] data = '0, logic [31:0] data_mask = '0);
    cq_expect_t want;
    want.entry.cluster  = ClusterWidth'(cluster);
    want.entry.mtype    = mtype;
    want.entry.tag      = tag;
    want.entry.fields   = fields;
    want.entry.has_data = has_data;
    want.entry.data     = data;
    want.fields_mask    = fields_mask;
    want.data_mask      = has_data ? data_mask : '0;
    return want;
  endfunction

  static function logic [FieldsWidth-1:0] compl_word(unit_e unit, status_e status,
                                                     logic [15:0] info = '0);
    compl_fields_t fields;
    fields        = '0;
    fields.unit   = unit;
    fields.status = status;
    fields.info   = info;
    return fields;
  endfunction

  // ==========================================================================
  // Commands
  // ==========================================================================

  // A CTRL packet whose type is not a command, or whose length does not
  // match its type, is malformed and belongs to REGS with one answer
  static function bit malformed_command(msg_type_e mtype, int unsigned flits);
    case (mtype)
      MSG_REG_WR:                             return flits != 2;
      MSG_REG_RD, MSG_MBIST_RUN, MSG_LRC_CMD: return flits != 1;
      default:                                return 1'b1;
    endcase
  endfunction

  static function unit_e command_unit(msg_type_e mtype, int unsigned flits);
    if (malformed_command(mtype, flits)) return UNIT_REGS;
    case (mtype)
      MSG_MBIST_RUN: return UNIT_MBIST;
      MSG_LRC_CMD:   return UNIT_LRC;
      default:       return UNIT_REGS;
    endcase
  endfunction

  static function int unsigned command_answers(msg_type_e mtype, int unsigned flits);
    return (command_unit(mtype, flits) == UNIT_MBIST) ? MbistFailReports + 1 : 1;
  endfunction

  function hw_path_packet command(string name, int unsigned cluster, msg_type_e mtype,
                                  logic [TagWidth-1:0] tag, unit_e unit,
                                  logic [FieldsWidth-1:0] fields, int unsigned flits,
                                  int unsigned max_answers);
    hw_path_packet packet;
    packet             = new(name);
    packet.vnet        = VNET_CTRL;
    packet.cluster     = cluster;
    packet.mtype       = mtype;
    packet.tag         = tag;
    packet.unit        = unit;
    packet.max_answers = max_answers;
    packet.flits.push_back(head_word(cluster, mtype, flits, tag, fields));
    return packet;
  endfunction

  // REG_WR, answered by COMPL from REGS with OK or ERROR
  function hw_path_packet reg_wr(int unsigned cluster, logic [RegAddrWidth-1:0] addr,
                                 logic [31:0] data, logic [TagWidth-1:0] tag,
                                 status_e status = STATUS_OK);
    hw_path_packet   packet;
    reg_cmd_fields_t fields;
    fields      = '0;
    fields.addr = addr;
    packet = command($sformatf("REG_WR c%0d %03h", cluster, addr), cluster, MSG_REG_WR, tag,
                     UNIT_REGS, fields, 2, 1);
    packet.flits.push_back(PayloadWidth'(data));
    packet.answers.push_back(expect_entry(cluster, MSG_COMPL, tag,
                                          compl_word(UNIT_REGS, status)));
    return packet;
  endfunction

  // REG_RD answered by RD_DATA under a mask, or by COMPL ERROR
  function hw_path_packet reg_rd(int unsigned cluster, logic [RegAddrWidth-1:0] addr,
                                 logic [TagWidth-1:0] tag, logic [31:0] data,
                                 logic [31:0] mask = '1, bit error = 1'b0);
    hw_path_packet   packet;
    reg_cmd_fields_t fields;
    fields      = '0;
    fields.addr = addr;
    packet = command($sformatf("REG_RD c%0d %03h", cluster, addr), cluster, MSG_REG_RD, tag,
                     UNIT_REGS, fields, 1, 1);
    if (error) begin
      packet.answers.push_back(expect_entry(cluster, MSG_COMPL, tag,
                                            compl_word(UNIT_REGS, STATUS_ERROR)));
    end else begin
      packet.answers.push_back(expect_entry(cluster, MSG_RD_DATA, tag, data, mask));
    end
    return packet;
  endfunction

  static function mbist_run_fields_t mbist_fields(int unsigned sram, int unsigned row_bits,
                                                  int unsigned col_bits, march_algo_e algo,
                                                  int unsigned latency);
    mbist_run_fields_t fields;
    fields            = '0;
    fields.sram       = SramWidth'(sram);
    fields.row_bits   = 4'(row_bits);
    fields.col_bits   = 2'(col_bits);
    fields.algo       = algo;
    fields.latency_m1 = 2'(latency - 1);
    return fields;
  endfunction

  // MBIST_RUN: the first failing words as MBIST_FAIL, then COMPL with the count
  function hw_path_packet mbist_run(int unsigned cluster, logic [TagWidth-1:0] tag,
                                    mbist_run_fields_t fields, march_result_t result);
    hw_path_packet      packet;
    mbist_fail_fields_t fail;
    packet = command($sformatf("MBIST_RUN c%0d sram %0d", cluster, fields.sram), cluster,
                     MSG_MBIST_RUN, tag, UNIT_MBIST, fields, 1, MbistFailReports + 1);
    foreach (result.fails[i]) begin
      if (i >= MbistFailReports) break;
      fail      = '0;
      fail.sram = result.fails[i].sram;
      fail.row  = result.fails[i].row;
      fail.col  = result.fails[i].col;
      packet.answers.push_back(expect_entry(cluster, MSG_MBIST_FAIL, tag, fail, '1, 1'b1,
                                            result.fails[i].bits, '1));
    end
    packet.answers.push_back(expect_entry(cluster, MSG_COMPL, tag,
                                          compl_word(UNIT_MBIST, result.status,
                                                     hw_ref_march::compl_info(result.count))));
    return packet;
  endfunction

  // Any packet, such as a malformed one, with the answers given by the caller
  function hw_path_packet raw_packet(string name, int unsigned cluster, vnet_e vnet,
                                     logic [PayloadWidth-1:0] flits[$], unit_e unit,
                                     int unsigned max_answers);
    head_t         head;
    hw_path_packet packet;
    head               = flits[0];
    packet             = new(name);
    packet.vnet        = vnet;
    packet.cluster     = cluster;
    packet.mtype       = head.mtype;
    packet.tag         = head.tag;
    packet.unit        = unit;
    packet.max_answers = max_answers;
    packet.flits       = flits;
    return packet;
  endfunction

  // ==========================================================================
  // Scan packets
  // ==========================================================================

  // A run is registered before its packets are committed
  function void add_scan_run(int unsigned cluster, hw_ref_scan run);
    run.compute_results();
    scan_runs[cluster][int'(run.tag)] = run;
  endfunction

  function hw_path_packet scan_packet(int unsigned cluster, hw_ref_scan run,
                                      hw_scan_packet source);
    hw_path_packet packet;
    head_t         head;
    head           = source.flits[0];
    packet         = new($sformatf("%s c%0d slice %0d", head.mtype == MSG_SCAN_SETUP ?
                                   "SCAN_SETUP" : "SCAN_DATA", cluster, source.first_slice));
    packet.vnet    = VNET_SCAN;
    packet.cluster = cluster;
    packet.mtype   = head.mtype;
    packet.tag     = head.tag;
    packet.unit    = UNIT_SCAN;
    packet.flits   = source.flits;
    packet.scan    = run;
    packet.scan_results = source.results;
    packet.max_answers  = (head.mtype == MSG_SCAN_SETUP) ? 1 : ScanDataAnswers;
    return packet;
  endfunction

  function path_packet_queue_t scan_run_packets(int unsigned cluster, hw_ref_scan run,
                                                int unsigned min_slices,
                                                int unsigned max_slices);
    hw_scan_packet      source[$];
    path_packet_queue_t packets;
    add_scan_run(cluster, run);
    run.build_run(min_slices, max_slices, source);
    foreach (source[i]) packets.push_back(scan_packet(cluster, run, source[i]));
    return packets;
  endfunction

  // ==========================================================================
  // Host registers
  // ==========================================================================

  // INJ_DATA words of a packet: flit i/2, low word first
  function void staging_words(hw_path_packet packet, ref logic [31:0] words[$]);
    words.delete();
    foreach (packet.flits[i]) begin
      words.push_back(packet.flits[i][31:0]);
      words.push_back(packet.flits[i][63:32]);
    end
  endfunction

  function logic [31:0] commit_word(hw_path_packet packet);
    inj_commit_t commit;
    commit        = '0;
    commit.length = 4'(packet.length());
    commit.vnet   = packet.vnet;
    return 32'(commit);
  endfunction

  static function bit two_flit_answer(msg_type_e mtype);
    return mtype == MSG_MBIST_FAIL;
  endfunction

  function cq_entry_t decode_cq(logic [31:0] info, logic [31:0] fields, logic [31:0] data);
    cq_info_t  decoded;
    cq_entry_t entry;
    decoded        = info;
    entry.cluster  = decoded.cluster;
    entry.mtype    = decoded.mtype;
    entry.tag      = decoded.tag;
    entry.fields   = fields;
    entry.has_data = two_flit_answer(decoded.mtype);
    entry.data     = entry.has_data ? data : '0;
    return entry;
  endfunction

  static function string entry_text(cq_entry_t entry);
    string text;
    text = $sformatf("c%0d %s tag %02h fields %08h", entry.cluster, entry.mtype.name(),
                     entry.tag, entry.fields);
    if (entry.has_data) text = {text, $sformatf(" data %08h", entry.data)};
    return text;
  endfunction

  // ==========================================================================
  // Commit, injection and answers
  // ==========================================================================

  function void commit(host_e host, hw_path_packet packet, longint unsigned cycle);
    packet.committed    = 1'b1;
    packet.commit_cycle = cycle;
    pending[host]       = packet;
    commits[host]++;
    open.push_back(packet);
  endfunction

  // The host saw its pending bit low
  function void injected(host_e host, longint unsigned cycle);
    if (pending[host] == null) return;
    pending[host].injected     = 1'b1;
    pending[host].inject_cycle = cycle;
    pending[host]              = null;
    injected_count[host]++;
  endfunction

  function void finish(hw_path_packet packet, longint unsigned cycle);
    packet.done       = 1'b1;
    packet.done_cycle = cycle;
    foreach (open[i]) begin
      if (open[i] == packet) begin
        open.delete(i);
        break;
      end
    end
  endfunction

  // Scan packets whose results are all in, and result-free packets ahead of them
  function void retire_scan(hw_ref_scan run, longint unsigned cycle);
    hw_path_packet ready[$];
    foreach (open[i]) begin
      if (open[i].scan == run && open[i].seen == open[i].scan_results) ready.push_back(open[i]);
      else if (open[i].scan == run) break;
    end
    foreach (ready[i]) finish(ready[i], cycle);
  endfunction

  // Match one entry; an empty string means it was expected
  function string check_entry(cq_entry_t entry, longint unsigned cycle);
    entries_checked++;

    // Scan results of a registered run
    if (entry.mtype == MSG_SCAN_RESULT) begin
      hw_ref_scan run;
      msg_t       msg;
      string      mismatch;
      if (!scan_runs.exists(int'(entry.cluster)) ||
          !scan_runs[int'(entry.cluster)].exists(int'(entry.tag))) begin
        unexpected++;
        return {"no scan run for ", entry_text(entry)};
      end
      run          = scan_runs[int'(entry.cluster)][int'(entry.tag)];
      msg          = '0;
      msg.mtype    = entry.mtype;
      msg.tag      = entry.tag;
      msg.fields   = entry.fields;
      msg.has_data = 1'b0;
      mismatch     = run.check_result(msg);
      foreach (open[i]) begin
        if (open[i].scan == run && open[i].seen < open[i].scan_results) begin
          if (!open[i].injected) begin
            mismatch = {mismatch, " (answer before the host saw its packet injected)"};
          end
          open[i].seen++;
          break;
        end
      end
      retire_scan(run, cycle);
      if (run.all_results_seen()) retire_all_of(run, cycle);
      if (mismatch != "") return $sformatf("c%0d %s", entry.cluster, mismatch);
      return "";
    end

    // Listed answers of commands and other packets, matched by cluster and tag
    // in commit order
    foreach (open[i]) begin
      hw_path_packet packet;
      cq_expect_t    want;
      string         problem;
      packet = open[i];
      if (packet.answers.size() == 0 || packet.cluster != int'(entry.cluster) ||
          packet.tag != entry.tag) begin
        continue;
      end
      want    = packet.answers[packet.seen];
      problem = "";
      if (entry.mtype != want.entry.mtype ||
          ((entry.fields ^ want.entry.fields) & want.fields_mask) != 0 ||
          entry.has_data != want.entry.has_data ||
          ((entry.data ^ want.entry.data) & want.data_mask) != 0) begin
        problem = $sformatf("%s answer %0d: got %s, expected %s", packet.name, packet.seen,
                            entry_text(entry), entry_text(want.entry));
      end
      if (packet.seen == 0 && packet.vnet == VNET_CTRL) problem = {problem, unit_order(packet)};
      packet.seen++;
      if (packet.seen == packet.answers.size()) finish(packet, cycle);
      return problem;
    end
    unexpected++;
    return {"unexpected entry ", entry_text(entry)};
  endfunction

  function void retire_all_of(hw_ref_scan run, longint unsigned cycle);
    hw_path_packet ready[$];
    foreach (open[i]) if (open[i].scan == run) ready.push_back(open[i]);
    foreach (ready[i]) finish(ready[i], cycle);
  endfunction

  // An older command of the same unit must be complete before a newer one answers
  function string unit_order(hw_path_packet packet);
    foreach (open[i]) begin
      if (open[i] == packet) break;
      if (open[i].vnet == VNET_CTRL && open[i].cluster == packet.cluster &&
          open[i].unit == packet.unit) begin
        return $sformatf(" (%s answered while %s of the same unit was outstanding)", packet.name,
                         open[i].name);
      end
    end
    return "";
  endfunction

  // ==========================================================================
  // Outstanding work and credits
  // ==========================================================================

  function bit idle();
    return open.size() == 0;
  endfunction

  function bit cluster_idle(int unsigned cluster);
    foreach (open[i]) if (open[i].cluster == cluster) return 1'b0;
    return 1'b1;
  endfunction

  function int unsigned reserved_bound();
    int unsigned total;
    total = 0;
    foreach (open[i]) total += open[i].max_answers;
    return total;
  endfunction

  function bit [3:0] units_open(int unsigned cluster);
    bit [3:0] units;
    units = '0;
    foreach (open[i]) begin
      if (open[i].vnet == VNET_CTRL && open[i].cluster == cluster) units[open[i].unit] = 1'b1;
    end
    return units;
  endfunction

  // Injected commands whose final answer has not been read
  function bit [3:0] units_injected(int unsigned cluster);
    bit [3:0] units;
    units = '0;
    foreach (open[i]) begin
      if (open[i].vnet == VNET_CTRL && open[i].cluster == cluster && open[i].injected) begin
        units[open[i].unit] = 1'b1;
      end
    end
    return units;
  endfunction

  // SCAN packets injected with results still to come
  function int unsigned scan_unanswered(int unsigned cluster);
    int unsigned count;
    count = 0;
    foreach (open[i]) begin
      if (open[i].vnet == VNET_SCAN && open[i].cluster == cluster && open[i].injected &&
          open[i].seen < open[i].scan_results) begin
        count++;
      end
    end
    return count;
  endfunction

  // CL_STATUS against the model. With cq_empty the completion queue was read
  // empty after CL_STATUS, so every answer that had arrived had been read.
  // Unit bit UNIT_SCAN is not a command unit and is not compared.
  function string check_cl_status(int unsigned cluster, logic [31:0] value, bit cq_empty,
                                  bit quiet, bit pwr_ok = 1'b1);
    cl_status_t status;
    bit [3:0]   compared;
    status   = value;
    compared = 4'b1101;
    if (status.pwr_ok !== pwr_ok) return $sformatf("pwr_ok %b", status.pwr_ok);
    if (status.fenced !== fence_expected(cluster)) begin
      return $sformatf("fenced %b, expected %b", status.fenced, fence_expected(cluster));
    end
    if (status.ctrl_credits > CtrlQueuePackets || status.scan_credits > ScanQueuePackets) begin
      return $sformatf("credits CTRL %0d SCAN %0d above the queue size", status.ctrl_credits,
                       status.scan_credits);
    end
    if ((status.units & ~units_open(cluster) & compared) != 0) begin
      return $sformatf("units %04b outstanding, model has %04b open", status.units,
                       units_open(cluster));
    end
    if (cq_empty) begin
      if ((units_injected(cluster) & ~status.units & compared) != 0) begin
        return $sformatf("units %04b outstanding, model has %04b injected and unanswered",
                         status.units, units_injected(cluster));
      end
      if (int'(status.scan_credits) > int'(ScanQueuePackets) - int'(scan_unanswered(cluster))) begin
        return $sformatf("%0d SCAN credits home with %0d SCAN packets unanswered",
                         status.scan_credits, scan_unanswered(cluster));
      end
    end
    if (quiet && (status.ctrl_credits != CtrlQueuePackets ||
                  status.scan_credits != ScanQueuePackets || (status.units & compared) != 0)) begin
      return $sformatf("not quiet: CTRL %0d SCAN %0d credits, units %04b", status.ctrl_credits,
                       status.scan_credits, status.units);
    end
    return "";
  endfunction

  function string check_sched_status(logic [31:0] value, int unsigned cq_entries, bit quiet);
    int unsigned reserved;
    reserved = value[5:0];
    // Up to one report a cluster sits in an entry of its own, beside the 32
    if (reserved + cq_entries > CqDepth + clusters()) begin
      return $sformatf("%0d entries reserved and %0d queued exceed %0d", reserved, cq_entries,
                       CqDepth + clusters());
    end
    if (reserved > reserved_bound()) begin
      return $sformatf("%0d entries reserved, open packets can cause at most %0d", reserved,
                       reserved_bound());
    end
    if (quiet && reserved != 0) return $sformatf("%0d entries reserved when quiet", reserved);
    return "";
  endfunction

  function string check_inj_status(host_e host, logic [31:0] value, bit error_expected);
    inj_status_t status;
    int unsigned expected_count;
    status = value;
    expected_count = injected_count[host] + ((pending[host] != null && !status.pending) ? 1 : 0);
    if (status.pending && pending[host] == null) return "pending with no packet committed";
    if (status.error !== error_expected) begin
      return $sformatf("error bit %b, expected %b", status.error, error_expected);
    end
    if (status.injected != 8'(expected_count)) begin
      return $sformatf("%0d packets injected, expected %0d", status.injected, expected_count);
    end
    return "";
  endfunction

  function string open_text();
    string text;
    text = "";
    foreach (open[i]) begin
      text = {text, $sformatf("%s%s (%0d of %0d answers%s)", i == 0 ? "" : ", ", open[i].name,
                              open[i].seen, open[i].vnet == VNET_CTRL ? open[i].answers.size() :
                              open[i].scan_results, open[i].injected ? "" : ", not injected")};
      if (i == 5) begin
        text = {text, $sformatf(" and %0d more", open.size() - 6)};
        break;
      end
    end
    return text;
  endfunction

endclass
