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
