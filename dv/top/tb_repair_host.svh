// ============================================================================
// tb_repair_host.svh  Repair models, steps and checks of the repair tests
// ============================================================================

// ============================================================================
// Models
// ============================================================================

hw_ref_alloc      alloc;
hw_ref_fuse_image image;
hw_ref_lrc        lrc[Clusters];
hw_ref_bira_rules rules;
hw_ref_bira       solver;

// Expected LRC_COUNTS fields per cluster; -1 leaves a field uncompared
int               expect_dropped[Clusters];
int               expect_resends[Clusters];
int               expect_discards[Clusters];

// Chain loads the cluster models had counted at the last fabric reset
int unsigned      loads_at_reset[Clusters];

// Reports sent and dropped since the last fabric reset, for SCHED_STATUS
int unsigned      reports_total;
int unsigned      reports_dropped;

// Fuse-done interrupts the model had raised when the status bit was last cleared
int unsigned      fuse_done_cleared;

// Values of the last batch of cluster register reads
logic [31:0]      batch_values[$];

// Cycles of the last power fall and of the last power good at each cluster's pins
longint unsigned  power_fall_cycle[Clusters];
longint unsigned  power_rise_cycle[Clusters];

task automatic repair_init();
  image = new(FuseRecords);
  alloc = new(MeshX, MeshY, Srams, FuseRecords);
  rules = new();
  solver = new();
  for (int c = 0; c < Clusters; c++) begin
    lrc[c]              = new(c, Srams);
    expect_dropped[c]   = 0;
    expect_resends[c]   = 0;
    expect_discards[c]  = 0;
    loads_at_reset[c]   = 0;
    power_fall_cycle[c] = 0;
    power_rise_cycle[c] = 0;
  end
  reports_total     = 0;
  reports_dropped   = 0;
  fuse_done_cleared = 0;

  // Status sweeps of the shared steps know nothing of reports without a
  // reservation, so this testbench makes its own
  sweep_every = '1;
  expect_boot();
endtask

// Boot read and distribution as the model sees the fuse image
function automatic void expect_boot();
  logic [31:0] raw[];
  raw = new[FuseRecords];
  foreach (raw[r]) raw[r] = image.read(r);
  alloc.boot(raw);
  foreach (alloc.boot_msgs[i]) begin
    spare_grant_fields_t fields;
    if (alloc.boot_msgs[i].mtype != MSG_BOOT_RECORD) continue;
    fields = spare_grant_fields_t'(alloc.boot_msgs[i].fields);
    lrc[alloc.boot_msgs[i].cluster].boot_record(fields.repair);
  end
endfunction

function automatic void sync_reports(int unsigned cluster);
  while (lrc[cluster].reports.size() != 0) begin
    path.expect_report(cluster, lrc[cluster].reports.pop_front());
    reports_total++;
  end
endfunction

// Requests of a cluster's current result, answered by the allocator model in
// this order
function automatic void decide_requests(int unsigned cluster);
  repair_t     value;
  logic [7:0]  number;
  alloc_msg_t  answer;
  while (lrc[cluster].next_request(value, number)) begin
    void'(alloc.request(alloc.req_payload(cluster, number, value), 1, answer));
    if (answer.mtype == MSG_SPARE_GRANT) begin
      lrc[cluster].granted();
    end else begin
      spare_refuse_fields_t fields;
      fields = spare_refuse_fields_t'(answer.fields);
      lrc[cluster].refused(fields.reason);
    end
  end
  sync_reports(cluster);
endfunction

function automatic logic [31:0] setting_value(int unsigned quota, int unsigned cap);
  alloc_setting_t setting;
  setting       = '0;
  setting.quota = OwnedWidth'(quota);
  setting.cap   = OwnedWidth'(cap);
  return setting;
endfunction

function automatic logic [RegAddrWidth-1:0] lrc_reg(logic [7:0] offset);
  return cluster_reg(UNIT_LRC, offset);
endfunction

// ============================================================================
// Power and fabric reset
// ============================================================================

// Switched between clock edges, so the synchronizer sees an asynchronous edge
task automatic power_off(input int unsigned cluster);
  @(posedge clk);
  #0.7;
  power_on[cluster]         = 1'b0;
  power_fall_cycle[cluster] = cycle;
  for (int s = 0; s < Srams; s++) begin
    if (march_models.exists(cluster * MaxSrams + s)) march_models[cluster * MaxSrams + s].forget_contents();
  end
  note($sformatf("cluster %0d switched off at cycle %0d", cluster, cycle));
endtask

