// ============================================================================
// hw_sched_regs.sv  Scheduler register window
// ============================================================================

module hw_sched_regs
  import hw_pkg::*;
  import hw_reg_pkg::*;
  import hw_sched_pkg::*;
#(
    parameter int unsigned Clusters = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,
    input host_e lock_owner_i,
    // Host staging
    output logic [NumHosts-1:0] data_write_o,
    output logic [WordIndexWidth-1:0] data_index_o,
    output logic [RegDataWidth-1:0] data_o,
    output logic [NumHosts-1:0] commit_o,
    output inj_commit_t commit_data_o,
    input logic [NumHosts-1:0] commit_refused_i,
    input logic [NumHosts-1:0][InjectWords-1:0][RegDataWidth-1:0] staging_i,
    input inj_status_t [NumHosts-1:0] inj_status_i,
    // Completion queue
    output logic cq_pop_o,
    input cq_entry_t cq_head_i,
    input logic [CqCountWidth-1:0] cq_count_i,
    input sched_status_t sched_status_i,
    // Cluster status
    input cl_status_t [Clusters-1:0] cl_status_i,
    input cl_ctrl_t [Clusters-1:0] cl_ctrl_i,
    output logic [Clusters-1:0] host_fence_o,
    output logic [Clusters-1:0] host_release_o,
    output logic [Clusters-1:0][WeightWidth-1:0] cl_weight_o,
    output logic [WeightWidth-1:0] host_weight_o,
    output logic [TimeoutWidth-1:0] progress_timeout_o,
    // Slot grid
    output logic [SlotWidth-1:0] slot_length_o,
    output logic slot_write_o,
    input slot_status_t slot_status_i,
    input logic [SlipWidth-1:0] slot_held_i,
    // Job settings
    output logic [JobCostWidth-1:0] budget_o,
    output logic [JobTimeoutWidth-1:0] job_timeout_o,
    input job_status_t job_status_i,
    output logic inj_error_o
);

  `include "hw_assert.svh"

  localparam int unsigned DataWindowLsb = 7;
  localparam int unsigned ClusterWindowLsb = 6;
  localparam int unsigned ClusterIndexLsb = 2;

  reg_req_t req;
  logic [HostIndexWidth-1:0] host;
  logic host_known;
  logic aligned;
  logic owner_write;
  logic [WordIndexWidth-1:0] word_index;
  logic [ClusterWidth-1:0] cluster_index;
  logic cluster_in_build;
  cq_info_t cq_info;
  logic [RegDataWidth-1:0] staged_word;
  cl_status_t cluster_status;
  cl_ctrl_t cluster_ctrl;
  logic [WeightWidth-1:0] cluster_weight;
  logic [MaxClusters-1:0] fenced;
  logic [MaxClusters-1:0] draining;
  cl_ctrl_wr_t ctrl_write;

  // Register selects
  logic sel_sched_status;
  logic sel_timeout;
  logic sel_budget;
  logic sel_host_weight;
  logic sel_job_timeout;
  logic sel_job_status;
  logic sel_fence_status;
  logic sel_slot_ctrl;
  logic sel_slot_status;
  logic sel_slot_idle;
  logic sel_data;
  logic sel_commit;
  logic sel_inj_status;
  logic sel_cq_status;
  logic sel_cq_fields;
  logic sel_cq_info;
  logic sel_cq_data;
  logic sel_cq_pop;
  logic sel_cl_status;
  logic sel_cl_weight;
  logic sel_cl_ctrl;
  logic mapped;
  logic refused;
  logic value_refused;

  logic [RegDataWidth-1:0] read_word;
  logic [TimeoutWidth-1:0] timeout_q;
  logic [JobCostWidth-1:0] budget_q;
  logic [WeightWidth-1:0] host_weight_q;
  logic [JobTimeoutWidth-1:0] job_timeout_q;
  logic [Clusters-1:0][WeightWidth-1:0] cl_weight_q;
  logic [SlotWidth-1:0] slot_length_q;
  logic inj_error_q;

  // ==========================================================================
  // Decode
  // ==========================================================================

  assign req = reg_req_i;
  assign host = host_index(req.host);
  assign host_known = (req.host == HOST_JTAG) || (req.host == HOST_APB);
  assign aligned = (req.addr[1:0] == 2'b00);
  assign word_index = req.addr[DataWindowLsb-1:2];
  assign cluster_index = req.addr[ClusterWindowLsb-1:ClusterIndexLsb];
  assign cluster_in_build = aligned &&
      ((ClusterWidth + 1)'(cluster_index) < (ClusterWidth + 1)'(Clusters));

  assign sel_sched_status = (req.addr == REG_SCHED_STATUS);
  assign sel_timeout = (req.addr == REG_PROGRESS_TIMEOUT);
  assign sel_budget = (req.addr == REG_POWER_BUDGET);
  assign sel_host_weight = (req.addr == REG_HOST_WEIGHT);
  assign sel_job_timeout = (req.addr == REG_JOB_TIMEOUT);
  assign sel_job_status = (req.addr == REG_JOB_STATUS);
  assign sel_fence_status = (req.addr == REG_FENCE_STATUS);
  assign sel_slot_ctrl = (req.addr == REG_SLOT_CTRL);
  assign sel_slot_status = (req.addr == REG_SLOT_STATUS);
  assign sel_slot_idle = (req.addr == REG_SLOT_IDLE);
  assign sel_data = aligned && (word_index < WordIndexWidth'(InjectWords)) &&
      (req.addr[RegAddrWidth-1:DataWindowLsb] == REG_INJ_DATA[RegAddrWidth-1:DataWindowLsb]);
  assign sel_commit = (req.addr == REG_INJ_COMMIT);
  assign sel_inj_status = (req.addr == REG_INJ_STATUS);
  assign sel_cq_status = (req.addr == REG_CQ_STATUS);
  assign sel_cq_fields = (req.addr == REG_CQ_FIELDS);
  assign sel_cq_info = (req.addr == REG_CQ_INFO);
  assign sel_cq_data = (req.addr == REG_CQ_DATA);
  assign sel_cq_pop = (req.addr == REG_CQ_POP);
  assign sel_cl_status = cluster_in_build &&
      (req.addr[RegAddrWidth-1:ClusterWindowLsb] ==
       REG_CL_STATUS[RegAddrWidth-1:ClusterWindowLsb]);
  assign sel_cl_weight = cluster_in_build &&
      (req.addr[RegAddrWidth-1:ClusterWindowLsb] ==
       REG_CL_WEIGHT[RegAddrWidth-1:ClusterWindowLsb]);
  assign sel_cl_ctrl = cluster_in_build &&
      (req.addr[RegAddrWidth-1:ClusterWindowLsb] ==
       REG_CL_CTRL[RegAddrWidth-1:ClusterWindowLsb]);

  assign mapped = host_known && (sel_sched_status || sel_timeout || sel_budget ||
      sel_host_weight || sel_job_timeout || sel_job_status || sel_fence_status ||
      sel_slot_ctrl || sel_slot_status || sel_slot_idle || sel_data ||
      sel_commit || sel_inj_status || sel_cq_status || sel_cq_fields || sel_cq_info ||
      sel_cq_data || sel_cq_pop || sel_cl_status || sel_cl_weight || sel_cl_ctrl);

  // ==========================================================================
  // Cluster entries
  // ==========================================================================

  always_comb begin
    cluster_status = '0;
    cluster_ctrl   = '0;
    cluster_weight = '0;
    fenced         = '0;
    draining       = '0;
    for (int unsigned c = 0; c < Clusters; c++) begin
      if (cluster_index == ClusterWidth'(c)) begin
        cluster_status = cl_status_i[c];
        cluster_ctrl   = cl_ctrl_i[c];
        cluster_weight = cl_weight_q[c];
      end
      fenced[c]   = (cl_ctrl_i[c].state == FENCE_FENCED);
      draining[c] = (cl_ctrl_i[c].state == FENCE_DRAINING);
    end
  end

  // ==========================================================================
  // Writes
  // ==========================================================================

  assign ctrl_write = cl_ctrl_wr_t'(req.wdata);

  logic unused_write;
  assign unused_write = ^ctrl_write.zero;

  // Refused write values
  always_comb begin
    value_refused = 1'b0;
    if (sel_timeout) begin
      value_refused = (req.wdata[TimeoutWidth-1:0] < TimeoutWidth'(MinProgressTimeout));
    end
    if (sel_host_weight || sel_cl_weight) begin
      value_refused = (req.wdata[WeightWidth-1:0] == '0);
    end
    if (sel_slot_ctrl) begin
      value_refused = (req.wdata[SlotWidth-1:0] < SlotWidth'(SlotMin));
    end
    if (sel_cl_ctrl) begin
      value_refused = (ctrl_write.fence && ctrl_write.release_fence) ||
                      (ctrl_write.release_fence && (cluster_ctrl.state != FENCE_FENCED));
    end
  end

  always_comb begin
    data_write_o   = '0;
    commit_o       = '0;
    host_fence_o   = '0;
    host_release_o = '0;
    if (owner_write && sel_data) begin
      data_write_o[host] = 1'b1;
    end
    // A commit goes to its host even without the lock, which refuses it and
    // records the error.
    if (req.valid && req.write && host_known && sel_commit) begin
      commit_o[host] = 1'b1;
    end
    for (int unsigned c = 0; c < Clusters; c++) begin
      if (owner_write && sel_cl_ctrl && !value_refused && (cluster_index == ClusterWidth'(c))) begin
        host_fence_o[c]   = ctrl_write.fence;
        host_release_o[c] = ctrl_write.release_fence;
      end
    end
  end

  assign data_index_o  = word_index;
  assign data_o        = req.wdata;
  assign commit_data_o = inj_commit_t'(req.wdata);
  assign cq_pop_o      = owner_write && sel_cq_pop;
  assign slot_write_o  = owner_write && sel_slot_ctrl && !value_refused;
  assign refused       = |(commit_o & commit_refused_i) || (owner_write && value_refused);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_q     <= TimeoutWidth'(ProgressTimeout);
      budget_q      <= JobCostWidth'(BudgetReset);
      host_weight_q <= WeightWidth'(HostWeightReset);
      job_timeout_q <= '0;
      cl_weight_q   <= '{default: WeightWidth'(ClusterWeightReset)};
      slot_length_q <= SlotWidth'(SlotReset);
      inj_error_q   <= 1'b0;
    end else begin
      if (owner_write && !value_refused) begin
        if (sel_timeout) begin
          timeout_q <= req.wdata[TimeoutWidth-1:0];
        end
        if (sel_budget) begin
          budget_q <= req.wdata[JobCostWidth-1:0];
        end
        if (sel_host_weight) begin
          host_weight_q <= req.wdata[WeightWidth-1:0];
        end
        if (sel_job_timeout) begin
          job_timeout_q <= req.wdata[JobTimeoutWidth-1:0];
        end
        if (sel_slot_ctrl) begin
          slot_length_q <= req.wdata[SlotWidth-1:0];
        end
        for (int unsigned c = 0; c < Clusters; c++) begin
          if (sel_cl_weight && (cluster_index == ClusterWidth'(c))) begin
            cl_weight_q[c] <= req.wdata[WeightWidth-1:0];
          end
        end
      end
      inj_error_q <= |(commit_o & commit_refused_i);
    end
  end

  assign progress_timeout_o = timeout_q;
  assign budget_o           = budget_q;
  assign host_weight_o      = host_weight_q;
  assign job_timeout_o      = job_timeout_q;
  assign slot_length_o      = slot_length_q;
  assign cl_weight_o        = cl_weight_q;
  assign inj_error_o        = inj_error_q;

  // ==========================================================================
  // Reads and answer
  // ==========================================================================

  // Index ranges are not powers of two, so the reads are built as muxes over
  // the legal entries only.
  always_comb begin
    staged_word = '0;
    for (int unsigned i = 0; i < InjectWords; i++) begin
      if (word_index == WordIndexWidth'(i)) begin
        staged_word = staging_i[host][i];
      end
    end
  end

  always_comb begin
    cq_info         = '0;
    cq_info.mtype   = cq_head_i.mtype;
    cq_info.tag     = cq_head_i.tag;
    cq_info.cluster = cq_head_i.cluster;
  end

  always_comb begin
    read_word = '0;
    if (req.valid && !req.write && mapped) begin
      unique case (1'b1)
        sel_sched_status: read_word = RegDataWidth'(sched_status_i);
        sel_timeout:      read_word = RegDataWidth'(timeout_q);
        sel_budget:       read_word = RegDataWidth'(budget_q);
        sel_host_weight:  read_word = RegDataWidth'(host_weight_q);
        sel_job_timeout:  read_word = RegDataWidth'(job_timeout_q);
        sel_job_status:   read_word = RegDataWidth'(job_status_i);
        sel_fence_status: read_word = {draining, fenced};
        sel_slot_ctrl:    read_word = RegDataWidth'(slot_length_q);
        sel_slot_status:  read_word = RegDataWidth'(slot_status_i);
        sel_slot_idle:    read_word = RegDataWidth'(slot_held_i);
        sel_data:         read_word = staged_word;
        sel_inj_status:   read_word = RegDataWidth'(inj_status_i[host]);
        sel_cq_status:    read_word = RegDataWidth'(cq_count_i);
        sel_cq_fields:    read_word = (cq_count_i != '0) ? cq_head_i.fields : '0;
        sel_cq_info:      read_word = (cq_count_i != '0) ? RegDataWidth'(cq_info) : '0;
        sel_cq_data:      read_word = (cq_count_i != '0) ? cq_head_i.data : '0;
        sel_cl_status:    read_word = RegDataWidth'(cluster_status);
        sel_cl_weight:    read_word = RegDataWidth'(cluster_weight);
        sel_cl_ctrl:      read_word = RegDataWidth'(cluster_ctrl);
        default:          ;
      endcase
    end
  end

  // hw_access already refuses writes from a host without the lock. The check is
  // repeated here so that no write can bypass it.
  hw_reg_answer #(
      .DataWidth(RegDataWidth)
  ) u_answer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (req.valid),
      .write_i      (req.write),
      .host_i       (req.host),
      .lock_owner_i (lock_owner_i),
      .mapped_i     (mapped),
      .refused_i    (refused),
      .rdata_i      (read_word),
      .owner_write_o(owner_write),
      .reg_rsp_o    (reg_rsp_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT(RegsOneSelect_A, $onehot0({sel_sched_status, sel_timeout, sel_budget, sel_host_weight,
                                        sel_job_timeout, sel_job_status, sel_fence_status,
                                        sel_slot_ctrl, sel_slot_status, sel_slot_idle, sel_data, sel_commit, sel_inj_status, sel_cq_status,
                                        sel_cq_fields, sel_cq_info, sel_cq_data, sel_cq_pop,
                                        sel_cl_status, sel_cl_weight, sel_cl_ctrl}))
  `HW_ASSERT(
      RegsWriteByOwner_A,
      (data_write_o != '0) || cq_pop_o || (host_fence_o != '0) || (host_release_o != '0) |-> req.host == lock_owner_i)
  `HW_ASSERT(RegsOneHostCommit_A, $onehot0(commit_o))
  `HW_ASSERT(RegsCommitNeedsOwner_A, (commit_o & ~commit_refused_i) != '0 |-> owner_write)
  `HW_ASSERT(RegsTimeoutLegal_A, timeout_q >= TimeoutWidth'(MinProgressTimeout))
  `HW_ASSERT(RegsWeightsLegal_A, host_weight_q != '0)
  `HW_ASSERT(RegsSlotLegal_A, slot_length_q >= SlotWidth'(SlotMin))
  `HW_ASSERT(RegsOneControl_A, $onehot0({host_fence_o, host_release_o}))

endmodule
