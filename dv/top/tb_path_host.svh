// ============================================================================
// tb_path_host.svh  Host register access, injection and completion reads
// ============================================================================

typedef enum int unsigned {
  ACCESS_OK,
  ACCESS_ERROR,
  ACCESS_DENIED,
  ACCESS_ABORTED,
  ACCESS_BUSY
} access_e;

// INJ_STATUS error bit: 0 or 1 when known, -1 once a refusal left it open
int              inj_error[3];
int unsigned     accesses[3];
logic [TagWidth-1:0] next_tag[MaxClusters];
cq_entry_t       cq_history[$];
longint unsigned cq_history_cycle[$];

// Reference MBIST state per cluster and SRAM
hw_ref_march     march_models[int unsigned];

// Service loops between status sweeps, and cycles between empty polls
int unsigned     sweep_every;
int unsigned     poll_gap;
bit              verbose;

// A bench without the repair path sees the caches' refusal reports as
// background traffic and only counts them
bit              ignore_lrc_reports;
int unsigned     lrc_reports_seen;

task automatic host_init();
  foreach (inj_error[host]) inj_error[host] = 0;
  foreach (accesses[host]) accesses[host] = 0;
  foreach (next_tag[c]) next_tag[c] = 8'h10;
  sweep_every = 8;
  poll_gap    = 20;
  verbose     = $test$plusargs("VERBOSE");
  ignore_lrc_reports = 1'b0;
  lrc_reports_seen   = 0;
endtask

function automatic string host_name(host_e host);
  return (host == HOST_JTAG) ? "JTAG" : "APB";
endfunction

