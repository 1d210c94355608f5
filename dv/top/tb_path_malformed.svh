// ============================================================================
// tb_path_malformed.svh  Malformed commands and scan test mode
// ============================================================================

localparam int unsigned MalformedFlits = 2;
localparam int unsigned CleanSram      = 6;
localparam int unsigned PendingLimit   = 30_000;
localparam int unsigned FenceWaitLimit = 40_000;

// CL_CTRL[c] as read in this group
typedef struct packed {
  logic [17:0]  zero_high;
  job_state_e   job_state;
  logic [3:0]   expired;
  logic [3:0]   causes;
  logic         zero_low;
  logic         pending;
  fence_state_e state;
} path_cl_ctrl_t;

localparam logic [3:0] CauseHostFence = 4'b1000;

function automatic logic [RegAddrWidth-1:0] cluster_hub_reg(logic [RegAddrWidth-1:0] base,
                                                            int unsigned cluster);
  return base + RegAddrWidth'(4 * cluster);
endfunction

// ============================================================================
// Steps
// ============================================================================

// One packet from commit to its last answer. A command that never leaves
// the host's staging ends the test, because the host can inject nothing else.
task automatic run_one(input host_e host, input hw_path_packet packet, output bit stuck);
  int unsigned errors_before;
  errors_before = errors;
  inject(host, packet);
  finish_all(host, PendingLimit);
  stuck = !packet.injected && errors != errors_before;
  if (stuck) note($sformatf("%s still pending, the test stops here", packet.name));
endtask

function automatic hw_path_packet malformed_of(int unsigned cluster, msg_type_e mtype,
                                              status_e status);
  lrc_cmd_fields_t lrc_fields;
  lrc_fields    = '0;
  lrc_fields.op = LRC_OP_CLEAR;
  if (mtype == MSG_MBIST_RUN) begin
    return malformed(cluster, mtype, MalformedFlits,
                     hw_ref_path::mbist_fields(CleanSram % Srams, 3, 1, MARCH_C_MINUS, 1),
                     status);
  end
  return malformed(cluster, mtype, MalformedFlits, lrc_fields, status);
endfunction

// Unit bits, reservations, unanswered messages and fence state once every
// answer has been read, after twice the progress timeout so that a unit
// left outstanding would have drained the cluster
task automatic check_settled(input host_e host, input int unsigned cluster,
                             input fence_state_e state, input logic [3:0] causes,
                             input string where);
  logic [31:0]   value;
  path_cl_ctrl_t ctrl;
  bit            is_fenced;
  is_fenced = (state == FENCE_FENCED);
  repeat (2 * ProgressTimeout) @(posedge clk);

  host_read(host, cluster_hub_reg(REG_CL_STATUS, cluster), value, "CL_STATUS");
  check(value[11:8] == '0, $sformatf("%s: CL_STATUS[%0d] %08h, units %04b still outstanding",
                                     where, cluster, value, value[11:8]));
  check(value[1] == is_fenced && value[4:2] == 3'(CtrlQueuePackets) &&
        value[7:5] == 3'(ScanQueuePackets),
        $sformatf("%s: CL_STATUS[%0d] %08h, expected fenced %b and all credits home", where,
                  cluster, value, is_fenced));

  host_read(host, REG_SCHED_STATUS, value, "SCHED_STATUS");
  check(value[5:0] == '0, $sformatf("%s: SCHED_STATUS %08h, %0d entries still reserved", where,
                                    value, value[5:0]));
  check(value[23:8] == '0,
        $sformatf("%s: SCHED_STATUS %08h, %0d messages without a reservation, %0d dropped",
                  where, value, value[15:8], value[23:16]));

  host_read(host, cluster_hub_reg(REG_CL_CTRL, cluster), value, "CL_CTRL");
  ctrl = path_cl_ctrl_t'(value);
  check(ctrl.state == state && ctrl.causes == causes && ctrl.expired == '0 && !ctrl.pending,
        $sformatf("%s: CL_CTRL[%0d] %08h, expected state %s, causes %04b and no timer expired",
                  where, cluster, value, state.name(), causes));
  host_read(host, REG_FENCE_STATUS, value, "FENCE_STATUS");
  check(value[cluster] == is_fenced && value[16+cluster] == 1'b0,
        $sformatf("%s: FENCE_STATUS %08h for cluster %0d", where, value, cluster));
