// ============================================================================
// hw_access_regs.sv  Host arbitration, lock, hub registers, interrupts
// ============================================================================

module hw_access_regs
  import hw_pkg::*;
  import hw_reg_pkg::*;
  import hw_access_pkg::*;
#(
    parameter int unsigned MeshX = 2,
    parameter int unsigned MeshY = 2,
    parameter int unsigned Srams = 16,
    parameter int unsigned FuseRecords = 32
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        apb_valid_i,
    output logic                        apb_ready_o,
    input  host_req_t                   apb_req_i,
    output logic                        apb_rsp_valid_o,
    output host_rsp_t                   apb_rsp_o,
    input  logic                        jtag_valid_i,
    output logic                        jtag_ready_o,
    input  host_req_t                   jtag_req_i,
    output logic                        jtag_rsp_valid_o,
    output host_rsp_t                   jtag_rsp_o,
    output reg_req_t  [NumHubUnits-1:0] unit_req_o,
    input  reg_rsp_t  [NumHubUnits-1:0] unit_rsp_i,
    output host_e                       lock_owner_o,
    input  logic      [    NumIrqs-1:0] irq_event_i,
    output logic                        irq_o
);

  `include "hw_assert.svh"

  localparam logic [3:0] UnmappedWindow = 4'h5;
  localparam logic [RegDataWidth-1:0] BuildValue = {
    8'h00, 8'(FuseRecords), 8'(Srams), 4'(MeshY), 4'(MeshX)
  };

  // Execute stage
  logic exec_valid;
  host_e exec_host;
  host_req_t exec_req;
  hub_unit_e exec_unit;
  logic addr_unmapped;
  logic write_denied;
  logic to_unit;
  logic local_done;
  host_rsp_t local_rsp;

  // Lock state
  lock_wr_t lock_wr;
  logic lock_write;
  logic lock_granted;
  logic lock_broken;
  host_e owner_q, owner_d;

  // Hub registers
  logic scratch_write;
  logic irq_status_write;
  logic irq_enable_write;
  logic [RegDataWidth-1:0] scratch_q, scratch_d;
  logic [NumIrqs-1:0] irq_status_q, irq_status_d;
  logic [NumIrqs-1:0] irq_enable_q, irq_enable_d;
  logic [NumIrqs-1:0] irq_set;
  logic [NumIrqs-1:0] irq_clear;
  logic irq_q;

  // Unit request and answer
  logic request_valid_q;
  hub_unit_e request_unit_q;
  reg_req_t request_q, request_d;
  logic answer_valid_q;
  hub_unit_e answer_unit_q;
  host_e answer_host_q;
  logic answer_write_q;
  reg_rsp_t unit_answer;
  host_rsp_t unit_rsp;

  // Host answers
  logic apb_local_done;
  logic jtag_local_done;
  logic apb_unit_done;
  logic jtag_unit_done;

  // ==========================================================================
  // Arbitration
  // ==========================================================================

  // APB first on a tie
  assign apb_ready_o  = apb_valid_i;
  assign jtag_ready_o = jtag_valid_i && !apb_valid_i;

  assign exec_valid   = apb_valid_i || jtag_valid_i;
  assign exec_host    = apb_valid_i ? HOST_APB : HOST_JTAG;
  assign exec_req     = apb_valid_i ? apb_req_i : jtag_req_i;

  // ==========================================================================
  // Decode and permission
  // ==========================================================================

  assign exec_unit    = hub_unit_of(exec_req.addr[RegAddrWidth-1:8]);

  always_comb begin
    addr_unmapped = 1'b0;
    if (exec_req.addr[RegAddrWidth-1:8] == UnmappedWindow) begin
      addr_unmapped = 1'b1;
    end else if (exec_unit == HUB_UNIT_ACCESS) begin
      unique case (exec_req.addr)
        REG_ID, REG_BUILD, REG_LOCK, REG_SCRATCH, REG_IRQ_STATUS, REG_IRQ_ENABLE: ;
        default: addr_unmapped = 1'b1;
      endcase
    end
  end

  assign write_denied = exec_req.write && (exec_req.addr != REG_LOCK) && (owner_q != exec_host);
  assign to_unit = exec_valid && !addr_unmapped && !write_denied && (exec_unit != HUB_UNIT_ACCESS);

  // ==========================================================================
  // Lock
  // ==========================================================================

  assign lock_wr = lock_wr_t'(exec_req.wdata);

  // Ignored lock bits
  logic unused_lock_bits;
  assign unused_lock_bits = ^lock_wr.zero;
  assign lock_write = exec_valid && exec_req.write && (exec_req.addr == REG_LOCK);

  always_comb begin
    lock_granted = 1'b0;
    lock_broken  = 1'b0;
    owner_d      = owner_q;
    if (lock_write) begin
      unique case (lock_wr.op)
        LOCK_OP_CLAIM: begin
          if (owner_q == HOST_NONE) begin
            lock_granted = 1'b1;
            owner_d      = exec_host;
          end
        end
        LOCK_OP_RELEASE: begin
          if (owner_q == exec_host) begin
            lock_granted = 1'b1;
            owner_d      = HOST_NONE;
          end
        end
        LOCK_OP_BREAK: begin
          if ((exec_host == HOST_APB) && (owner_q == HOST_JTAG) &&
              (lock_wr.key == LockBreakKey)) begin
            lock_granted = 1'b1;
            lock_broken  = 1'b1;
            owner_d      = HOST_APB;
          end
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Local access
  // ==========================================================================

  assign local_done = exec_valid && !to_unit;

  assign scratch_write    = local_done && exec_req.write && !write_denied &&
                            (exec_req.addr == REG_SCRATCH);
  assign irq_status_write = local_done && exec_req.write && !write_denied &&
                            (exec_req.addr == REG_IRQ_STATUS);
  assign irq_enable_write = local_done && exec_req.write && !write_denied &&
                            (exec_req.addr == REG_IRQ_ENABLE);

  always_comb begin
    local_rsp = '{status: FABRIC_OK, rdata: '0};
    if (addr_unmapped) begin
      local_rsp.status = FABRIC_ERROR;
    end else if (write_denied || (lock_write && !lock_granted)) begin
      local_rsp.status = FABRIC_DENIED;
    end else if (!exec_req.write) begin
      unique case (exec_req.addr)
        REG_ID:         local_rsp.rdata = IdValue;
        REG_BUILD:      local_rsp.rdata = BuildValue;
        REG_LOCK:       local_rsp.rdata = RegDataWidth'(owner_q);
        REG_SCRATCH:    local_rsp.rdata = scratch_q;
        REG_IRQ_STATUS: local_rsp.rdata = RegDataWidth'(irq_status_q);
        REG_IRQ_ENABLE: local_rsp.rdata = RegDataWidth'(irq_enable_q);
        default:        ;
      endcase
    end
  end

  // ==========================================================================
  // Interrupts
  // ==========================================================================

  // Bit 0 mirrors the completion queue level and ignores writes.
  always_comb begin
    irq_set                       = irq_event_i;
    irq_set[IRQ_LOCK_BROKEN]      = irq_event_i[IRQ_LOCK_BROKEN] || lock_broken;
    irq_clear                     = irq_status_write ? exec_req.wdata[NumIrqs-1:0] : '0;

    irq_status_d                  = (irq_status_q & ~irq_clear) | irq_set;
    irq_status_d[IRQ_CQ_NONEMPTY] = irq_event_i[IRQ_CQ_NONEMPTY];

    irq_enable_d                  = irq_enable_write ? exec_req.wdata[NumIrqs-1:0] : irq_enable_q;
  end

  assign scratch_d = scratch_write ? exec_req.wdata : scratch_q;

  // ==========================================================================
  // Register state
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q      <= HOST_NONE;
      scratch_q    <= '0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      owner_q      <= owner_d;
      scratch_q    <= scratch_d;
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(irq_status_d & irq_enable_d);
    end
  end

  assign lock_owner_o = owner_q;
  assign irq_o        = irq_q;

  // ==========================================================================
  // Unit request and answer
  // ==========================================================================

  always_comb begin
    request_d       = '0;
    request_d.valid = to_unit;
    request_d.write = exec_req.write;
    request_d.host  = exec_host;
    request_d.addr  = exec_req.addr;
    request_d.wdata = exec_req.write ? exec_req.wdata : '0;
  end

  // Units answer next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= 1'b0;
      request_unit_q  <= HUB_UNIT_ACCESS;
      request_q       <= '0;
      answer_valid_q  <= 1'b0;
      answer_unit_q   <= HUB_UNIT_ACCESS;
      answer_host_q   <= HOST_NONE;
      answer_write_q  <= 1'b0;
    end else begin
      request_valid_q <= to_unit;
      request_unit_q  <= exec_unit;
      request_q       <= request_d;
      answer_valid_q  <= request_valid_q;
      answer_unit_q   <= request_unit_q;
      answer_host_q   <= request_q.host;
      answer_write_q  <= request_q.write;
    end
  end

  always_comb begin
    for (int unsigned u = 0; u < NumHubUnits; u++) begin
      unit_req_o[u] = '0;
      if (request_valid_q && (request_unit_q == hub_unit_e'(u)) &&
          (hub_unit_e'(u) != HUB_UNIT_ACCESS)) begin
        unit_req_o[u] = request_q;
      end
    end
  end

  assign unit_answer = unit_rsp_i[answer_unit_q];

  always_comb begin
    unit_rsp = '{status: FABRIC_OK, rdata: '0};
    if (unit_answer.error) begin
      unit_rsp.status = FABRIC_ERROR;
    end else if (!answer_write_q) begin
      unit_rsp.rdata = unit_answer.rdata;
    end
  end

  // ==========================================================================
  // Answers to the hosts
  // ==========================================================================

  // A host has one access outstanding, so its local and unit answers never meet.
  assign apb_local_done   = local_done && (exec_host == HOST_APB);
  assign jtag_local_done  = local_done && (exec_host == HOST_JTAG);
  assign apb_unit_done    = answer_valid_q && (answer_host_q == HOST_APB);
  assign jtag_unit_done   = answer_valid_q && (answer_host_q == HOST_JTAG);

  assign apb_rsp_valid_o  = apb_local_done || apb_unit_done;
  assign jtag_rsp_valid_o = jtag_local_done || jtag_unit_done;
  assign apb_rsp_o        = apb_unit_done ? unit_rsp : local_rsp;
  assign jtag_rsp_o       = jtag_unit_done ? unit_rsp : local_rsp;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT(RegsOneExecPerCycle_A, !(apb_ready_o && jtag_ready_o))
  `HW_ASSERT(RegsOwnerKnown_A, owner_q inside {HOST_NONE, HOST_JTAG, HOST_APB})
  `HW_ASSERT(RegsJtagNeverTakesApbLock_A, owner_q == HOST_APB |=> owner_q != HOST_JTAG)
  `HW_ASSERT(RegsOwnerChangeNeedsGrant_A, $changed(owner_q) |-> $past(lock_granted))
  `HW_ASSERT(RegsBreakOnlyByApb_A, lock_broken |-> exec_host == HOST_APB && owner_q == HOST_JTAG)
  `HW_ASSERT(RegsUnitWriteByOwner_A,
             request_valid_q && request_q.write |-> request_q.host == owner_q)
  `HW_ASSERT(RegsNoAccessUnitRequest_A, unit_req_o[HUB_UNIT_ACCESS] == '0)
  `HW_ASSERT(RegsApbAnswerOnce_A, !(apb_local_done && apb_unit_done))
  `HW_ASSERT(RegsJtagAnswerOnce_A, !(jtag_local_done && jtag_unit_done))
  `HW_ASSERT(RegsIrqLevel_A, irq_o == $past(|(irq_status_d & irq_enable_d)))
  `HW_ASSERT_KNOWN(RegsIrqKnown_A, irq_o)

endmodule