function automatic logic [TagWidth-1:0] new_tag(int unsigned cluster);
  next_tag[cluster] = (next_tag[cluster] == 8'hFF) ? 8'h10 : next_tag[cluster] + 1;
  return next_tag[cluster];
endfunction

// ============================================================================
// Register access
// ============================================================================

task automatic host_access(input host_e host, input bit write, input logic [11:0] addr,
                           input logic [31:0] wdata, output logic [31:0] rdata,
                           output access_e result);
  accesses[host]++;
  if (host == HOST_APB) begin
    logic error;
    apb_transfer(write, addr, write ? wdata : '0, write ? 4'hF : 4'h0, rdata, error);
    result = (error === 1'b0) ? ACCESS_OK : ACCESS_ERROR;
  end else begin
    jtag_status_e status;
    jtag_fabric_start(write, addr, wdata);
    jtag_fabric_wait(status, rdata);
    case (status)
      JTAG_OK:      result = ACCESS_OK;
      JTAG_DENIED:  result = ACCESS_DENIED;
      JTAG_ERROR:   result = ACCESS_ERROR;
      JTAG_ABORTED: result = ACCESS_ABORTED;
      default:      result = ACCESS_BUSY;
    endcase
  end
endtask

// Checked accesses, and the injection and queue steps below, run in
// processes of their own, for the reason given with the host processes. The
// tasks that the tests call hand a process its request; the do_ tasks are
// the bodies. Queue steps call only accesses, and packet steps call queue
// steps, so no process waits on itself.
typedef enum int unsigned {
  CHECK_OK,
  CHECK_REFUSED,
  CHECK_ERROR
} access_check_e;

access_check_e access_check;
host_e         access_host;
bit            access_write;
logic [11:0]   access_addr;
logic [31:0]   access_wdata;
logic [31:0]   access_rdata;
string         access_what;
int unsigned   access_calls = 0;
int unsigned   access_returns = 0;

initial begin : access_process
  access_e result;
  forever begin
    wait (access_calls != access_returns);
    host_access(access_host, access_write, access_addr, access_wdata, access_rdata, result);
    if (access_check == CHECK_OK) begin
      check(result == ACCESS_OK, $sformatf("%s %s %03h %s: %s", host_name(access_host),
                                            access_write ? "write" : "read", access_addr,
                                            access_what, result.name()));
    end else if (access_check == CHECK_ERROR) begin
      // A write that the unit refuses: PSLVERR on APB, ERROR on JTAG
      check(result == ACCESS_ERROR, $sformatf("%s write %03h %s refused by the unit: %s",
                                              host_name(access_host), access_addr, access_what,
                                              result.name()));
    end else begin
      // A write that the lock refuses: PSLVERR on APB, DENIED on JTAG
      check(result == ((access_host == HOST_JTAG) ? ACCESS_DENIED : ACCESS_ERROR),
            $sformatf("%s write %03h %s by a host without the lock: %s", host_name(access_host),
                      access_addr, access_what, result.name()));
    end
    access_returns++;
  end
end

task automatic checked_access(input access_check_e kind, input host_e host, input bit write,
                              input logic [11:0] addr, input logic [31:0] wdata,
                              output logic [31:0] rdata, input string what);
  int unsigned ticket;
  while (access_returns != access_calls) wait (access_returns == access_calls);
  access_check = kind;
  access_host  = host;
  access_write = write;
  access_addr  = addr;
  access_wdata = wdata;
  access_what  = what;
  ticket       = ++access_calls;
  wait (access_returns >= ticket);
  rdata = access_rdata;
endtask

task automatic host_write(input host_e host, input logic [11:0] addr, input logic [31:0] wdata,
                          input string what = "");
  logic [31:0] unused_rdata;
  checked_access(CHECK_OK, host, 1'b1, addr, wdata, unused_rdata, what);
endtask

task automatic host_read(input host_e host, input logic [11:0] addr, output logic [31:0] rdata,
                         input string what = "");
  checked_access(CHECK_OK, host, 1'b0, addr, '0, rdata, what);
endtask

task automatic host_write_error(input host_e host, input logic [11:0] addr,
                                input logic [31:0] wdata, input string what);
  logic [31:0] unused_rdata;
  checked_access(CHECK_ERROR, host, 1'b1, addr, wdata, unused_rdata, what);
endtask

task automatic host_write_refused(input host_e host, input logic [11:0] addr,
                                  input logic [31:0] wdata, input string what);
  logic [31:0] unused_rdata;
  checked_access(CHECK_REFUSED, host, 1'b1, addr, wdata, unused_rdata, what);
endtask

function automatic logic [31:0] lock_word(lock_op_e op, logic [15:0] key = 16'h0000);
  lock_wr_t word;
  word     = '0;
  word.op  = op;
  word.key = key;
  return word;
endfunction

// ============================================================================
// Queue steps
// ============================================================================

typedef enum int unsigned {
  QUEUE_LOCK_OP,
  QUEUE_READ_INJ_STATUS,
  QUEUE_STAGE_AND_COMMIT,
  QUEUE_DRAIN_CQ,
  QUEUE_STATUS_SWEEP
} queue_step_e;

queue_step_e   queue_step;
host_e         queue_host;
lock_op_e      queue_op;
logic [15:0]   queue_key;
hw_path_packet queue_packet;
bit            queue_quiet;
bit            queue_pending;
int unsigned   queue_drained;
int unsigned   queue_calls = 0;
int unsigned   queue_returns = 0;

initial begin : queue_process
  forever begin
    wait (queue_calls != queue_returns);
    case (queue_step)
      QUEUE_LOCK_OP:          do_lock_op(queue_host, queue_op, queue_key);
      QUEUE_READ_INJ_STATUS:  do_read_inj_status(queue_host, queue_pending);
      QUEUE_STAGE_AND_COMMIT: do_stage_and_commit(queue_host, queue_packet);
      QUEUE_DRAIN_CQ:         do_drain_cq(queue_host, queue_drained);
      default:                do_status_sweep(queue_host, queue_quiet);
    endcase
    queue_returns++;
  end
end

task automatic queue_claim();
  while (queue_returns != queue_calls) wait (queue_returns == queue_calls);
endtask

task automatic queue_run(input queue_step_e step, input host_e host);
  int unsigned ticket;
  queue_step = step;
  queue_host = host;
  ticket     = ++queue_calls;
  wait (queue_returns >= ticket);
endtask

task automatic lock_op(input host_e host, input lock_op_e op, input logic [15:0] key = '0);
  queue_claim();
  queue_op  = op;
  queue_key = key;
  queue_run(QUEUE_LOCK_OP, host);
endtask

task automatic read_inj_status(input host_e host, output bit is_pending);
  queue_claim();
  queue_run(QUEUE_READ_INJ_STATUS, host);
  is_pending = queue_pending;
endtask

task automatic stage_and_commit(input host_e host, input hw_path_packet packet);
  queue_claim();
  queue_packet = packet;
  queue_run(QUEUE_STAGE_AND_COMMIT, host);
endtask

task automatic drain_cq(input host_e host, output int unsigned drained);
  queue_claim();
  queue_run(QUEUE_DRAIN_CQ, host);
  drained = queue_drained;
endtask

task automatic status_sweep(input host_e host, input bit quiet = 1'b0);
  queue_claim();
  queue_quiet = quiet;
  queue_run(QUEUE_STATUS_SWEEP, host);
endtask

// ============================================================================
// Packet steps
// ============================================================================

typedef enum int unsigned {
  PACKET_WAIT_NOT_PENDING,
  PACKET_INJECT,
  PACKET_FINISH_ALL,
  PACKET_RUN_PACKETS,
  PACKET_CHECK_QUIET
} packet_step_e;

packet_step_e       packet_step;
host_e              packet_host;
hw_path_packet      packet_to_inject;
path_packet_queue_t packets_to_run;
longint unsigned    packet_limit;
string              packet_where;
int unsigned        packet_calls = 0;
int unsigned        packet_returns = 0;

initial begin : packet_process
  forever begin
    wait (packet_calls != packet_returns);
    case (packet_step)
      PACKET_WAIT_NOT_PENDING: do_wait_not_pending(packet_host, packet_limit);
      PACKET_INJECT:           do_inject(packet_host, packet_to_inject);
      PACKET_FINISH_ALL:       do_finish_all(packet_host, packet_limit);
      PACKET_RUN_PACKETS:      do_run_packets(packet_host, packets_to_run);
      default:                 do_check_quiet(packet_host, packet_where);
    endcase
    packet_returns++;
  end
end

task automatic packet_claim();
  while (packet_returns != packet_calls) wait (packet_returns == packet_calls);
endtask

task automatic packet_run(input packet_step_e step, input host_e host);
  int unsigned ticket;
  packet_step = step;
  packet_host = host;
  ticket      = ++packet_calls;
  wait (packet_returns >= ticket);
endtask

task automatic wait_not_pending(input host_e host, input longint unsigned limit = 100_000);
  packet_claim();
  packet_limit = limit;
  packet_run(PACKET_WAIT_NOT_PENDING, host);
endtask

task automatic inject(input host_e host, input hw_path_packet packet);
  packet_claim();
  packet_to_inject = packet;
  packet_run(PACKET_INJECT, host);
endtask

task automatic finish_all(input host_e host, input longint unsigned limit = 300_000);
  packet_claim();
  packet_limit = limit;
  packet_run(PACKET_FINISH_ALL, host);
endtask

task automatic run_packets(input host_e host, input hw_path_packet packets[$]);
  packet_claim();
  packets_to_run = packets;
  packet_run(PACKET_RUN_PACKETS, host);
endtask

task automatic check_quiet(input host_e host, input string where);
  packet_claim();
  packet_where = where;
  packet_run(PACKET_CHECK_QUIET, host);
endtask

task automatic claim(input host_e host);
  lock_op(host, LOCK_OP_CLAIM);
endtask

task automatic release_lock(input host_e host);
  lock_op(host, LOCK_OP_RELEASE);
endtask

// ============================================================================
// Lock
// ============================================================================

// Lock write checked against the hub model
task automatic do_lock_op(input host_e host, input lock_op_e op, input logic [15:0] key);
  logic [31:0] rdata;
  access_e     result;
  hub_result_t expected;
  string       mismatch;
  host_access(host, 1'b1, REG_LOCK, lock_word(op, key), rdata, result);
  expected = hub.access(host, 1'b1, REG_LOCK, lock_word(op, key));
  if (host == HOST_APB) begin
    mismatch = hub.check_apb(expected, rdata, result != ACCESS_OK);
  end else begin
    mismatch = hub.check_jtag(expected, rdata, (result == ACCESS_OK) ? JTAG_OK :
                              (result == ACCESS_DENIED) ? JTAG_DENIED :
                              (result == ACCESS_ERROR) ? JTAG_ERROR : JTAG_BUSY);
  end
  check(mismatch == "", $sformatf("%s LOCK op %s: %s", host_name(host), op.name(), mismatch));
endtask

// ============================================================================
// Injection
// ============================================================================

task automatic do_read_inj_status(input host_e host, output bit is_pending);
  logic [31:0] value;
  string       mismatch;
  host_read(host, REG_INJ_STATUS, value, "INJ_STATUS");
  mismatch = path.check_inj_status(host, value, (inj_error[host] < 0) ? value[1] :
                                   inj_error[host] == 1);
  check(mismatch == "", $sformatf("%s INJ_STATUS %08h: %s", host_name(host), value, mismatch));
  is_pending = value[0];
  if (!is_pending) path.injected(host, cycle);
endtask

// Stage and commit without waiting
task automatic do_stage_and_commit(input host_e host, input hw_path_packet packet);
  logic [31:0] words[$];
  path.staging_words(packet, words);
  foreach (words[i]) begin
    host_write(host, REG_INJ_DATA + 12'(4 * i), words[i], $sformatf("INJ_DATA[%0d]", i));
  end
  host_write(host, REG_INJ_COMMIT, path.commit_word(packet), {"commit ", packet.name});
  path.commit(host, packet, cycle);
endtask

// Waits for the host's pending packet to leave, reading answers meanwhile
task automatic do_wait_not_pending(input host_e host, input longint unsigned limit);
  longint unsigned start;
  bit              is_pending;
  int unsigned     drained;
  start = cycle;
  forever begin
    read_inj_status(host, is_pending);
    if (!is_pending) break;
    drain_cq(host, drained);
    if (cycle - start > limit) begin
      fail($sformatf("%s packet still pending after %0d cycles: %s", host_name(host), limit,
                     path.open_text()));
      break;
    end
    if (drained == 0) repeat (poll_gap) @(posedge clk);
  end
endtask

task automatic do_inject(input host_e host, input hw_path_packet packet);
  do_wait_not_pending(host, 100_000);
  stage_and_commit(host, packet);
endtask

// ============================================================================
// Completion queue
// ============================================================================

task automatic read_entry(input host_e host);
  logic [31:0] info;
  logic [31:0] fields;
  logic [31:0] data;
  cq_entry_t   entry;
  string       problem;
  host_read(host, REG_CQ_INFO, info, "CQ_INFO");
  host_read(host, REG_CQ_FIELDS, fields, "CQ_FIELDS");
  data = '0;
  if (hw_ref_path::two_flit_answer(msg_type_e'(info[4:0]))) begin
    host_read(host, REG_CQ_DATA, data, "CQ_DATA");
  end
  host_write(host, REG_CQ_POP, 32'h0, "CQ_POP");
  check(info[31:28] == '0 && info[23:16] == '0 && info[7:5] == '0,
        $sformatf("CQ_INFO %08h has bits set outside its fields", info));
  entry = path.decode_cq(info, fields, data);
  cq_history.push_back(entry);
  cq_history_cycle.push_back(cycle);
  if (ignore_lrc_reports && entry.mtype == MSG_LRC_REPORT) begin
    lrc_reports_seen++;
    if (verbose) note({"CQ ignored ", hw_ref_path::entry_text(entry)});
    return;
  end
  problem = path.check_entry(entry, cycle);
  if (verbose) note({"CQ ", hw_ref_path::entry_text(entry)});
  check(problem == "", problem);
endtask

task automatic do_drain_cq(input host_e host, output int unsigned drained);
  logic [31:0] status;
  host_read(host, REG_CQ_STATUS, status, "CQ_STATUS");
  drained = status[5:0];
  check(drained <= CqDepth + Clusters && status[31:6] == '0,
        $sformatf("CQ_STATUS %08h above %0d entries", status, CqDepth + Clusters));
  for (int i = 0; i < int'(drained) && i < int'(CqDepth + Clusters); i++) read_entry(host);
endtask

// Index of the first history entry of a cluster, tag and type, or -1
function automatic int history_index(int unsigned cluster, logic [TagWidth-1:0] tag,
                                     msg_type_e mtype);
  foreach (cq_history[i]) begin
    if (cq_history[i].cluster == cluster && cq_history[i].tag == tag &&
        cq_history[i].mtype == mtype) begin
      return i;
    end
  end
  return -1;
endfunction

// ============================================================================
// Status sweeps
// ============================================================================

// CL_STATUS of every cluster, then SCHED_STATUS and CQ_STATUS. Reading the
// queue last lets an empty queue vouch for every answer already read.
task automatic do_status_sweep(input host_e host, input bit quiet);
  logic [31:0] cl_value[Clusters];
  logic [31:0] sched;
  logic [31:0] cq_status;
  bit          no_pending;
  string       problem;
  no_pending = (path.pending[HOST_APB] == null && path.pending[HOST_JTAG] == null);
  for (int c = 0; c < Clusters; c++) begin
    host_read(host, REG_CL_STATUS + 12'(4 * c), cl_value[c], $sformatf("CL_STATUS[%0d]", c));
  end
  host_read(host, REG_CQ_STATUS, cq_status, "CQ_STATUS");
  host_read(host, REG_SCHED_STATUS, sched, "SCHED_STATUS");
  for (int c = 0; c < Clusters; c++) begin
    problem = path.check_cl_status(c, cl_value[c], cq_status[5:0] == 0, quiet);
    check(problem == "", $sformatf("CL_STATUS[%0d] %08h: %s", c, cl_value[c], problem));
  end

  // No new reservation can be made between the two reads without a pending packet
  if (no_pending) begin
    problem = path.check_sched_status(sched, cq_status[5:0], quiet);
    check(problem == "", $sformatf("SCHED_STATUS %08h with CQ_STATUS %08h: %s", sched,
                                   cq_status, problem));
  end
  // Reports take their cluster's report entry and leave [23:8] at zero. Tests
  // that ignore reports keep the looser check.
  if (ignore_lrc_reports) begin
    check(sched[31:24] == '0 && sched[7:6] == '0,
          $sformatf("SCHED_STATUS %08h has bits above [23:0] or in [7:6]", sched));
  end else begin
    check(sched[31:6] == '0, $sformatf("SCHED_STATUS %08h has bits above [5:0]", sched));
  end
endtask

// Service until every committed packet is answered
task automatic do_finish_all(input host_e host, input longint unsigned limit);
  longint unsigned start;
  bit              is_pending;
  int unsigned     drained;
  int unsigned     loops;
  start = cycle;
  loops = 0;
  while (!path.idle()) begin
    read_inj_status(host, is_pending);
    drain_cq(host, drained);
    loops++;
    if (host == HOST_APB && loops % sweep_every == 0) status_sweep(host);
    if (cycle - start > limit) begin
      fail($sformatf("answers missing after %0d cycles: %s", limit, path.open_text()));
      break;
    end
    if (drained == 0 && !path.idle()) repeat (poll_gap) @(posedge clk);
  end
endtask

task automatic do_run_packets(input host_e host, input hw_path_packet packets[$]);
  foreach (packets[i]) do_inject(host, packets[i]);
  do_finish_all(host, 300_000);
endtask

// Every answer read: credits home, nothing reserved, nothing queued, no fence
task automatic do_check_quiet(input host_e host, input string where);
  logic [31:0] value;
  longint unsigned start;
  bit          quiet;
  string       problem;
  check(path.idle(), $sformatf("%s: packets open: %s", where, path.open_text()));

  // The last CREDIT can trail the last answer
  start = cycle;
  do begin
    quiet = 1'b1;
    for (int c = 0; c < Clusters; c++) begin
      host_read(host, REG_CL_STATUS + 12'(4 * c), value, $sformatf("CL_STATUS[%0d]", c));
      if (path.check_cl_status(c, value, 1'b0, 1'b1) != "") quiet = 1'b0;
    end
    if (!quiet) repeat (50) @(posedge clk);
  end while (!quiet && cycle - start < 4000);
  status_sweep(host, 1'b1);

  host_read(host, REG_IRQ_STATUS, value, "IRQ_STATUS");
  // A cluster sends its next report only after its last one was read, so
  // reports come one at a time and the queue is read until it stays empty
  if (ignore_lrc_reports) begin
    int unsigned late;
    int unsigned rounds;
    rounds = 0;
    while (value[IRQ_CQ_NONEMPTY] && rounds < 64) begin
      do_drain_cq(host, late);
      repeat (200) @(posedge clk);
      host_read(host, REG_IRQ_STATUS, value, "IRQ_STATUS");
      rounds++;
    end
  end
  check(value[IRQ_FENCE] == 1'b0, $sformatf("%s: fence interrupt set, IRQ_STATUS %08h", where,
                                            value));
  check(value[IRQ_CQ_NONEMPTY] == 1'b0,
        $sformatf("%s: queue-not-empty interrupt set with the queue empty, IRQ_STATUS %08h",
                  where, value));
endtask

// ============================================================================
// Packet helpers
// ============================================================================

function automatic logic [RegAddrWidth-1:0] cluster_reg(int unsigned unit, logic [7:0] offset);
  return {4'(unit), offset};
endfunction

function automatic hw_path_packet write_reg(int unsigned cluster, logic [RegAddrWidth-1:0] addr,
                                            logic [31:0] data, status_e status = STATUS_OK);
  return path.reg_wr(cluster, addr, data, new_tag(cluster), status);
endfunction

function automatic hw_path_packet read_reg(int unsigned cluster, logic [RegAddrWidth-1:0] addr,
                                           logic [31:0] data, logic [31:0] mask = '1);
  return path.reg_rd(cluster, addr, new_tag(cluster), data, mask);
endfunction

function automatic hw_path_packet read_reg_error(int unsigned cluster,
                                                 logic [RegAddrWidth-1:0] addr);
  return path.reg_rd(cluster, addr, new_tag(cluster), '0, '1, 1'b1);
endfunction

// A CTRL packet with a wrong type or length, answered COMPL ERROR from REGS,
// or FENCED while its cluster is fenced
function automatic hw_path_packet malformed(int unsigned cluster, msg_type_e mtype,
                                            int unsigned length,
                                            logic [FieldsWidth-1:0] fields = '0,
                                            status_e status = STATUS_ERROR);
  logic [PayloadWidth-1:0] flits[$];
  logic [TagWidth-1:0]     tag;
  hw_path_packet           packet;
  unit_e                   unit;
  tag  = new_tag(cluster);
  unit = hw_ref_path::command_unit(mtype, length);
  flits.push_back(path.head_word(cluster, mtype, length, tag, fields));
  for (int i = 1; i < int'(length); i++) flits.push_back({$urandom, $urandom});
  packet = path.raw_packet($sformatf("malformed %s of %0d flits c%0d", mtype.name(), length,
                                     cluster), cluster, VNET_CTRL, flits, unit,
                           hw_ref_path::command_answers(mtype, length));
  packet.answers.push_back(hw_ref_path::expect_entry(cluster, MSG_COMPL, tag,
                                                     hw_ref_path::compl_word(unit, status)));
  return packet;
endfunction

// A SCAN packet the scan host refuses with one COMPL ERROR. The unit field
// is not compared, because a SCAN packet is not a command of a unit.
function automatic hw_path_packet scan_refused(int unsigned cluster, msg_type_e mtype,
                                               int unsigned slices,
                                               logic [FieldsWidth-1:0] fields);
  logic [PayloadWidth-1:0] flits[$];
  logic [TagWidth-1:0]     tag;
  hw_path_packet           packet;
  logic [31:0]             mask;
  tag = new_tag(cluster);
  flits.push_back(path.head_word(cluster, mtype, slices + 1, tag, fields));
  for (int i = 0; i < int'(slices); i++) flits.push_back({$urandom, $urandom});
  packet = path.raw_packet($sformatf("refused %s of %0d slices c%0d", mtype.name(), slices,
                                     cluster), cluster, VNET_SCAN, flits, UNIT_SCAN,
                           (mtype == MSG_SCAN_SETUP) ? 1 : ScanDataAnswers);
  mask = ~hw_ref_path::compl_word(UNIT_LRC, STATUS_OK);
  packet.answers.push_back(hw_ref_path::expect_entry(cluster, MSG_COMPL, tag,
                                                     hw_ref_path::compl_word(UNIT_SCAN,
                                                                             STATUS_ERROR),
                                                     mask));
  return packet;
endfunction

// A command to the cluster's repair cache and its one answer
function automatic hw_path_packet lrc_cmd_packet(int unsigned cluster, lrc_op_e op,
                                                 status_e status);
  lrc_cmd_fields_t fields;
  hw_path_packet   packet;
  logic [TagWidth-1:0] tag;
  fields    = '0;
  fields.op = op;
  tag       = new_tag(cluster);
  packet    = path.command($sformatf("LRC_CMD %s c%0d", op.name(), cluster), cluster,
                           MSG_LRC_CMD, tag, UNIT_LRC, fields, 1, 1);
  packet.answers.push_back(hw_ref_path::expect_entry(cluster, MSG_COMPL, tag,
                                                     hw_ref_path::compl_word(UNIT_LRC, status)));
  return packet;
endfunction

function automatic logic [31:0] ni_id_value(int unsigned cluster);
  return {20'b0, 4'(cluster / MeshX), 4'(cluster % MeshX), 4'(cluster)};
endfunction

// ============================================================================
// Cluster model settings
// ============================================================================

task automatic cluster_op(input int unsigned cluster, input cluster_op_e kind,
                          input int unsigned first = 0, input int unsigned second = 0,
                          input int unsigned third = 0, input sram_defect_t defect = '0);
  cluster_op_t op;
  op.kind   = kind;
  op.first  = first;
  op.second = second;
  op.third  = third;
  op.defect = defect;
  u_harness.cluster_ops[cluster].push_back(op);
endtask

// Settings take effect at the next falling edge
task automatic cluster_settle();
  repeat (2) @(posedge clk);
endtask

function automatic hw_ref_march march_model(int unsigned cluster, int unsigned sram);
  int unsigned key;
  key = cluster * MaxSrams + sram;
  if (!march_models.exists(key)) begin
    march_models[key] = new();
    march_models[key].forget_contents();
    march_models[key].set_repair('0);
  end
  return march_models[key];
endfunction

task automatic plant_defect(input int unsigned cluster, input int unsigned sram,
                            input sram_defect_t defect);
  hw_ref_march model;
  model = march_model(cluster, sram);
  model.add_defect(defect);
  cluster_op(cluster, CL_OP_DEFECT, sram, 0, 0, defect);
endtask

// MBIST_RUN with its answers from the reference March run
task automatic mbist_packet(input int unsigned cluster, input int unsigned sram,
                            input int unsigned row_bits, input int unsigned col_bits,
                            input march_algo_e algo, input int unsigned latency,
                            input march_program_t elements, output hw_path_packet packet,
                            output march_result_t result);
  hw_ref_march       model;
  mbist_run_fields_t fields;
  model = march_model(cluster, sram);
  model.configure(sram, row_bits, col_bits);
  model.run(algo, elements, result);
  check(!result.unknown_read, $sformatf("cluster %0d SRAM %0d: elements reads unknown cells",
                                        cluster, sram));
  cluster_op(cluster, CL_OP_GEOMETRY, sram, row_bits, col_bits);
  cluster_op(cluster, CL_OP_LATENCY, latency);
  fields = hw_ref_path::mbist_fields(sram, row_bits, col_bits, algo, latency);
  packet = path.mbist_run(cluster, new_tag(cluster), fields, result);
  note($sformatf("cluster %0d SRAM %0d %s: %0d ops, %0d failing words, status %s", cluster,
                 sram, algo.name(), result.ops, result.count, result.status.name()));
endtask

// Scan run with random stimulus; the packets are appended
task automatic scan_run(input int unsigned cluster, input int unsigned length,
                        input int unsigned patterns, input int unsigned ready_percent,
                        output hw_ref_scan run);
  run = new(length, patterns, new_tag(cluster), path.cluster_endpoint(cluster),
            path.controller_endpoint());
  run.fill_random(85);
  cluster_op(cluster, CL_OP_SCAN_LENGTH, length);
  cluster_op(cluster, CL_OP_SCAN_READY, ready_percent);
  cluster_op(cluster, CL_OP_SCAN_HOLD, 0);
endtask

// A captured bit flipped in the chains and in the scoreboard
task automatic scan_fault(input int unsigned cluster, input hw_ref_scan run,
                          input int unsigned pattern, input int unsigned chain,
                          input int unsigned position);
  cluster_op(cluster, CL_OP_SCAN_FAULT, pattern, chain, position);
  run.plant_fault(pattern, chain, position);
  run.set_compare(pattern, chain, position, 1'b1);
endtask

// Packets of a run, built once its faults are planted
task automatic scan_packets(input int unsigned cluster, input hw_ref_scan run,
                            input int unsigned max_slices, inout path_packet_queue_t packets);
  path_packet_queue_t built;
  built = path.scan_run_packets(cluster, run, 1, max_slices);
  foreach (built[i]) packets.push_back(built[i]);
endtask

// Scan host registers after a run
task automatic scan_register_reads(input int unsigned cluster, input hw_ref_scan run,
                                   inout path_packet_queue_t packets);
  scan_log_t entry;
  packets.push_back(read_reg(cluster, cluster_reg(UNIT_SCAN, CREG_SCAN_STATUS), 32'h0,
                             32'h0000_0003));
  packets.push_back(read_reg(cluster, cluster_reg(UNIT_SCAN, CREG_SCAN_PATTERNS),
                             32'(run.patterns), 32'h0000_FFFF));
  packets.push_back(read_reg(cluster, cluster_reg(UNIT_SCAN, CREG_SCAN_FAILS),
                             32'(run.fail_patterns), 32'h0000_FFFF));
  for (int i = 0; i < int'(ScanLogEntries); i++) begin
    entry = run.log_entry(i);
    packets.push_back(read_reg(cluster, cluster_reg(UNIT_SCAN, CREG_SCAN_LOG + 8'(8 * i)),
                               entry.word0));
    packets.push_back(read_reg(cluster, cluster_reg(UNIT_SCAN, CREG_SCAN_LOG + 8'(8 * i + 4)),
                               entry.word1));
  end
endtask

// MBIST registers after a run; logs beyond the reported ones read zero
task automatic mbist_register_reads(input int unsigned cluster, input march_result_t result,
                                    input int unsigned logs, inout path_packet_queue_t packets);
  mbist_fail_fields_t word0;
  packets.push_back(read_reg(cluster, cluster_reg(UNIT_MBIST, CREG_MBIST_STATUS),
                             {28'b0, result.status, 1'b0}, 32'h0000_000F));
  packets.push_back(read_reg(cluster, cluster_reg(UNIT_MBIST, CREG_MBIST_FAILS),
                             32'(result.count), 32'h000F_FFFF));
  for (int i = 0; i < int'(MbistFailReports); i++) begin
    if (logs < MbistFailReports && i != 0 && i != int'(MbistFailReports) - 1 &&
        i != result.fails.size()) begin
      continue;
    end
    word0 = '0;
    if (i < result.fails.size()) begin
      word0.sram = result.fails[i].sram;
      word0.row  = result.fails[i].row;
      word0.col  = result.fails[i].col;
    end
    packets.push_back(read_reg(cluster, cluster_reg(UNIT_MBIST, CREG_MBIST_LOG + 8'(8 * i)),
                               word0));
    packets.push_back(read_reg(cluster, cluster_reg(UNIT_MBIST, CREG_MBIST_LOG + 8'(8 * i + 4)),
                               (i < result.fails.size()) ? result.fails[i].bits : 32'h0));
  end
endtask

// Round-robin merge of per-cluster packet lists
task automatic interleave(input path_packet_queue_t lists[Clusters],
                          inout path_packet_queue_t merged);
  bit more;
  int unsigned index;
  index = 0;
  do begin
    more = 1'b0;
    for (int c = 0; c < Clusters; c++) begin
      if (index < lists[c].size()) begin
        merged.push_back(lists[c][index]);
        more = 1'b1;
      end
    end
    index++;
  end while (more);
endtask