endtask

task automatic wait_cluster_state(input int unsigned cluster, input fence_state_e state,
                                input string where);
  logic [31:0]     value;
  path_cl_ctrl_t   ctrl;
  longint unsigned start;
  start = cycle;
  do begin
    repeat (poll_gap) @(posedge clk);
    host_read(HOST_APB, cluster_hub_reg(REG_CL_CTRL, cluster), value, "CL_CTRL");
    ctrl = path_cl_ctrl_t'(value);
  end while (ctrl.state != state && cycle - start < FenceWaitLimit);
  check(ctrl.state == state, $sformatf("%s: CL_CTRL[%0d] %08h after %0d cycles, expected %s",
                                       where, cluster, value, cycle - start, state.name()));
endtask

// A malformed command with its answer, then NI_UNKNOWN
task automatic malformed_step(input host_e host, input int unsigned cluster,
                              input msg_type_e mtype, input status_e status,
                              input int unsigned unknown_count, output bit stuck);
  hw_path_packet packet;
  int unsigned   starts;
  starts = run_starts[cluster].size();
  packet = malformed_of(cluster, mtype, status);
  run_one(host, packet, stuck);
  if (stuck) return;
  check(run_starts[cluster].size() == starts,
        $sformatf("%s started a run on the SRAM bus", packet.name));
  if (status == STATUS_FENCED) return;
  run_one(host, read_reg(cluster, cluster_reg(UNIT_REGS, CREG_NI_UNKNOWN), 32'(unknown_count)),
          stuck);
endtask

// A well-formed MBIST_RUN or LRC_CMD to the same cluster
task automatic command_step(input host_e host, input int unsigned cluster,
                            input msg_type_e mtype, output bit stuck);
  march_program_t none;
  march_result_t  result;
  hw_path_packet  packet;
  int unsigned    starts;
  foreach (none[i]) none[i] = '0;
  if (mtype == MSG_LRC_CMD) begin
    run_one(host, lrc_cmd_packet(cluster, LRC_OP_CLEAR, STATUS_OK), stuck);
    return;
  end
  mbist_packet(cluster, CleanSram % Srams, 3, 1, MARCH_C_MINUS, 1, none, packet, result);
  check(result.status == STATUS_OK, "March C- on the clean SRAM fails in the model");
  cluster_settle();
  starts = run_starts[cluster].size();
  run_one(host, packet, stuck);
  if (!stuck) check_bus_run(cluster, starts, packet.name);
endtask

// ============================================================================
// Two-flit MBIST_RUN and LRC_CMD
// ============================================================================

task automatic test_malformed_cmd(input host_e host, input bit mbist, input bit lrc);
  int unsigned cluster;
  int unsigned unknown_count;
  bit          stuck;
  msg_type_e   kinds[$];

  cluster            = (host == HOST_JTAG) ? 1 % Clusters : Clusters - 1;
  unknown_count      = 0;
  ignore_lrc_reports = 1'b0;
  if (mbist) kinds.push_back(MSG_MBIST_RUN);
  if (lrc) kinds.push_back(MSG_LRC_CMD);
  claim(host);

  foreach (kinds[i]) begin
    unknown_count++;
    malformed_step(host, cluster, kinds[i], STATUS_ERROR, unknown_count, stuck);
    if (stuck) return;
    check_settled(host, cluster, FENCE_ACTIVE, '0, {"after the malformed ", kinds[i].name()});
    command_step(host, cluster, kinds[i], stuck);
    if (stuck) return;
    check_settled(host, cluster, FENCE_ACTIVE, '0, {"after the well-formed ", kinds[i].name()});
  end

  if (host == HOST_APB) check_quiet(host, "after the malformed commands");
  release_lock(host);
endtask

// ============================================================================
// The same under a host fence, then release
// ============================================================================

task automatic test_malformed_fenced();
  int unsigned cluster;
  bit          stuck;
  msg_type_e   kinds[$];

  cluster            = 1 % Clusters;
  ignore_lrc_reports = 1'b0;
  kinds              = {MSG_MBIST_RUN, MSG_LRC_CMD};
  claim(HOST_APB);

  host_write(HOST_APB, cluster_hub_reg(REG_CL_CTRL, cluster), 32'h2, "host fence");
  wait_cluster_state(cluster, FENCE_FENCED, "host fence");
  path.set_fenced(cluster, 1'b1);
  host_write(HOST_APB, REG_IRQ_STATUS, 32'(1 << IRQ_FENCE), "IRQ_STATUS clear");

  foreach (kinds[i]) begin
    malformed_step(HOST_APB, cluster, kinds[i], STATUS_FENCED, 0, stuck);
    if (stuck) return;
    check_settled(HOST_APB, cluster, FENCE_FENCED, CauseHostFence,
                  {"fenced, after the malformed ", kinds[i].name()});
  end

  host_write(HOST_APB, cluster_hub_reg(REG_CL_CTRL, cluster), 32'h1, "release");
  wait_cluster_state(cluster, FENCE_ACTIVE, "release");
  path.set_fenced(cluster, 1'b0);
  run_one(HOST_APB, read_reg(cluster, cluster_reg(UNIT_REGS, CREG_NI_UNKNOWN),
                             32'(kinds.size())), stuck);
  if (stuck) return;

  foreach (kinds[i]) begin
    command_step(HOST_APB, cluster, kinds[i], stuck);
    if (stuck) return;
  end
  check_settled(HOST_APB, cluster, FENCE_ACTIVE, '0, "after the release");
  check_quiet(HOST_APB, "after the fenced malformed commands");
  release_lock(HOST_APB);
endtask

// ============================================================================
// Scan test mode from power-up
// ============================================================================

task automatic test_test_mode();
  int unsigned   cluster;
  bit            stuck;
  logic [31:0]   value;
  logic [31:0]   build;
  hw_path_packet packets[$];

  cluster = Clusters - 1;
  build   = {8'b0, 8'(FuseRecords), 8'(Srams), 4'(MeshY), 4'(MeshX)};
  check(test_mode === 1'b1, "test_mode_i low, the row must give +TEST_MODE");

  // Hub registers from both hosts
  claim(HOST_APB);
  host_read(HOST_APB, REG_ID, value, "ID");
  check(value == IdValue, $sformatf("APB ID %08h", value));
  host_read(HOST_JTAG, REG_BUILD, value, "BUILD");
  check(value == build, $sformatf("JTAG BUILD %08h, expected %08h", value, build));
  host_write(HOST_APB, REG_SCRATCH, 32'h7E57_0A5B, "SCRATCH");
  host_read(HOST_JTAG, REG_SCRATCH, value, "SCRATCH");
  check(value == 32'h7E57_0A5B, $sformatf("JTAG SCRATCH %08h after the APB write", value));
  release_lock(HOST_APB);
  claim(HOST_JTAG);
  host_write(HOST_JTAG, REG_SCRATCH, 32'h7E57_17A6, "SCRATCH");
  host_read(HOST_APB, REG_SCRATCH, value, "SCRATCH");
  check(value == 32'h7E57_17A6, $sformatf("APB SCRATCH %08h after the JTAG write", value));
  run_one(HOST_JTAG, read_reg(cluster, cluster_reg(UNIT_REGS, CREG_NI_ID), ni_id_value(cluster),
                              32'h0000_0FFF), stuck);
  release_lock(HOST_JTAG);
  if (stuck) return;

  // Cluster registers and an MBIST run from APB
  claim(HOST_APB);
  packets.push_back(write_reg(cluster, cluster_reg(UNIT_REGS, CREG_NI_SCRATCH), 32'h5CA7_7E57));
  packets.push_back(read_reg(cluster, cluster_reg(UNIT_REGS, CREG_NI_SCRATCH), 32'h5CA7_7E57));
  run_packets(HOST_APB, packets);
  command_step(HOST_APB, cluster, MSG_MBIST_RUN, stuck);
  if (stuck) return;
  check_quiet(HOST_APB, "in scan test mode");
  release_lock(HOST_APB);
endtask

// ============================================================================
// Fabric reset pulse across a JTAG launch in scan test mode
// ============================================================================

realtime     pulse_edge;
realtime     pulse_fall;
realtime     pulse_rise;
int unsigned pulse_cases;

// Distance from t to the nearest TCK edge, on the grid of pulse_edge
function automatic real tck_distance(realtime t);
  real half_ns;
  real offset;
  half_ns = real'(u_harness.u_jtag.half_ps) / 1000.0;
  offset  = t - pulse_edge;
  offset  = offset - half_ns * $floor(offset / half_ns + 0.5);
  return (offset < 0.0) ? -offset : offset;
endfunction

function automatic logic [31:0] expected_build();
  return {8'b0, 8'(FuseRecords), 8'(Srams), 4'(MeshY), 4'(MeshX)};
endfunction

// rst_ni falls 0.7 ns after a clk_i edge: the first edge after the
// Update-DR edge of the next FABRIC scan, or with in_flight the first after
// the launch edge, plus extra_edges. It rises release_ns after the clk_i
// edge that ends the pulse of cycles periods.
task automatic tap_pulse(input bit in_flight, input int unsigned extra_edges,
                         input int unsigned cycles, input real release_ns);
  longint unsigned updates;
  updates = u_harness.u_jtag.update_count;
  wait (u_harness.u_jtag.update_count != updates);
  pulse_edge = $realtime;
  if (in_flight) begin
    @(posedge u_harness.tck);
    pulse_edge = $realtime;
  end
  repeat (extra_edges + 1) @(posedge clk);
  #0.7;
  rst_n      = 1'b0;
  pulse_fall = $realtime;
  hub.reset();
  path.reset();
  foreach (inj_error[host]) inj_error[host] = 0;
  repeat (cycles) @(posedge clk);
  #(release_ns);
  rst_n      = 1'b1;
  pulse_rise = $realtime;
endtask

// One JTAG access across a pulse. Without in_flight the pulse lies between
// Update-DR and the launch edge, and the access must either run as shifted
// or end ABORTED. With in_flight it lies between the launch and the answer,
// and the access must end ABORTED.
task automatic tap_pulse_case(input string what, input bit write, input logic [11:0] addr,
                              input logic [31:0] wdata, input logic [31:0] expected,
                              input bit in_flight, input int unsigned extra_edges,
                              input int unsigned cycles, input real release_ns);
  jtag_status_e status;
  logic [31:0]  rdata;
  logic [31:0]  lock_value;
  logic [31:0]  value;
  int unsigned  saved_polls;
  real          period_ns;
  bit           ran;
  bit           aborted;

  period_ns = 2.0 * real'(u_harness.u_jtag.half_ps) / 1000.0;
  fork
    jtag_fabric_start(write, addr, wdata);
    tap_pulse(in_flight, extra_edges, cycles, release_ns);
  join
  accesses[HOST_JTAG]++;
  note($sformatf("%s: TCK edge at %.2f ns, rst_ni low from %.2f to %.2f ns", what, pulse_edge,
                 pulse_fall, pulse_rise));

  // Stimulus bounds: no rising TCK edge in the pulse, release clear of TCK
  check(pulse_rise < pulse_edge + period_ns - 0.5 && tck_distance(pulse_rise) >= 0.5,
        $sformatf("%s: rst_ni rises %.2f ns after the TCK edge", what, pulse_rise - pulse_edge));
  if (!in_flight)
    check(pulse_rise - pulse_edge <= 11.0,
          $sformatf("%s: rst_ni rises %.2f ns after Update-DR", what, pulse_rise - pulse_edge));

  // One status scan after 12 TCK cycles in Run-Test/Idle
  repeat (12) @(posedge u_harness.tck);
  saved_polls = u_harness.u_jtag.max_polls;
  u_harness.u_jtag.max_polls = 1;
  jtag_fabric_wait(status, rdata);
  u_harness.u_jtag.max_polls = saved_polls;
  if (status == JTAG_BUSY) begin
    fail($sformatf("%s: status BUSY 12 TCK cycles after the launch", what));
    jtag_fabric_wait(status, rdata);
  end
  host_read(HOST_APB, REG_LOCK, lock_value, "LOCK");
  note($sformatf("%s: status %s, read data %08h, LOCK %08h", what, status.name(), rdata,
                 lock_value));

  // Either the access as shifted, or ABORTED with nothing executed
  aborted = status == JTAG_ABORTED && rdata == 32'h0 && lock_value[1:0] == HOST_NONE;
  if (write) begin
    ran = status == JTAG_OK && rdata == 32'h0 && lock_value[1:0] == HOST_JTAG;
  end else begin
    ran = status == JTAG_OK && rdata == expected && lock_value[1:0] == HOST_NONE;
  end
  if (in_flight) begin
    check(aborted, $sformatf("%s: status %s, read data %08h, LOCK %08h, expected %s", what,
                             status.name(), rdata, lock_value, "ABORTED with a free lock"));
  end else begin
    check(aborted || ran, $sformatf("%s: status %s, read data %08h, LOCK %08h, expected %s%s", what,
                                    status.name(), rdata, lock_value,
                                    "ABORTED with a free lock or the access as shifted",
                                    write ? "" : $sformatf(" (%08h)", expected)));
  end
  if (lock_value[1:0] == HOST_JTAG)
    void'(hub.access(HOST_JTAG, 1'b1, REG_LOCK, lock_word(LOCK_OP_CLAIM)));

  // Plain accesses from both hosts
  pulse_cases++;
  if (lock_value[1:0] != HOST_JTAG) claim(HOST_JTAG);
  host_write(HOST_JTAG, REG_SCRATCH, 32'h7A90_0000 + pulse_cases, "SCRATCH");
  host_read(HOST_APB, REG_SCRATCH, value, "SCRATCH");
  check(value == 32'h7A90_0000 + pulse_cases,
        $sformatf("%s: APB reads SCRATCH %08h after the JTAG write", what, value));
  host_read(HOST_JTAG, REG_BUILD, value, "BUILD");
  check(value == expected_build(), $sformatf("%s: JTAG reads BUILD %08h afterwards", what, value));
  release_lock(HOST_JTAG);
endtask

task automatic test_test_mode_tap_pulse();
  logic [31:0]   claim_word;
  logic [31:0]   value;
  hw_path_packet packets[$];
  int unsigned   cluster;

  cluster     = Clusters - 1;
  claim_word  = lock_word(LOCK_OP_CLAIM);
  pulse_cases = 0;
  check(test_mode === 1'b1, "test_mode_i low, the row must give +TEST_MODE");
  host_read(HOST_JTAG, REG_BUILD, value, "BUILD");
  check(value == expected_build(), $sformatf("JTAG BUILD %08h before the pulses", value));

  // Claim across pulses of one and two cycles
  tap_pulse_case("claim, pulse of 1 cycle", 1'b1, REG_LOCK, claim_word, '0, 1'b0, 0, 1, 0.7);
  tap_pulse_case("claim, pulse of 2 cycles", 1'b1, REG_LOCK, claim_word, '0, 1'b0, 0, 2, 0.7);
  tap_pulse_case("claim, pulse of 1 cycle, late release", 1'b1, REG_LOCK, claim_word, '0, 1'b0,
                 0, 1, 2.1);

  // BUILD read across the same pulses
  tap_pulse_case("BUILD read, pulse of 1 cycle", 1'b0, REG_BUILD, '0, expected_build(), 1'b0, 0,
                 1, 0.7);
  tap_pulse_case("BUILD read, pulse of 2 cycles", 1'b0, REG_BUILD, '0, expected_build(), 1'b0, 0,
                 2, 0.7);

  // Claim already launched, early and four edges into the crossing
  tap_pulse_case("claim in flight, first edge", 1'b1, REG_LOCK, claim_word, '0, 1'b1, 0, 1, 0.7);
  tap_pulse_case("claim in flight, fourth edge", 1'b1, REG_LOCK, claim_word, '0, 1'b1, 3, 1,
                 0.7);

  // The path to a cluster still works from JTAG
  claim(HOST_JTAG);
  packets.push_back(write_reg(cluster, cluster_reg(UNIT_REGS, CREG_NI_SCRATCH), 32'h7A90_5C4A));
  packets.push_back(read_reg(cluster, cluster_reg(UNIT_REGS, CREG_NI_SCRATCH), 32'h7A90_5C4A));
  run_packets(HOST_JTAG, packets);
  check_quiet(HOST_JTAG, "after the pulses");
  release_lock(HOST_JTAG);
endtask

// ============================================================================
// Fabric reset pulse walked across a JTAG access in scan test mode
// ============================================================================

// Falls lie within CutWindowNs of the Update-DR edge. The TCK side can hold
// the answer no earlier than the second rising edge after the launch edge,
// CutAnswerNs after Update-DR.
localparam real         CutWindowNs = 62.0;
localparam real         CutAnswerNs = 60.0;
localparam real         CutLaunchNs = 20.0;
localparam int unsigned CutEdges    = 23;

realtime     cut_update;
bit          cut_placed;
string       cut_missing;
int unsigned cut_counts[string];

// Distance from t to the nearest rising TCK edge
function automatic real rising_tck_distance(realtime t);
  real period_ns;
  real offset;
  period_ns = 2.0 * real'(u_harness.u_jtag.half_ps) / 1000.0;
  offset    = t - cut_update;
  offset    = offset - period_ns * $floor(offset / period_ns + 0.5);
  return (offset < 0.0) ? -offset : offset;
endfunction

// Rising TCK edges strictly between two times
function automatic int unsigned rising_tck_between(realtime from, realtime to);
  real period_ns;
  period_ns = 2.0 * real'(u_harness.u_jtag.half_ps) / 1000.0;
  return int'($floor((to - cut_update) / period_ns) - $floor((from - cut_update) / period_ns));
endfunction

// rst_ni falls 0.7 ns after clk_i edge edge_index (0 the first) after the
// Update-DR edge and rises 0.7 ns to 2.1 ns after the edge that ends a pulse
// of cycles periods, at least 1 ns from every rising TCK edge. The release
// offset is drawn at random and moved to the first legal one when it is too
// close. Nothing is placed past the window or without a legal release.
task automatic tap_cut_pulse(input int unsigned edge_index, input int unsigned cycles);
  longint unsigned updates;
  realtime         fall_at;
  realtime         end_edge;
  real             clk_ns;
  real             release_ns;
  bit              found;

  cut_placed  = 1'b0;
  cut_missing = "past the window";
  updates     = u_harness.u_jtag.update_count;
  wait (u_harness.u_jtag.update_count != updates);
  cut_update = $realtime;
  repeat (edge_index + 1) @(posedge clk);
  fall_at = $realtime + 0.7;
  if (fall_at - cut_update > CutWindowNs) return;

  // Release offset
  clk_ns     = 2.0 * real'(clk_half_ps) / 1000.0;
  end_edge   = $realtime + real'(cycles) * clk_ns;
  release_ns = 0.7 + 0.1 * real'($urandom_range(14));
  found      = rising_tck_distance(end_edge + release_ns) >= 1.0;
  for (int step = 0; step <= 14 && !found; step++) begin
    release_ns = 0.7 + 0.1 * real'(step);
    found      = rising_tck_distance(end_edge + release_ns) >= 1.0;
  end
  if (!found) begin
    cut_missing = "no legal release";
    return;
  end

  #0.7;
  rst_n      = 1'b0;
  pulse_fall = $realtime;
  hub.reset();
  path.reset();
  foreach (inj_error[host]) inj_error[host] = 0;
  repeat (cycles) @(posedge clk);
  #(release_ns);
  rst_n      = 1'b1;
  pulse_rise = $realtime;
  cut_placed = 1'b1;
endtask

// One LOCK claim or BUILD read with a pulse at one placement. Interface
// Specification, sections 4 and 9.3, gives the outcome: a pulse that falls
// before the launch edge refuses the launch, and one that falls while the
// request is high clears it, so both end ABORTED with nothing executed. A
// pulse that falls after the second rising TCK edge past the launch may
// find the answer already taken, and the specification leaves open whether
// the access then ends OK or ABORTED, so both are accepted there. The fabric
// reset frees the lock in every case. Without a pulse the access runs as
// shifted.
task automatic tap_cut_case(input bit write, input int unsigned edge_index,
                            input int unsigned cycles);
  jtag_status_e status;
  logic [31:0]  rdata;
  logic [31:0]  lock_value;
  logic [31:0]  value;
  logic [11:0]  addr;
  logic [31:0]  wdata;
  int unsigned  saved_polls;
  int unsigned  edges_inside;
  real          fall_offset;
  string        what;
  string        region;
  bit           ran;
  bit           aborted;

  addr  = write ? REG_LOCK : REG_BUILD;
  wdata = write ? lock_word(LOCK_OP_CLAIM) : '0;
  what  = $sformatf("%s, clk_i edge %0d, pulse of %0d", write ? "claim" : "BUILD read",
                    edge_index, cycles);
  fork
    jtag_fabric_start(write, addr, wdata);
    tap_cut_pulse(edge_index, cycles);
  join
  accesses[HOST_JTAG]++;

  // Placement and stimulus bounds
  if (cut_placed) begin
    fall_offset  = pulse_fall - cut_update;
    edges_inside = rising_tck_between(pulse_fall, pulse_rise);
    region       = (fall_offset < CutLaunchNs) ? "before launch" :
                   (fall_offset < CutAnswerNs) ? "request high" : "answer open";
    cut_counts[region]++;
    if (edges_inside == 0) cut_counts[{region, ", no TCK edge"}]++;
    note($sformatf("%s: rst_ni low from %.2f to %.2f ns after Update-DR, %0d rising TCK edges inside (%s)",
                   what, fall_offset, pulse_rise - cut_update, edges_inside, region));
    check(rising_tck_distance(pulse_rise) >= 0.999 && fall_offset <= CutWindowNs,
          $sformatf("%s: rst_ni rises %.2f ns from a rising TCK edge", what,
                    rising_tck_distance(pulse_rise)));
  end else begin
    region = {"no pulse, ", cut_missing};
    cut_counts[region]++;
    note($sformatf("%s: no pulse, %s", what, cut_missing));
  end

  // One status scan after 12 TCK cycles in Run-Test/Idle
  repeat (12) @(posedge u_harness.tck);
  saved_polls = u_harness.u_jtag.max_polls;
  u_harness.u_jtag.max_polls = 1;
  jtag_fabric_wait(status, rdata);
  u_harness.u_jtag.max_polls = saved_polls;
  if (status == JTAG_BUSY) begin
    fail($sformatf("%s: status BUSY 12 TCK cycles after the launch", what));
    jtag_fabric_wait(status, rdata);
  end
  host_read(HOST_APB, REG_LOCK, lock_value, "LOCK");
  note($sformatf("%s: status %s, read data %08h, LOCK %08h", what, status.name(), rdata,
                 lock_value));

  // Outcome
  aborted = status == JTAG_ABORTED && rdata == 32'h0 && lock_value[1:0] == HOST_NONE;
  if (write) begin
    ran = status == JTAG_OK && rdata == 32'h0 &&
          lock_value[1:0] == (cut_placed ? HOST_NONE : HOST_JTAG);
  end else begin
    ran = status == JTAG_OK && rdata == expected_build() && lock_value[1:0] == HOST_NONE;
  end
  if (!cut_placed) begin
    check(ran, $sformatf("%s: status %s, read data %08h, LOCK %08h, expected the access as shifted",
                         what, status.name(), rdata, lock_value));
  end else if (region == "answer open") begin
    check(aborted || ran, $sformatf("%s: status %s, read data %08h, LOCK %08h, expected %s", what,
                                    status.name(), rdata, lock_value,
                                    "ABORTED or OK, with a free lock"));
  end else begin
    check(aborted, $sformatf("%s: status %s, read data %08h, LOCK %08h, expected %s", what,
                             status.name(), rdata, lock_value, "ABORTED with a free lock"));
  end
  if (cut_placed) cut_counts[aborted ? "ended ABORTED" : "ended OK"]++;
  if (lock_value[1:0] == HOST_JTAG)
    void'(hub.access(HOST_JTAG, 1'b1, REG_LOCK, lock_word(LOCK_OP_CLAIM)));

  // A following plain access
  if (write) begin
    if (lock_value[1:0] != HOST_JTAG) claim(HOST_JTAG);
    release_lock(HOST_JTAG);
  end else begin
    host_read(HOST_JTAG, REG_BUILD, value, "BUILD");
    check(value == expected_build(), $sformatf("%s: JTAG reads BUILD %08h afterwards", what,
                                               value));
  end
endtask

task automatic test_test_mode_tap_cut();
  logic [31:0]   value;
  hw_path_packet packets[$];
  int unsigned   cluster;
  string         name;

  cluster = Clusters - 1;
  cut_counts.delete();
  check(test_mode === 1'b1, "test_mode_i low, the row must give +TEST_MODE");
  check(u_harness.u_jtag.half_ps == 10_000,
        $sformatf("TCK half period %0d ps, expected 50 MHz", u_harness.u_jtag.half_ps));
  host_read(HOST_JTAG, REG_BUILD, value, "BUILD");
  check(value == expected_build(), $sformatf("JTAG BUILD %08h before the pulses", value));

  // Every clk_i edge of the window, both accesses and both pulse lengths
  for (int kind = 0; kind < 2; kind++) begin
    for (int unsigned cycles = 1; cycles <= 2; cycles++) begin
      for (int unsigned index = 0; index < CutEdges; index++) begin
        tap_cut_case(kind == 0, index, cycles);
      end
    end
  end

  // Placements reached
  name = "";
  foreach (cut_counts[region]) name = {name, $sformatf(" %s %0d,", region, cut_counts[region])};
  note($sformatf("placements:%s", name));
  check(cut_counts.exists("before launch") && cut_counts.exists("request high, no TCK edge"),
        "no pulse before the launch or inside a TCK period with the request high");

  // The path to a cluster still works from JTAG
  claim(HOST_JTAG);
  packets.push_back(write_reg(cluster, cluster_reg(UNIT_REGS, CREG_NI_SCRATCH), 32'h7A90_C07A));
  packets.push_back(read_reg(cluster, cluster_reg(UNIT_REGS, CREG_NI_SCRATCH), 32'h7A90_C07A));
  run_packets(HOST_JTAG, packets);
  check_quiet(HOST_JTAG, "after the pulses");
  release_lock(HOST_JTAG);
endtask