task automatic power_up(input int unsigned cluster);
  @(posedge clk);
  #0.9;
  power_on[cluster] = 1'b1;
  wait (pwr_ok[cluster] === 1'b1);
  power_rise_cycle[cluster] = cycle;
  note($sformatf("cluster %0d power good at cycle %0d", cluster, cycle));
endtask

// rst_ni low for some cycles with every model reset; the fuse macro, the
// cluster SRAMs and their wrappers keep their contents
task automatic fabric_reset(input int unsigned low_cycles = 16);
  @(posedge clk);
  #0.4;
  rst_n = 1'b0;
  note($sformatf("fabric reset at cycle %0d", cycle));
  hub.reset();
  path.reset();
  alloc.reset();
  foreach (lrc[c]) lrc[c].reset();
  foreach (inj_error[host]) inj_error[host] = 0;
  for (int c = 0; c < Clusters; c++) cluster_op(c, CL_OP_FORGET_PARTIAL);
  reports_total   = 0;
  reports_dropped = 0;
  fuse_done_cleared = 0;
  repeat (low_cycles) @(posedge clk);
  for (int c = 0; c < Clusters; c++) begin
    loads_at_reset[c] = u_harness.chain_loads[c];
    shift_seen[c]     = 1'b0;
  end
  u_harness.u_fuse.clear_log();
  expect_boot();
  #(real'(ClkHalfPs) / 1000.0);
  rst_n = 1'b1;
  reset_release_cycle = cycle;
endtask

// ============================================================================
// Steps, run in a process of their own
// ============================================================================

typedef enum int unsigned {
  STEP_WAIT_ALLOC_BOOT,
  STEP_WAIT_LRC_BOOT,
  STEP_COMMIT,
  STEP_WAIT_LRC_IDLE,
  STEP_WAIT_FUSE,
  STEP_PLAN,
  STEP_QUIET
} repair_step_e;

// Sequencing steps. They call the batch and register-check processes below,
// which call neither them nor each other, so no process waits on itself.
repair_step_e           step_kind;
host_e                  step_host;
logic [MaxClusters-1:0] step_clusters;
int unsigned            step_cluster;
int unsigned            step_sram;
int unsigned            step_first;
int unsigned            step_second;
bit                     step_flag;
string                  step_where;
hw_path_packet          step_packet;
march_result_t          step_march;
bira_result_t           step_result;
int unsigned            step_calls = 0;
int unsigned            step_returns = 0;

initial begin : step_process
  forever begin
    wait (step_calls != step_returns);
    case (step_kind)
      STEP_WAIT_ALLOC_BOOT: do_wait_alloc_boot();
      STEP_WAIT_LRC_BOOT:   do_wait_lrc_boot(step_host, step_clusters);
      STEP_COMMIT:          do_commit(step_host, step_first, step_second, step_flag);
      STEP_WAIT_LRC_IDLE:   do_wait_lrc_idle(step_host, step_clusters);
      STEP_WAIT_FUSE:       do_wait_fuse(step_host);
      STEP_PLAN:            do_plan(step_cluster, step_sram, step_first, step_second, step_flag,
                                    step_packet, step_march, step_result);
      default:              do_quiet(step_host, step_where);
    endcase
    step_returns++;
  end
end

task automatic step_claim();
  while (step_returns != step_calls) wait (step_returns == step_calls);
endtask

task automatic step_run(input repair_step_e kind);
  int unsigned ticket;
  step_kind = kind;
  ticket    = ++step_calls;
  wait (step_returns >= ticket);
endtask

// Whole-state check
host_e       state_host;
string       state_where;
int unsigned state_calls = 0;
int unsigned state_returns = 0;

initial begin : state_process
  forever begin
    wait (state_calls != state_returns);
    do_check_state(state_host, state_where);
    state_returns++;
  end
end

// Batches of cluster register reads
host_e              batch_host;
path_packet_queue_t batch_packets;
int unsigned        batch_calls = 0;
int unsigned        batch_returns = 0;

initial begin : batch_process
  forever begin
    wait (batch_calls != batch_returns);
    do_batch(batch_host, batch_packets);
    batch_returns++;
  end
end

// Allocator registers against the model
host_e       regs_host;
string       regs_where;
int unsigned regs_calls = 0;
int unsigned regs_returns = 0;

initial begin : regs_process
  forever begin
    wait (regs_calls != regs_returns);
    do_check_alloc_registers(regs_host, regs_where);
    regs_returns++;
  end
end

function automatic logic [MaxClusters-1:0] all_clusters();
  return MaxClusters'((64'(1) << Clusters) - 1);
endfunction

function automatic logic [MaxClusters-1:0] one_cluster(int unsigned cluster);
  return MaxClusters'(1) << cluster;
endfunction

task automatic wait_alloc_boot();
  step_claim();
  step_run(STEP_WAIT_ALLOC_BOOT);
endtask

task automatic wait_lrc_boot(input host_e host, input logic [MaxClusters-1:0] clusters);
  step_claim();
  step_host     = host;
  step_clusters = clusters;
  step_run(STEP_WAIT_LRC_BOOT);
endtask

