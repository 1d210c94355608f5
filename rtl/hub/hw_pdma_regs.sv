// ============================================================================
// hw_pdma_regs.sv  DMA register window, counts and interrupt events
// ============================================================================

module hw_pdma_regs
  import hw_pkg::*;
  import hw_reg_pkg::*;
  import hw_pdma_pkg::*;
#(
    parameter int unsigned Clusters = 4
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  reg_req_t                                               reg_req_i,
    output reg_rsp_t                                               reg_rsp_o,
    input  host_e                                                  lock_owner_i,
    // Log ring
    output logic          [  LogBaseWidth-1:0]                     log_base_o,
    output logic          [ LogIndexWidth-1:0]                     log_size_o,
    output logic          [ LogIndexWidth-1:0]                     log_head_o,
    output logic                                                   log_reset_o,
    output logic                                                   clear_o,
    input  logic          [ LogIndexWidth-1:0]                     log_tail_i,
    input  logic                                                   log_full_i,
    input  logic          [ LogIndexWidth-1:0]                     log_dropped_i,
    // Ring controls
    output logic          [      Clusters-1:0]                     base_write_o,
    output logic          [      Clusters-1:0]                     size_write_o,
    output logic          [      Clusters-1:0]                     tail_write_o,
    output logic          [      Clusters-1:0]                     ctrl_write_o,
    output logic          [  RegDataWidth-1:0]                     wdata_o,
    input  logic          [      Clusters-1:0][ DescBaseWidth-1:0] base_i,
    input  logic          [      Clusters-1:0][ RingSizeWidth-1:0] size_i,
    input  logic          [      Clusters-1:0][RingIndexWidth-1:0] tail_i,
    input  ring_ctrl_rd_t [      Clusters-1:0]                     ctrl_i,
    input  logic          [      Clusters-1:0]                     enabled_i,
    input  logic          [      Clusters-1:0]                     busy_i,
    // Status and counts
    input  logic          [ReadCountWidth-1:0]                     reads_i,
    input  logic          [SlotCountWidth-1:0]                     slots_i,
    input  logic                                                   read_error_i,
    input  logic                                                   write_error_i,
    input  logic                                                   malformed_i,
    input  logic          [      Clusters-1:0]                     finish_i,
    input  logic          [      Clusters-1:0]                     finish_error_i,
    input  logic          [      Clusters-1:0]                     finish_irq_i,
    output logic          [       NumIrqs-1:0]                     irq_event_o
);

  `include "hw_assert.svh"

  localparam int unsigned ClusterIndexWidth = (Clusters > 1) ? $clog2(Clusters) : 1;
  localparam int unsigned ClusterLsb = $clog2(RingRegStride);
  localparam int unsigned WordLsb = 2;
  localparam logic [RegAddrWidth-1:0] RingEnd =
      REG_RING_BASE + RegAddrWidth'(RingRegStride * Clusters);

  reg_req_t req;
  logic aligned;
  logic owner_write;
  logic [ClusterIndexWidth-1:0] cluster;
  logic [1:0] ring_word;
  logic in_rings;

  logic sel_status;
  logic sel_ctrl;
  logic sel_counts;
  logic sel_jobs;
  logic sel_log_base;
  logic sel_log_size;
  logic sel_log_head;
  logic sel_log_tail;
  logic sel_dropped;
  logic sel_ring_base;
  logic sel_ring_size;
  logic sel_ring_tail;
  logic sel_ring_ctrl;
  logic mapped;
  logic refused;
  logic write_ok;

  logic [LogBaseWidth-1:0] log_base_q;
  logic [LogIndexWidth-1:0] log_size_q;
  logic [LogIndexWidth-1:0] log_head_q;
  logic [ReadCountWidth-1:0] most_reads_q;
  logic [ByteCountWidth-1:0] axi_errors_q;
  logic [ByteCountWidth-1:0] malformed_q;
  logic [ByteCountWidth-1:0] error_jobs_q;
  logic [JobCountWidth-1:0] jobs_q;
  logic job_done_q;
  logic job_error_q;
  logic [RegDataWidth-1:0] read_word;

  // ==========================================================================
  // Decode
  // ==========================================================================

  assign req = reg_req_i;
  assign aligned = (req.addr[WordLsb-1:0] == '0);
  assign cluster = req.addr[ClusterLsb+ClusterIndexWidth-1:ClusterLsb];
  assign ring_word = req.addr[ClusterLsb-1:WordLsb];
  assign in_rings = aligned && (req.addr >= REG_RING_BASE) && (req.addr < RingEnd);

  assign sel_status = (req.addr == REG_PDMA_STATUS);
  assign sel_ctrl = (req.addr == REG_PDMA_CTRL);
  assign sel_counts = (req.addr == REG_PDMA_COUNTS);
  assign sel_jobs = (req.addr == REG_PDMA_JOBS);
  assign sel_log_base = (req.addr == REG_LOG_BASE);
  assign sel_log_size = (req.addr == REG_LOG_SIZE);
  assign sel_log_head = (req.addr == REG_LOG_HEAD);
  assign sel_log_tail = (req.addr == REG_LOG_TAIL);
  assign sel_dropped = (req.addr == REG_LOG_DROPPED);
  assign sel_ring_base = in_rings && (ring_word == REG_RING_BASE[ClusterLsb-1:WordLsb]);
  assign sel_ring_size = in_rings && (ring_word == REG_RING_SIZE[ClusterLsb-1:WordLsb]);
  assign sel_ring_tail = in_rings && (ring_word == REG_RING_TAIL[ClusterLsb-1:WordLsb]);
  assign sel_ring_ctrl = in_rings && (ring_word == REG_RING_CTRL[ClusterLsb-1:WordLsb]);

  assign mapped = sel_status || sel_ctrl || sel_counts || sel_jobs || sel_log_base ||
                  sel_log_size || sel_log_head || sel_log_tail || sel_dropped || in_rings;

  // ==========================================================================
  // Refusals
  // ==========================================================================

  ring_ctrl_wr_t ring_ctrl;
  pdma_ctrl_t pdma_ctrl;
  logic [RingSizeWidth-1:0] new_size;
  logic [RingIndexWidth-1:0] new_tail;
  logic [LogIndexWidth-1:0] new_head;
  logic ring_locked;

  assign ring_ctrl = ring_ctrl_wr_t'(req.wdata);
  assign pdma_ctrl = pdma_ctrl_t'(req.wdata);
  assign new_size  = req.wdata[RingSizeWidth-1:0];
  assign new_tail  = req.wdata[RingIndexWidth-1:0];
  assign new_head  = req.wdata[LogIndexWidth-1:0];

  logic unused_wdata;
  assign unused_wdata = ^{ring_ctrl.zero, ring_ctrl.restart, pdma_ctrl.zero};

  // Base and size stay fixed while a job of the ring is in progress, even after
  // a disable, because its status write and head advance use them.
  assign ring_locked  = enabled_i[cluster] || busy_i[cluster];

  always_comb begin
    refused = 1'b0;
    if (sel_ring_base) begin
      refused = ring_locked;
    end
    if (sel_ring_size) begin
      refused = ring_locked || (new_size < RingSizeWidth'(MinRingSize)) ||
                (new_size > RingSizeWidth'(MaxRingSize));
    end
    if (sel_ring_tail) begin
      refused = ({1'b0, new_tail} >= size_i[cluster]);
    end
    if (sel_ring_ctrl) begin
      refused = ring_ctrl.enable && ring_ctrl.disable_ring;
    end
    if (sel_log_head) begin
      refused = (new_head >= log_size_q);
    end
  end

  assign write_ok    = owner_write && !refused;

  // ==========================================================================
  // Writes
  // ==========================================================================

  assign log_reset_o = write_ok && sel_log_size;
  assign clear_o     = write_ok && sel_ctrl && pdma_ctrl.clear;
  assign wdata_o     = req.wdata;

  always_comb begin
    base_write_o = '0;
    size_write_o = '0;
    tail_write_o = '0;
    ctrl_write_o = '0;
    base_write_o[cluster] = write_ok && sel_ring_base;
    size_write_o[cluster] = write_ok && sel_ring_size;
    tail_write_o[cluster] = write_ok && sel_ring_tail;
    ctrl_write_o[cluster] = write_ok && sel_ring_ctrl;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_base_q <= '0;
      log_size_q <= '0;
      log_head_q <= '0;
    end else begin
      if (write_ok && sel_log_base) begin
        log_base_q <= req.wdata[RegDataWidth-1:LogLsb];
      end
      if (write_ok && sel_log_size) begin
        log_size_q <= req.wdata[LogIndexWidth-1:0];
        log_head_q <= '0;
      end
      if (write_ok && sel_log_head) begin
        log_head_q <= new_head;
      end
    end
  end

  assign log_base_o = log_base_q;
  assign log_size_o = log_size_q;
  assign log_head_o = log_head_q;

  // ==========================================================================
  // Counts and interrupt events
  // ==========================================================================

  logic [1:0] axi_error_count;
  logic [ByteCountWidth:0] axi_errors_sum;

  assign axi_error_count = 2'(read_error_i) + 2'(write_error_i);
  assign axi_errors_sum  = {1'b0, axi_errors_q} + (ByteCountWidth + 1)'(axi_error_count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      most_reads_q <= '0;
      axi_errors_q <= '0;
      malformed_q  <= '0;
      error_jobs_q <= '0;
      jobs_q       <= '0;
      job_done_q   <= 1'b0;
      job_error_q  <= 1'b0;
    end else begin
      if (clear_o) begin
        most_reads_q <= reads_i;
        axi_errors_q <= '0;
        malformed_q  <= '0;
        error_jobs_q <= '0;
      end else begin
        if (reads_i > most_reads_q) begin
          most_reads_q <= reads_i;
        end
        axi_errors_q <= axi_errors_sum[ByteCountWidth] ? '1 : axi_errors_sum[ByteCountWidth-1:0];
        if (malformed_i && (malformed_q != '1)) begin
          malformed_q <= malformed_q + 1'b1;
        end
        if ((finish_error_i != '0) && (error_jobs_q != '1)) begin
          error_jobs_q <= error_jobs_q + 1'b1;
        end
      end
      if (finish_i != '0) begin
        jobs_q <= jobs_q + 1'b1;
      end
      job_done_q  <= (finish_irq_i != '0);
      job_error_q <= (finish_error_i != '0);
    end
  end

  always_comb begin
    irq_event_o                = '0;
    irq_event_o[IRQ_JOB_DONE]  = job_done_q;
    irq_event_o[IRQ_JOB_ERROR] = job_error_q;
  end

  // ==========================================================================
  // Reads and answer
  // ==========================================================================

  pdma_status_t status;
  pdma_counts_t counts;

  always_comb begin
    status            = '0;
    status.reads      = reads_i;
    status.most_reads = most_reads_q;
    status.slots      = slots_i;
    status.log_full   = log_full_i;
    counts            = '0;
    counts.axi_errors = axi_errors_q;
    counts.malformed  = malformed_q;
    counts.error_jobs = error_jobs_q;
  end

  always_comb begin
    read_word = '0;
    if (req.valid && !req.write && mapped) begin
      unique case (1'b1)
        sel_status:    read_word = RegDataWidth'(status);
        sel_counts:    read_word = RegDataWidth'(counts);
        sel_jobs:      read_word = RegDataWidth'(jobs_q);
        sel_log_base:  read_word = {log_base_q, LogLsb'(0)};
        sel_log_size:  read_word = RegDataWidth'(log_size_q);
        sel_log_head:  read_word = RegDataWidth'(log_head_q);
        sel_log_tail:  read_word = RegDataWidth'(log_tail_i);
        sel_dropped:   read_word = RegDataWidth'(log_dropped_i);
        sel_ring_base: read_word = {base_i[cluster], DescLsb'(0)};
        sel_ring_size: read_word = RegDataWidth'(size_i[cluster]);
        sel_ring_tail: read_word = RegDataWidth'(tail_i[cluster]);
        sel_ring_ctrl: read_word = RegDataWidth'(ctrl_i[cluster]);
        default:       ;
      endcase
    end
  end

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

  `HW_ASSERT(PdmaRegsOneSelect_A, $onehot0({sel_status, sel_ctrl, sel_counts, sel_jobs,
                                            sel_log_base, sel_log_size, sel_log_head, sel_log_tail,
                                            sel_dropped, sel_ring_base, sel_ring_size,
                                            sel_ring_tail, sel_ring_ctrl}))
  logic any_write;
  logic [3:0] window;

  assign any_write = ((base_write_o | size_write_o | tail_write_o | ctrl_write_o) != '0) ||
                     log_reset_o || clear_o;
  assign window = req.addr[RegAddrWidth-1:RegAddrWidth-4];

  `HW_ASSERT(PdmaRegsWriteByOwner_A, any_write |-> (req.host == lock_owner_i))
  `HW_ASSERT(PdmaRegsInWindow_A, req.valid |-> (window == 4'h6) || (window == 4'h7))
  `HW_ASSERT(PdmaRegsOneJobEnd_A, $onehot0(finish_i))
  `HW_ASSERT(PdmaRegsHeadInLog_A, (log_head_q == '0) || (log_head_q < log_size_q))

endmodule
