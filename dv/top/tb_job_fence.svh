// ============================================================================
// tb_job_fence.svh  Fences meeting an ending job or a power fall
// ============================================================================

// Polls CL_CTRL until the cluster's job reaches a state (0 none to 3 ending)
task automatic wait_job_state(input int unsigned cluster, input int unsigned state,
                              input longint unsigned limit = 20_000);
  logic [31:0]     value;
  longint unsigned start;
  start = cycle;
  forever begin
    reg_read(REG_CL_CTRL + 12'(4 * cluster), value, $sformatf("CL_CTRL[%0d]", cluster));
    if (32'(value[13:12]) == state || cycle - start > limit) break;
    repeat (10) @(posedge clk);
  end
  check(32'(value[13:12]) == state, $sformatf("CL_CTRL[%0d] %08h, want job state %0d", cluster,
                                              value, state));
endtask

// ============================================================================
// Fence of a cluster whose job is ending
// ============================================================================

// Every packet of the job is sent while the chains are held not ready, so
// no credit returns and the job stays ending. The host fence then ends the
// job with status FENCED in the cycle that the cluster becomes FENCED, and
// its cost is released.
task automatic test_fence_ending();
  hw_ref_job   job;
  int unsigned target;

  target = 1;
  job_setup(64, 4);
  reg_write(REG_IRQ_ENABLE, 32'h0000_0032, "IRQ_ENABLE");
  wait_chain_loaded(target);

  // Held chains send no heartbeat, so the progress timer is lengthened to
  // leave the fence to the host
  reg_write(REG_PROGRESS_TIMEOUT, 32'd20_000, "PROGRESS_TIMEOUT");

  // A set-up and two data packets, within the cluster's 4 SCAN credits
  set_chains(target, 8, 100);
  cluster_op(target, CL_OP_SCAN_HOLD, 1);
  cluster_settle();
  job = plan_job(target, 1, 700);
  job.expect_fenced(1'b1);
  post(target);
  ring_ctrl(target, 32'h1);
  wait_job_state(target, JOB_ENDING);
  reg_expect(REG_JOB_STATUS, 32'd700, 32'h1F00_1FFF, "JOB_STATUS cost with the job ending");
  reg_expect(REG_CL_CTRL + 12'(4 * target), 32'h0000_3000, 32'h0000_3003,
             $sformatf("CL_CTRL[%0d] ACTIVE with the job ending", target));

  host_fence(target);
  wait_jobs(target, 1, 5_000);
  check_all(32'h1 << target);

  // Released, the cluster runs a whole job again
  cluster_op(target, CL_OP_SCAN_HOLD, 0);
  host_release(target);
  set_chains(target, 12, 90);
  job = plan_job(target, 4, 700, 1'b1);
  job.flip_expected(2, 6, 5);
  post(target);
  wait_jobs(target, 1);
  check_all();
  check_chains(target);
endtask

// ============================================================================
// Power falls while the cluster drains, and while it is fenced
// ============================================================================

// The drain lasts while the NI sinks the job's packets in flight, some tens
// of cycles, so power is switched off as soon as the tile's fence rises.
// The power cause is recorded beside the host's and the state goes on to
// FENCED. A release written while power is off stays pending until power
// and the repair chain are back.
task automatic test_fence_power();
  hw_ref_job       job;
  int unsigned     target;
  logic [31:0]     value;
  longint unsigned fence_rise;

  target = Clusters - 1;
  job_setup(64, 8);
  reg_write(REG_IRQ_ENABLE, 32'h0000_0032, "IRQ_ENABLE");
  wait_chain_loaded(target);

  // Power falls in DRAINING, while the job's packets are in flight
  set_chains(target, 16, 30);
  job = plan_job(target, 24, 500);
  job.expect_fenced(1'b1);
  job.flip_expected(0, 2, 7);
  job.flip_expected(20, 9, 1);
  post(target);
  ring_ctrl(target, 32'h1);
  shift_mark();
  wait_shifting(target, 40);
  fork
    reg_write(REG_CL_CTRL + 12'(4 * target), 32'h2, $sformatf("CL_CTRL[%0d] fence", target));
    begin
      wait (fence[target] === 1'b1);
      power_on[target] = 1'b0;
      fence_rise       = cycle;
    end
  join
  note($sformatf("cluster %0d: power off at cycle %0d, as the fence rose", target, fence_rise));
  wait_fence_state(target, FENCE_FENCED);
  reg_expect(REG_CL_CTRL + 12'(4 * target), 32'h0000_0092, 32'h0000_00F7,
             $sformatf("CL_CTRL[%0d] fenced by the host, power fell in the drain", target));
  reg_read(REG_IRQ_STATUS, value, "IRQ_STATUS");
  check(value[IRQ_FENCE], $sformatf("fence interrupt not set, IRQ_STATUS %08h", value));
  reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_FENCE, "IRQ_STATUS clear");
  wait_jobs(target, 1, 5_000);
  check_all(32'h1 << target);

  // A release while power is off waits, then takes effect once power is
  // good and the chain is loaded again
  reg_write(REG_CL_CTRL + 12'(4 * target), 32'h1, $sformatf("CL_CTRL[%0d] release", target));
  repeat (500) @(posedge clk);
  reg_expect(REG_CL_CTRL + 12'(4 * target), 32'h0000_0096, 32'h0000_00F7,
             $sformatf("CL_CTRL[%0d] release pending with power off", target));
  power_on[target] = 1'b1;
  wait_fence_state(target, FENCE_ACTIVE);
  reg_expect(REG_CL_CTRL + 12'(4 * target), 32'h0, 32'h0000_0FF7,
             $sformatf("CL_CTRL[%0d] after the release", target));
  reg_expect(REG_CL_STATUS + 12'(4 * target), 32'h0000_1001, 32'h0000_1003,
             $sformatf("CL_STATUS[%0d] after the release", target));

  // Power falls in FENCED: the cause is recorded, the state stays and no
  // second fence interrupt is raised
  host_fence(target);
  power_on[target] = 1'b0;
  repeat (200) @(posedge clk);
  reg_expect(REG_CL_CTRL + 12'(4 * target), 32'h0000_0092, 32'h0000_00F7,
             $sformatf("CL_CTRL[%0d] power fell while fenced", target));
  reg_expect(REG_FENCE_STATUS, 32'h1 << target, 32'hFFFF_FFFF, "FENCE_STATUS power off");
  reg_read(REG_IRQ_STATUS, value, "IRQ_STATUS");
  check(!value[IRQ_FENCE], $sformatf("fence interrupt from a power fall while fenced, IRQ_STATUS %08h",
                                     value));
  power_on[target] = 1'b1;
  host_release(target);

  // The cluster runs a whole job after both power cycles
  set_chains(target, 10, 100);
  job = plan_job(target, 5, 500, 1'b1);
  job.flip_expected(3, 1, 8);
  post(target);
  wait_jobs(target, 1);
  check_all();
  check_chains(target);
endtask