task automatic commit_settings(input host_e host, input int unsigned quota,
                               input int unsigned cap, input bit accepted = 1'b1);
  step_claim();
  step_host   = host;
  step_first  = quota;
  step_second = cap;
  step_flag   = accepted;
  step_run(STEP_COMMIT);
endtask

task automatic wait_lrc_idle(input host_e host, input logic [MaxClusters-1:0] clusters);
  step_claim();
  step_host     = host;
  step_clusters = clusters;
  step_run(STEP_WAIT_LRC_IDLE);
endtask

task automatic wait_fuse(input host_e host);
  step_claim();
  step_host = host;
  step_run(STEP_WAIT_FUSE);
endtask

task automatic check_state(input host_e host, input string where);
  int unsigned ticket;
  while (state_returns != state_calls) wait (state_returns == state_calls);
  state_host  = host;
  state_where = where;
  ticket      = ++state_calls;
  wait (state_returns >= ticket);
endtask

task automatic batch_read(input host_e host, input hw_path_packet packets[$]);
  int unsigned ticket;
  while (batch_returns != batch_calls) wait (batch_returns == batch_calls);
  batch_host    = host;
  batch_packets = packets;
  ticket        = ++batch_calls;
  wait (batch_returns >= ticket);
endtask

task automatic check_alloc_registers(input host_e host, input string where);
  int unsigned ticket;
  while (regs_returns != regs_calls) wait (regs_returns == regs_calls);
  regs_host  = host;
  regs_where = where;
  ticket     = ++regs_calls;
  wait (regs_returns >= ticket);
endtask

// One cluster register, read back whatever it holds
task automatic read_cluster(input host_e host, input int unsigned cluster,
                            input logic [RegAddrWidth-1:0] addr, output logic [31:0] value);
  hw_path_packet packets[$];
  packets.push_back(read_reg(cluster, addr, 32'h0, 32'h0));
  batch_read(host, packets);
  value = batch_values[0];
endtask

// MBIST run of one SRAM with everything that follows it predicted: the
// March answers, the analysis, the cache's requests and, with decide set,
// the allocator's answers in request order
task automatic plan_mbist(input int unsigned cluster, input int unsigned sram,
                          input int unsigned row_bits, input int unsigned col_bits,
                          input bit decide, output hw_path_packet packet);
  step_claim();
  step_cluster = cluster;
  step_sram    = sram;
  step_first   = row_bits;
  step_second  = col_bits;
  step_flag    = decide;
  step_run(STEP_PLAN);
  packet = step_packet;
endtask

task automatic quiet(input host_e host, input string where);
  step_claim();
  step_host  = host;
  step_where = where;
  step_run(STEP_QUIET);
endtask

// Fence steps of one cluster. They call only register accesses, and run in
// a process of their own to keep the sequencing process short.
typedef enum int unsigned {
  FENCE_WAIT_FENCED,
  FENCE_RELEASE,
  FENCE_RELEASE_HELD,
  FENCE_WAIT_ACTIVE,
  FENCE_CHECK_UNFENCED
} fence_step_e;

fence_step_e fence_kind;
host_e       fence_host;
int unsigned fence_cluster;
string       fence_where;
int unsigned fence_calls = 0;
int unsigned fence_returns = 0;

initial begin : fence_process
  forever begin
    wait (fence_calls != fence_returns);
    case (fence_kind)
      FENCE_WAIT_FENCED:  do_wait_fenced(fence_host, fence_cluster, fence_where);
      FENCE_RELEASE:      do_release(fence_host, fence_cluster, fence_where);
      FENCE_RELEASE_HELD: do_release_held(fence_host, fence_cluster, fence_where);
      FENCE_WAIT_ACTIVE:  do_wait_active(fence_host, fence_cluster, fence_where);
      default:            do_check_unfenced(fence_host, fence_cluster, fence_where);
    endcase
    fence_returns++;
  end
end

task automatic fence_step(input fence_step_e kind, input host_e host, input int unsigned cluster,
                          input string where);
  int unsigned ticket;
  while (fence_returns != fence_calls) wait (fence_returns == fence_calls);
  fence_kind    = kind;
  fence_host    = host;
  fence_cluster = cluster;
  fence_where   = where;
  ticket        = ++fence_calls;
  wait (fence_returns >= ticket);
endtask

// Drained and FENCED by the power fall, with the fence interrupt cleared
task automatic wait_fenced(input host_e host, input int unsigned cluster, input string where);
  fence_step(FENCE_WAIT_FENCED, host, cluster, where);
endtask

// Release written before the chain is loaded, so it must stay pending
task automatic write_release(input host_e host, input int unsigned cluster, input string where);
  fence_step(FENCE_RELEASE, host, cluster, where);
endtask

// Release still pending while the load that follows power-up shifts
task automatic check_release_held(input host_e host, input int unsigned cluster,
                                  input string where);
  fence_step(FENCE_RELEASE_HELD, host, cluster, where);
endtask

task automatic wait_active(input host_e host, input int unsigned cluster, input string where);
  fence_step(FENCE_WAIT_ACTIVE, host, cluster, where);
endtask

// ACTIVE with no cause, and a release refused
task automatic check_unfenced(input host_e host, input int unsigned cluster, input string where);
  fence_step(FENCE_CHECK_UNFENCED, host, cluster, where);
endtask

// ============================================================================
// Fencing
// ============================================================================

// CL_CTRL[c] as read
typedef struct packed {
  logic [17:0]  zero_high;
  job_state_e   job_state;
  logic [3:0]   units;
  logic [3:0]   causes;
  logic         zero_low;
  logic         pending;
  fence_state_e state;
} cl_ctrl_read_t;

localparam logic [3:0]  CausePower    = 4'b0001;
localparam logic [31:0] ReleaseBit    = 32'h0000_0001;
localparam int unsigned FenceLimit    = 20_000;
localparam int unsigned ReleaseLimit  = 40_000;
localparam int unsigned LoadStartWait = 1_000;
localparam int unsigned FencePollGap  = 20;

function automatic logic [31:0] fence_word(fence_state_e state, bit pending, logic [3:0] causes);
  cl_ctrl_read_t word;
  word         = '0;
  word.state   = state;
  word.pending = pending;
  word.causes  = causes;
  return word;
endfunction

function automatic logic [RegAddrWidth-1:0] cl_ctrl_reg(int unsigned cluster);
  return REG_CL_CTRL + RegAddrWidth'(4 * cluster);
endfunction

function automatic logic [RegAddrWidth-1:0] cl_status_reg(int unsigned cluster);
  return REG_CL_STATUS + RegAddrWidth'(4 * cluster);
endfunction

// The chain load that power good started has pulsed update at the pins
function automatic bit chain_reloaded(int unsigned cluster);
  return power_on[cluster] && pwr_ok[cluster] === 1'b1 &&
         last_update_cycle[cluster] > power_rise_cycle[cluster];
endfunction

// CL_STATUS of a cluster with nothing in flight. Bit 12 is compared only
// with compare_loaded set, because one simulator turns an x passed for
// "any" into a random value. The units field is compared without its SCAN
// bit, which is not a command unit.
function automatic string cl_status_problem(int unsigned cluster, logic [31:0] value, bit power,
                                            bit fenced, bit compare_loaded, bit loaded);
  bit [3:0] units;
  units = value[11:8];
  if (value[0] !== power) return $sformatf("power good %b, expected %b", value[0], power);
  if (value[1] !== fenced) return $sformatf("fenced %b, expected %b", value[1], fenced);
  if (compare_loaded && value[12] !== loaded) begin
    return $sformatf("chain loaded %b, expected %b", value[12], loaded);
  end
  if (path.cluster_idle(cluster) &&
      (value[4:2] != 3'(CtrlQueuePackets) || value[7:5] != 3'(ScanQueuePackets))) begin
    return $sformatf("credits CTRL %0d SCAN %0d, expected all home", value[4:2], value[7:5]);
  end
  if ((units & ~path.units_open(cluster) & 4'b1101) != 0) begin
    return $sformatf("units %04b outstanding, model has %04b open", units,
                     path.units_open(cluster));
  end
  if (value[31:13] != '0) return "bits above [12] set";
  return "";
endfunction

// A command that the NI answers itself while its cluster is fenced or off
function automatic hw_path_packet sunk_command(int unsigned cluster, msg_type_e mtype,
                                               unit_e unit, logic [FieldsWidth-1:0] fields,
                                               int unsigned max_answers, status_e status);
  logic [TagWidth-1:0] tag;
  hw_path_packet       packet;
  tag    = new_tag(cluster);
  packet = path.command($sformatf("%s c%0d answered %s by the NI", mtype.name(), cluster,
                                  status.name()), cluster, mtype, tag, unit, fields, 1,
                        max_answers);
  packet.answers.push_back(hw_ref_path::expect_entry(cluster, MSG_COMPL, tag,
                                                     hw_ref_path::compl_word(unit, status)));
  return packet;
endfunction

function automatic hw_path_packet sunk_read(int unsigned cluster, logic [RegAddrWidth-1:0] addr,
                                            status_e status);
  reg_cmd_fields_t fields;
  fields      = '0;
  fields.addr = addr;
  return sunk_command(cluster, MSG_REG_RD, UNIT_REGS, fields, 1, status);
endfunction

function automatic hw_path_packet sunk_mbist(int unsigned cluster, int unsigned sram,
                                             status_e status);
  return sunk_command(cluster, MSG_MBIST_RUN, UNIT_MBIST,
                      hw_ref_path::mbist_fields(sram, 4, 2, MARCH_C_MINUS, 1),
                      MbistFailReports + 1, status);
endfunction

// ============================================================================
// Step bodies
// ============================================================================

task automatic do_wait_alloc_boot();
  logic [31:0]     value;
  longint unsigned start;
  bit              in_order;
  start = cycle;
  do begin
    host_read(HOST_APB, REG_ALLOC_STATUS, value, "ALLOC_STATUS");
    if (!value[0]) repeat (50) @(posedge clk);
  end while (!value[0] && cycle - start < 400_000);
  check(value[0], $sformatf("allocator boot not done %0d cycles after reset, ALLOC_STATUS %08h",
                            cycle - start, value));
  alloc.boot_done = 1'b1;
  note($sformatf("allocator boot done by cycle %0d, %0d cycles after reset", cycle,
                 cycle - reset_release_cycle));

  // The boot read is one read of every record, in record order
  in_order = (u_harness.u_fuse.ops.size() == FuseRecords);
  foreach (u_harness.u_fuse.ops[i]) begin
    if (u_harness.u_fuse.ops[i].write || u_harness.u_fuse.ops[i].record != RecordWidth'(i)) in_order = 1'b0;
  end
  check(in_order, $sformatf("boot read of %0d records: %0d fuse operations, not one read of each in order",
                            FuseRecords, u_harness.u_fuse.ops.size()));
  u_harness.u_fuse.clear_log();
  check_alloc_registers(HOST_APB, "after the boot read");
endtask

task automatic do_wait_lrc_boot(input host_e host, input logic [MaxClusters-1:0] clusters);
  logic [31:0]     value;
  lrc_status_t     status;
  longint unsigned start;
  for (int c = 0; c < Clusters; c++) begin
    if (!clusters[c]) continue;
    lrc[c].finish_boot();
    if (!power_on[c]) continue;
    start = cycle;
    forever begin
      read_cluster(host, c, lrc_reg(CREG_LRC_STATUS), value);
      status = lrc_status_t'(value);
      if (status.boot_done && status.chain_loaded && !status.reload_pending) break;
      if (cycle - start > 100_000) begin
        fail($sformatf("cluster %0d: cache boot not finished, LRC_STATUS %08h", c, value));
        break;
      end
      repeat (100) @(posedge clk);
    end
  end
endtask

task automatic do_commit(input host_e host, input int unsigned quota, input int unsigned cap,
                         input bit accepted);
  logic [31:0]     value;
  longint unsigned    start;
  bit                 ok;
  alloc_ctrl_t        ctrl;
  alloc_fuse_ctrl_t   fuse_ctrl;
  alloc_fuse_timing_t timing;

  // Records are programmed behind their grants, at the macro's minimum times
  timing               = '0;
  timing.read_strobe   = FuseStrobeWidth'(FuseReadStrobeMin);
  timing.program_pulse = FusePulseWidth'(FusePulseMin);
  timing.recovery      = FuseRecoveryWidth'(FuseRecoveryMin);
  host_write(host, REG_ALLOC_FUSE_TIMING, 32'(timing), "ALLOC_FUSE_TIMING");
  check(alloc.write_timing(32'(timing)), "the model refuses the fuse timing");
  fuse_ctrl                  = '0;
  fuse_ctrl.program_on_grant = 1'b1;
  host_write(host, REG_ALLOC_FUSE_CTRL, 32'(fuse_ctrl), "ALLOC_FUSE_CTRL");
  alloc.write_fuse_ctrl(32'(fuse_ctrl));
  for (int c = 0; c < Clusters; c++) begin
    host_write(host, REG_ALLOC_SETTING + 12'(4 * c), setting_value(quota, cap),
               $sformatf("ALLOC_SETTING[%0d]", c));
    alloc.write_setting(c, setting_value(quota, cap));
  end
  ctrl        = '0;
  ctrl.commit = 1'b1;
  host_write(host, REG_ALLOC_CTRL, 32'(ctrl), "ALLOC_CTRL commit");
  ok = alloc.commit();
  check(ok == accepted, $sformatf("settings quota %0d cap %0d: model %s the commit", quota, cap,
                                  ok ? "accepts" : "rejects"));
  start = cycle;
  do begin
    host_read(host, REG_ALLOC_STATUS, value, "ALLOC_STATUS");
  end while (value[6] && cycle - start < 10_000);
  check_alloc_registers(host, $sformatf("after the commit of quota %0d cap %0d", quota, cap));
  note($sformatf("settings quota %0d cap %0d %s", quota, cap, ok ? "committed" : "rejected"));
endtask

task automatic do_wait_lrc_idle(input host_e host, input logic [MaxClusters-1:0] clusters);
  logic [31:0]     value;
  lrc_status_t     status;
  longint unsigned start;
  for (int c = 0; c < Clusters; c++) begin
    if (!clusters[c] || !power_on[c]) continue;
    start = cycle;
    forever begin
      read_cluster(host, c, lrc_reg(CREG_LRC_STATUS), value);
      status = lrc_status_t'(value);
      if (status.boot_done && !status.outstanding && !status.busy && status.chain_loaded &&
          !status.reload_pending && status.seq == lrc[c].seq) begin
        break;
      end
      if (cycle - start > 200_000) begin
        fail($sformatf("cluster %0d: cache not idle, LRC_STATUS %08h, expected sequence %02h", c,
                       value, lrc[c].seq));
        break;
      end
      repeat (100) @(posedge clk);
    end
  end
endtask

// Programming ends, then its operations and the fuse contents are compared
task automatic do_wait_fuse(input host_e host);
  logic [31:0]     value;
  logic [31:0]     counts;
  longint unsigned start;
  alloc_fuse_op_t  expected[$];
  bit              same;
  start = cycle;
  do begin
    host_read(host, REG_ALLOC_STATUS, value, "ALLOC_STATUS");
    host_read(host, REG_ALLOC_COUNTS, counts, "ALLOC_COUNTS");
    if (value[5] || counts[31:24] != 0) repeat (200) @(posedge clk);
  end while ((value[5] || counts[31:24] != 0) && cycle - start < 400_000);
  check(!value[5] && counts[31:24] == 0,
        $sformatf("fuse programming not done: ALLOC_STATUS %08h ALLOC_COUNTS %08h", value,
                  counts));

  alloc.program_all(image, expected);
  same = (expected.size() == u_harness.u_fuse.ops.size());
  foreach (expected[i]) begin
    if (i >= u_harness.u_fuse.ops.size()) break;
    if (expected[i].write != u_harness.u_fuse.ops[i].write || expected[i].record != u_harness.u_fuse.ops[i].record ||
        (expected[i].write && expected[i].bit_index != u_harness.u_fuse.ops[i].bit_index)) begin
      if (same) begin
        fail($sformatf("fuse operation %0d: %s record %0d bit %0d, expected %s record %0d bit %0d",
                       i, u_harness.u_fuse.ops[i].write ? "write" : "read", u_harness.u_fuse.ops[i].record,
                       u_harness.u_fuse.ops[i].bit_index, expected[i].write ? "write" : "read",
                       expected[i].record, expected[i].bit_index));
      end
      same = 1'b0;
    end
  end
  check(same, $sformatf("fuse programming: %0d operations, the model expects %0d", u_harness.u_fuse.ops.size(),
                        expected.size()));
  note($sformatf("fuse programming done by cycle %0d: %0d operations, %0d records programmed",
                 cycle, u_harness.u_fuse.ops.size(), alloc.programmed));
  u_harness.u_fuse.clear_log();

  // Interrupt bit 7 raised once programming ends; bit 6 never in these tests
  host_read(host, REG_IRQ_STATUS, value, "IRQ_STATUS");
  check(value[IRQ_FUSE_DONE] == (alloc.done_raises > fuse_done_cleared),
        $sformatf("IRQ_STATUS %08h: fuse-done bit, model raised it %0d times since cleared", value,
                  alloc.done_raises - fuse_done_cleared));
  check(!value[IRQ_ALLOC_ERROR], $sformatf("IRQ_STATUS %08h: allocator error", value));
  if (value[IRQ_FUSE_DONE]) begin
    host_write(host, REG_IRQ_STATUS, 32'(1) << IRQ_FUSE_DONE, "IRQ_STATUS clear");
    fuse_done_cleared = alloc.done_raises;
  end
endtask

// Reads run as one batch; their values follow in batch_values
task automatic do_batch(input host_e host, input hw_path_packet packets[$]);
  int unsigned first;
  first = cq_history.size();
  run_packets(host, packets);
  batch_values.delete();
  foreach (packets[i]) begin
    logic [31:0] value;
    bit          found;
    value = 'x;
    found = 1'b0;
    for (int h = int'(cq_history.size()) - 1; h >= int'(first); h--) begin
      if (cq_history[h].cluster == packets[i].cluster && cq_history[h].tag == packets[i].tag &&
          cq_history[h].mtype == MSG_RD_DATA) begin
        value = cq_history[h].fields;
        found = 1'b1;
        break;
      end
    end
    check(found, $sformatf("%s: no RD_DATA", packets[i].name));
    batch_values.push_back(value);
  end
endtask

task automatic do_plan(input int unsigned cluster, input int unsigned sram,
                       input int unsigned row_bits, input int unsigned col_bits, input bit decide,
                       output hw_path_packet packet, output march_result_t result,
                       output bira_result_t analysis);
  march_program_t none;
  logic [3:0]     used;
  bira_verdict_e  verdict;
  string          reason;
  foreach (none[i]) none[i] = '0;
  march_model(cluster, sram).set_repair(lrc[cluster].chain_word(sram));
  mbist_packet(cluster, sram, row_bits, col_bits, MARCH_C_MINUS, 1, none, packet, result);
  analysis = '0;
  if (result.status != STATUS_OK && result.status != STATUS_FAIL) return;

  used     = lrc[cluster].spare_used(sram);
  analysis = rules.predict(sram, result.fails, used);
  solver.clear(used);
  foreach (result.fails[i]) solver.add_word(result.fails[i]);
  verdict = solver.check(analysis, sram, reason);
  check(verdict inside {BIRA_NO_FAIL_OK, BIRA_REPAIRED, BIRA_AGREED},
        $sformatf("cluster %0d SRAM %0d: predicted analysis judged %s by the solver: %s", cluster,
                  sram, verdict.name(), reason));
  lrc[cluster].take_result(analysis);
  note($sformatf("cluster %0d SRAM %0d analysis: %s rows %02b (%0d %0d) columns %02b (%0d %0d)",
                 cluster, sram, analysis.unrepairable ? "unrepairable" : "repairable",
                 analysis.row_en, analysis.row[0], analysis.row[1], analysis.col_en,
                 analysis.col[0], analysis.col[1]));
  if (decide) decide_requests(cluster);
  sync_reports(cluster);
endtask

// ============================================================================
// Fence steps
// ============================================================================

task automatic do_wait_fenced(input host_e host, input int unsigned cluster, input string where);
  logic [31:0]     value;
  cl_ctrl_read_t   ctrl;
  longint unsigned start;
  string           problem;

  // Drain, then FENCED
  start = cycle;
  forever begin
    host_read(host, cl_ctrl_reg(cluster), value, "CL_CTRL");
    ctrl = cl_ctrl_read_t'(value);
    if (ctrl.state == FENCE_FENCED || cycle - start > FenceLimit) break;
    repeat (FencePollGap) @(posedge clk);
  end
  note($sformatf("%s: cluster %0d FENCED by cycle %0d, %0d cycles after power fell", where,
                 cluster, cycle, cycle - power_fall_cycle[cluster]));
  check(value == fence_word(FENCE_FENCED, 1'b0, CausePower),
        $sformatf("%s: cluster %0d CL_CTRL %08h, expected %08h (FENCED by power)", where,
                  cluster, value, fence_word(FENCE_FENCED, 1'b0, CausePower)));
  host_read(host, cl_status_reg(cluster), value, "CL_STATUS");
  problem = cl_status_problem(cluster, value, power_on[cluster], 1'b1,
                              !power_on[cluster], 1'b0);
  check(problem == "", $sformatf("%s: cluster %0d CL_STATUS %08h: %s", where, cluster, value,
                                 problem));
  host_read(host, REG_FENCE_STATUS, value, "FENCE_STATUS");
  check(value == (32'(1) << cluster),
        $sformatf("%s: FENCE_STATUS %08h, expected cluster %0d alone FENCED", where, value,
                  cluster));

  // Fence interrupt raised, then cleared
  host_read(host, REG_IRQ_STATUS, value, "IRQ_STATUS");
  check(value[IRQ_FENCE], $sformatf("%s: IRQ_STATUS %08h without the fence bit", where, value));
  host_write(host, REG_IRQ_STATUS, 32'(1) << IRQ_FENCE, "IRQ_STATUS clear");
  host_read(host, REG_IRQ_STATUS, value, "IRQ_STATUS");
  check(!value[IRQ_FENCE], $sformatf("%s: IRQ_STATUS %08h, fence bit not cleared", where, value));
endtask

task automatic do_release(input host_e host, input int unsigned cluster, input string where);
  logic [31:0] value;
  host_write(host, cl_ctrl_reg(cluster), ReleaseBit, "CL_CTRL release");
  host_read(host, cl_ctrl_reg(cluster), value, "CL_CTRL");
  check(!chain_reloaded(cluster),
        $sformatf("%s: cluster %0d chain loaded before CL_CTRL was read; the release must come earlier",
                  where, cluster));
  check(value == fence_word(FENCE_FENCED, 1'b1, CausePower),
        $sformatf("%s: cluster %0d CL_CTRL %08h after the release, expected %08h (FENCED, release pending)",
                  where, cluster, value, fence_word(FENCE_FENCED, 1'b1, CausePower)));
endtask

task automatic do_release_held(input host_e host, input int unsigned cluster,
                               input string where);
  logic [31:0]     value;
  logic [31:0]     status;
  longint unsigned start;
  string           problem;

  // The load that power good starts
  start = cycle;
  while (last_shift_cycle[cluster] <= power_rise_cycle[cluster] &&
         cycle - start < LoadStartWait) begin
    @(posedge clk);
  end
  check(last_shift_cycle[cluster] > power_rise_cycle[cluster],
        $sformatf("%s: cluster %0d chain not shifting %0d cycles after power good", where,
                  cluster, LoadStartWait));

  host_read(host, cl_ctrl_reg(cluster), value, "CL_CTRL");
  host_read(host, cl_status_reg(cluster), status, "CL_STATUS");
  check(!chain_reloaded(cluster),
        $sformatf("%s: cluster %0d chain loaded before CL_CTRL was read; the check must come earlier",
                  where, cluster));
  check(value == fence_word(FENCE_FENCED, 1'b1, CausePower),
        $sformatf("%s: cluster %0d CL_CTRL %08h while the chain loads, expected %08h (FENCED, release pending)",
                  where, cluster, value, fence_word(FENCE_FENCED, 1'b1, CausePower)));
  problem = cl_status_problem(cluster, status, 1'b1, 1'b1, 1'b1, 1'b0);
  check(problem == "", $sformatf("%s: cluster %0d CL_STATUS %08h while the chain loads: %s",
                                 where, cluster, status, problem));
endtask

task automatic do_wait_active(input host_e host, input int unsigned cluster, input string where);
  logic [31:0]     value;
  logic [31:0]     held;
  cl_ctrl_read_t   ctrl;
  longint unsigned start;
  int unsigned     wrong;
  string           problem;

  // Every read before the release takes effect shows it pending
  held  = fence_word(FENCE_FENCED, 1'b1, CausePower);
  start = cycle;
  wrong = 0;
  forever begin
    host_read(host, cl_ctrl_reg(cluster), value, "CL_CTRL");
    ctrl = cl_ctrl_read_t'(value);
    if (ctrl.state == FENCE_ACTIVE) break;
    if (value != held) begin
      if (wrong == 0) begin
        fail($sformatf("%s: cluster %0d CL_CTRL %08h before the release took effect, expected %08h",
                       where, cluster, value, held));
      end
      wrong++;
    end
    if (cycle - start > ReleaseLimit) break;
    repeat (FencePollGap) @(posedge clk);
  end
  checks++;
  check(ctrl.state == FENCE_ACTIVE,
        $sformatf("%s: cluster %0d CL_CTRL %08h, not ACTIVE %0d cycles after power good", where,
                  cluster, value, cycle - power_rise_cycle[cluster]));
  if (ctrl.state != FENCE_ACTIVE) return;
  note($sformatf("%s: cluster %0d ACTIVE by cycle %0d, %0d cycles after power good, chain updated at cycle %0d",
                 where, cluster, cycle, cycle - power_rise_cycle[cluster],
                 last_update_cycle[cluster]));

  // The release waits for the chain load that power good started
  check(chain_reloaded(cluster),
        $sformatf("%s: cluster %0d ACTIVE before its chain was loaded after power good (power good at cycle %0d, last update at cycle %0d)",
                  where, cluster, power_rise_cycle[cluster], last_update_cycle[cluster]));
  check(value == '0, $sformatf("%s: cluster %0d CL_CTRL %08h after the release, expected 0",
                               where, cluster, value));
  host_read(host, cl_status_reg(cluster), value, "CL_STATUS");
  problem = cl_status_problem(cluster, value, 1'b1, 1'b0, 1'b1, 1'b1);
  check(problem == "", $sformatf("%s: cluster %0d CL_STATUS %08h after the release: %s", where,
                                 cluster, value, problem));
  host_read(host, REG_FENCE_STATUS, value, "FENCE_STATUS");
  check(value == '0, $sformatf("%s: FENCE_STATUS %08h after the release", where, value));
  host_read(host, REG_IRQ_STATUS, value, "IRQ_STATUS");
  check(!value[IRQ_FENCE], $sformatf("%s: IRQ_STATUS %08h with the fence bit after the release",
                                     where, value));
endtask

task automatic do_check_unfenced(input host_e host, input int unsigned cluster,
                                 input string where);
  logic [31:0] value;
  access_e     result;
  string       problem;
  host_read(host, cl_ctrl_reg(cluster), value, "CL_CTRL");
  check(value == '0, $sformatf("%s: cluster %0d CL_CTRL %08h, expected 0 (ACTIVE, no cause)",
                               where, cluster, value));
  host_read(host, cl_status_reg(cluster), value, "CL_STATUS");
  problem = cl_status_problem(cluster, value, power_on[cluster], 1'b0,
                              !power_on[cluster], 1'b0);
  check(problem == "", $sformatf("%s: cluster %0d CL_STATUS %08h: %s", where, cluster, value,
                                 problem));
  host_read(host, REG_FENCE_STATUS, value, "FENCE_STATUS");
  check(value == '0, $sformatf("%s: FENCE_STATUS %08h, expected no cluster fenced", where,
                               value));
  host_read(host, REG_IRQ_STATUS, value, "IRQ_STATUS");
  check(!value[IRQ_FENCE], $sformatf("%s: IRQ_STATUS %08h with the fence bit", where, value));

  // A release of an ACTIVE cluster is refused with an error
  if (host == HOST_APB) begin
    host_access(host, 1'b1, cl_ctrl_reg(cluster), ReleaseBit, value, result);
    check(result == ACCESS_ERROR,
          $sformatf("%s: release of ACTIVE cluster %0d answered %s, expected PSLVERR", where,
                    cluster, result.name()));
    host_read(host, cl_ctrl_reg(cluster), value, "CL_CTRL");
    check(value == '0, $sformatf("%s: cluster %0d CL_CTRL %08h after the refused release",
                                 where, cluster, value));
  end
endtask

// ============================================================================
// State checks
// ============================================================================

task automatic do_check_alloc_registers(input host_e host, input string where);
  logic [31:0] value;
  host_read(host, REG_ALLOC_STATUS, value, "ALLOC_STATUS");
  check(value == alloc.status_word(alloc.waiting_count() != 0),
        $sformatf("%s: ALLOC_STATUS %08h, expected %08h", where, value,
                  alloc.status_word(alloc.waiting_count() != 0)));
  host_read(host, REG_ALLOC_COUNTS, value, "ALLOC_COUNTS");
  check(value == alloc.counts_word(), $sformatf("%s: ALLOC_COUNTS %08h, expected %08h", where,
                                                value, alloc.counts_word()));
  host_read(host, REG_ALLOC_FUSE, value, "ALLOC_FUSE");
  check(value == alloc.fuse_word(), $sformatf("%s: ALLOC_FUSE %08h, expected %08h", where, value,
                                              alloc.fuse_word()));
  for (int c = 0; c < Clusters; c++) begin
    host_read(host, REG_ALLOC_ACTIVE + 12'(4 * c), value, "ALLOC_ACTIVE");
    check(value == alloc.active_word(c), $sformatf("%s: ALLOC_ACTIVE[%0d] %08h, expected %08h",
                                                   where, c, value, alloc.active_word(c)));
  end
  for (int k = 0; k < (FuseRecords + 15) / 16; k++) begin
    host_read(host, REG_ALLOC_STATE + 12'(4 * k), value, "ALLOC_STATE");
    check(value == alloc.state_word(k), $sformatf("%s: ALLOC_STATE[%0d] %08h, expected %08h",
                                                  where, k, value, alloc.state_word(k)));
  end
  for (int r = 0; r < FuseRecords; r++) begin
    if (alloc.state[r] == RECORD_FREE) continue;
    host_read(host, REG_ALLOC_SHADOW + 12'(4 * r), value, "ALLOC_SHADOW");
    check(((value ^ alloc.shadow[r]) & alloc.shadow_mask[r]) == 0,
          $sformatf("%s: ALLOC_SHADOW[%0d] %08h, expected %08h under %08h", where, r, value,
                    alloc.shadow[r], alloc.shadow_mask[r]));
  end
endtask

// Every register of the allocator and of each powered cache, the fuse
// contents, the wrapper repair registers and the scheduler's counts
task automatic do_check_state(input host_e host, input string where);
  hw_path_packet packets[$];
  int unsigned   base[Clusters];
  logic [31:0]   value;
  int unsigned   fuse_wrong;
  int unsigned        total;
  path_packet_queue_t lists[Clusters];
  logic [31:0]        by_cluster[Clusters][$];

  check_alloc_registers(host, where);
  fuse_wrong = 0;
  total      = 0;
  for (int r = 0; r < FuseRecords; r++) begin
    if (u_harness.u_fuse.contents(r) != image.read(r)) begin
      if (fuse_wrong == 0) begin
        fail($sformatf("%s: fuse record %0d holds %08h, expected %08h", where, r,
                       u_harness.u_fuse.contents(r), image.read(r)));
      end
      fuse_wrong++;
    end
  end
  checks++;

  // Cache registers of every powered cluster in one batch. A cluster takes
  // one register command at a time, so the reads go round the clusters and
  // each cluster's round trip overlaps the others'.
  for (int c = 0; c < Clusters; c++) begin
    base[c] = total;
    if (!power_on[c]) continue;
    lists[c].push_back(read_reg(c, lrc_reg(CREG_LRC_STATUS), 32'h0, 32'h0));
    lists[c].push_back(read_reg(c, lrc_reg(CREG_LRC_LAST), 32'h0, 32'h0));
    lists[c].push_back(read_reg(c, lrc_reg(CREG_LRC_COUNTS), 32'h0, 32'h0));
    lists[c].push_back(read_reg(c, lrc_reg(CREG_LRC_CHAIN), 32'h0, 32'h0));
    lists[c].push_back(read_reg(c, lrc_reg(CREG_LRC_UNREPAIRED), 32'h0, 32'h0));
    if (Srams > 32) lists[c].push_back(read_reg(c, lrc_reg(CREG_LRC_UNREPAIRED + 8'h4), 32'h0,
                                                32'h0));
    for (int i = 0; i < LrcEntries; i++) begin
      lists[c].push_back(read_reg(c, lrc_reg(CREG_LRC_ENTRY + 8'(4 * i)), 32'h0, 32'h0));
    end
    total += lists[c].size();
  end
  interleave(lists, packets);
  batch_read(host, packets);

  // Values back in cluster order
  foreach (packets[i]) by_cluster[packets[i].cluster].push_back(batch_values[i]);
  batch_values.delete();
  for (int c = 0; c < Clusters; c++) begin
    for (int k = 0; k < by_cluster[c].size(); k++) batch_values.push_back(by_cluster[c][k]);
  end

  for (int c = 0; c < Clusters; c++) begin
    int unsigned      at;
    int unsigned      loads;
    logic [31:0]      fuse_seen[$];
    logic [31:0]      fuse_want[$];
    if (!power_on[c]) continue;
    at = base[c];
    check(batch_values[at] == lrc[c].quiet_status(),
          $sformatf("%s: cluster %0d LRC_STATUS %08h, expected %08h", where, c, batch_values[at],
                    lrc[c].quiet_status()));
    check(batch_values[at+1] == lrc[c].last_word(),
          $sformatf("%s: cluster %0d LRC_LAST %08h, expected %08h", where, c,
                    batch_values[at+1], lrc[c].last_word()));
    value = batch_values[at+2];
    check((expect_dropped[c] < 0 || value[7:0] == 8'(expect_dropped[c])) &&
          (expect_resends[c] < 0 || value[15:8] == 8'(expect_resends[c])) &&
          (expect_discards[c] < 0 || value[23:16] == 8'(expect_discards[c])) &&
          value[31:24] == 8'h00,
          $sformatf("%s: cluster %0d LRC_COUNTS %08h, expected dropped %0d resends %0d discarded %0d",
                    where, c, value, expect_dropped[c], expect_resends[c], expect_discards[c]));
    value = batch_values[at+3];
    loads = u_harness.chain_loads[c] - loads_at_reset[c];
    check(value[15:0] == 16'((loads > 16'hFFFF) ? 16'hFFFF : loads) &&
          (loads == 0 || value[31:16] == 16'(u_harness.chain_last_ones[c])),
          $sformatf("%s: cluster %0d LRC_CHAIN %08h, the wrappers saw %0d loads since reset, %0d ones returned in the last",
                    where, c, value, loads, u_harness.chain_last_ones[c]));
    check(batch_values[at+4] == lrc[c].unrepaired[31:0],
          $sformatf("%s: cluster %0d LRC_UNREPAIRED0 %08h, expected %08h", where, c,
                    batch_values[at+4], lrc[c].unrepaired[31:0]));
    at += 5;
    if (Srams > 32) begin
      check(batch_values[at] == lrc[c].unrepaired[63:32],
            $sformatf("%s: cluster %0d LRC_UNREPAIRED1 %08h, expected %08h", where, c,
                      batch_values[at], lrc[c].unrepaired[63:32]));
      at++;
    end

    // Fuse-loaded entries may arrive in any order; every other entry is exact
    for (int i = 0; i < LrcEntries; i++) begin
      value = batch_values[at+i];
      if (lrc[c].state[i] == ENTRY_FUSE) begin
        fuse_want.push_back(lrc[c].entry_word(i));
        fuse_seen.push_back(value);
        check(value[20:18] == 3'(ENTRY_FUSE),
              $sformatf("%s: cluster %0d LRC_ENTRY[%0d] %08h, expected a fuse-loaded entry", where,
                        c, i, value));
      end else begin
        check(value == lrc[c].entry_word(i),
              $sformatf("%s: cluster %0d LRC_ENTRY[%0d] %08h, expected %08h (model:%s)", where, c,
                        i, value, lrc[c].entry_word(i), lrc[c].entries_text()));
      end
    end
    fuse_want.sort();
    fuse_seen.sort();
    foreach (fuse_want[i]) begin
      check(fuse_seen[i] == fuse_want[i],
            $sformatf("%s: cluster %0d fuse-loaded entry %08h, expected %08h (model:%s)", where, c,
                      fuse_seen[i], fuse_want[i], lrc[c].entries_text()));
    end
  end

  // Wrapper repair registers, zero in a cluster without power
  for (int c = 0; c < Clusters; c++) cluster_op(c, CL_OP_SNAPSHOT);
  cluster_settle();
  for (int c = 0; c < Clusters; c++) begin
    int unsigned wrong;
    wrong = 0;
    for (int s = 0; s < Srams; s++) begin
      repair_word_t want;
      want = power_on[c] ? lrc[c].chain_word(s) : '0;
      if (u_harness.active_words[c][s] != want) begin
        if (wrong == 0) begin
          fail($sformatf("%s: cluster %0d SRAM %0d wrapper repair register %010h, expected %010h",
                         where, c, s, u_harness.active_words[c][s], want));
        end
        wrong++;
      end
    end
    checks++;
  end

  // Reports hold their cluster's report entry, so nothing arrives without a
  // reservation and nothing is dropped
  host_read(host, REG_SCHED_STATUS, value, "SCHED_STATUS");
  check(value[15:8] == 8'h00 &&
        value[23:16] == 8'((reports_dropped > 255) ? 255 : reports_dropped) && value[31:24] == 0,
        $sformatf("%s: SCHED_STATUS %08h, expected none without a reservation and %0d dropped",
                  where, value, reports_dropped));
  check(path.reports_open() == 0, $sformatf("%s: %0d expected reports not seen", where,
                                            path.reports_open()));
  note($sformatf("%s: state checked", where));
endtask

// Every answer read, credits home, nothing reserved, no fence
task automatic do_quiet(input host_e host, input string where);
  logic [31:0]     value;
  longint unsigned start;
  bit              calm;
  string           problem;
  check(path.idle(), $sformatf("%s: packets open: %s", where, path.open_text()));

  // The last CREDIT can trail the last answer
  start = cycle;
  do begin
    calm = 1'b1;
    for (int c = 0; c < Clusters; c++) begin
      host_read(host, REG_CL_STATUS + 12'(4 * c), value, $sformatf("CL_STATUS[%0d]", c));
      problem = path.check_cl_status(c, value, 1'b0, 1'b1, pwr_ok[c]);
      if (problem != "") calm = 1'b0;
    end
    if (!calm) repeat (50) @(posedge clk);
  end while (!calm && cycle - start < 4000);
  for (int c = 0; c < Clusters; c++) begin
    host_read(host, REG_CL_STATUS + 12'(4 * c), value, $sformatf("CL_STATUS[%0d]", c));
    problem = path.check_cl_status(c, value, 1'b0, 1'b1, pwr_ok[c]);
    check(problem == "", $sformatf("%s: CL_STATUS[%0d] %08h: %s", where, c, value, problem));
  end
  host_read(host, REG_CQ_STATUS, value, "CQ_STATUS");
  check(value == 32'h0, $sformatf("%s: CQ_STATUS %08h", where, value));
  host_read(host, REG_SCHED_STATUS, value, "SCHED_STATUS");
  check(value[5:0] == 6'h00, $sformatf("%s: SCHED_STATUS %08h with entries reserved", where, value));
  host_read(host, REG_IRQ_STATUS, value, "IRQ_STATUS");
  check(value[IRQ_FENCE] == 1'b0 && value[IRQ_CQ_NONEMPTY] == 1'b0 && value[IRQ_ALLOC_ERROR] == 1'b0,
        $sformatf("%s: IRQ_STATUS %08h", where, value));
endtask
