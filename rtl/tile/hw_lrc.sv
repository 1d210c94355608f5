// ============================================================================
// hw_lrc.sv  Local repair cache of a cluster tile
// ============================================================================

module hw_lrc
  import hw_pkg::*;
  import hw_reg_pkg::*;
  import hw_lrc_pkg::*;
#(
    parameter int unsigned Srams = SmallSrams
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic         [  CoordWidth-1:0] x_i,
    input  logic         [  CoordWidth-1:0] y_i,
    input  logic         [ClusterWidth-1:0] cluster_i,
    // Commands and messages
    input  logic                            cmd_valid_i,
    output logic                            cmd_ready_o,
    input  cmd_t                            cmd_i,
    output logic                            msg_valid_o,
    input  logic                            msg_ready_i,
    output msg_t                            msg_o,
    input  reg_req_t                        reg_req_i,
    output reg_rsp_t                        reg_rsp_o,
    // Mailbox streams
    input  logic                            rsp_valid_i,
    output logic                            rsp_ready_o,
    input  pkt_flit_t                       rsp_flit_i,
    output logic                            req_valid_o,
    input  logic                            req_ready_i,
    output pkt_flit_t                       req_flit_o,
    input  logic                            pwr_ok_i,
    // Redundancy analyser
    input  logic         [   SramWidth-1:0] bira_sram_i,
    output logic         [    NumSlots-1:0] spare_used_o,
    input  logic                            result_valid_i,
    output logic                            result_ready_o,
    input  bira_result_t                    result_i,
    output logic                            lrc_busy_o,
    input  logic                            bira_discard_i,
    input  logic                            bira_busy_i,
    // Cluster repair chain
    output repair_req_t                     repair_req_o,
    input  logic                            repair_data_i,
    output logic                            chain_loaded_o,
    // MBIST gate, chain hold
    output logic                            repair_ready_o,
    input  logic                            mbist_run_i,
    // Report credit
    input  logic                            report_credit_i
);

  `include "hw_assert.svh"

  // ==========================================================================
  // Entry table
  // ==========================================================================

  logic                                   free_valid;
  logic             [EntryIndexWidth-1:0] free_index;
  logic                                   fill;
  lrc_entry_t                             fill_entry;
  logic                                   update;
  logic             [EntryIndexWidth-1:0] update_index;
  lrc_entry_state_e                       update_state;
  lrc_entry_t       [     LrcEntries-1:0] entries;
  logic             [EntryCountWidth-1:0] used;
  logic                                   queued_valid;
  logic             [EntryIndexWidth-1:0] queued_index;
  repair_t                                queued_repair;

  hw_lrc_table u_table (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .free_valid_o   (free_valid),
      .free_index_o   (free_index),
      .fill_i         (fill),
      .fill_entry_i   (fill_entry),
      .update_i       (update),
      .update_index_i (update_index),
      .update_state_i (update_state),
      .queued_valid_o (queued_valid),
      .queued_index_o (queued_index),
      .queued_repair_o(queued_repair),
      .entries_o      (entries),
      .used_o         (used),
      .lookup_sram_i  (bira_sram_i),
      .lookup_used_o  (spare_used_o)
  );

  // ==========================================================================
  // Mailbox
  // ==========================================================================

  logic                [RetryTimeoutWidth-1:0] retry_timeout;
  logic                [  RetryLimitWidth-1:0] retry_limit;
  logic                                        soft_enable;
  logic                                        restart;
  logic                                        restart_ok;
  logic                                        clear;
  logic                                        report_valid;
  lrc_report_fields_t                          report;
  logic                [ ReportCountWidth-1:0] report_count;
  logic                                        load_req;
  lrc_mailbox_status_t                         mailbox_status;

  hw_lrc_mailbox u_mailbox (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .x_i            (x_i),
      .y_i            (y_i),
      .cluster_i      (cluster_i),
      .rsp_valid_i    (rsp_valid_i),
      .rsp_ready_o    (rsp_ready_o),
      .rsp_flit_i     (rsp_flit_i),
      .req_valid_o    (req_valid_o),
      .req_ready_i    (req_ready_i),
      .req_flit_o     (req_flit_o),
      .result_valid_i (result_valid_i),
      .result_ready_o (result_ready_o),
      .result_i       (result_i),
      .free_valid_i   (free_valid),
      .free_index_i   (free_index),
      .used_i         (used),
      .queued_valid_i (queued_valid),
      .queued_index_i (queued_index),
      .queued_repair_i(queued_repair),
      .fill_o         (fill),
      .fill_entry_o   (fill_entry),
      .update_o       (update),
      .update_index_o (update_index),
      .update_state_o (update_state),
      .soft_enable_i  (soft_enable),
      .retry_timeout_i(retry_timeout),
      .retry_limit_i  (retry_limit),
      .restart_i      (restart),
      .restart_ok_o   (restart_ok),
      .clear_i        (clear),
      .report_valid_o (report_valid),
      .report_o       (report),
      .report_count_i (report_count),
      .load_req_o     (load_req),
      .status_o       (mailbox_status)
  );

  // A result waits in the BIRA until boot is finished, so its spares were
  // checked against every fuse record.
  assign lrc_busy_o = !mailbox_status.boot_done || mailbox_status.held || mailbox_status.entering;

  // ==========================================================================
  // Repair chain
  // ==========================================================================

  logic                       reload;
  logic                       reload_ok;
  logic                       reload_aborted;
  logic                       chain_busy;
  logic [ChainCountWidth-1:0] chain_loads;
  logic [ChainCountWidth-1:0] chain_ones;

  hw_lrc_chain #(
      .Srams(Srams)
  ) u_chain (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .entries_i       (entries),
      .pwr_ok_i        (pwr_ok_i),
      .hold_i          (mbist_run_i),
      .load_req_i      (load_req),
      .reload_i        (reload),
      .reload_ok_o     (reload_ok),
      .reload_aborted_o(reload_aborted),
      .repair_req_o    (repair_req_o),
      .repair_data_i   (repair_data_i),
      .loaded_o        (chain_loaded_o),
      .busy_o          (chain_busy),
      .loads_o         (chain_loads),
      .ones_o          (chain_ones)
  );

  // ==========================================================================
  // MBIST gate
  // ==========================================================================

  // A request stuck at its retry limit would hold its result, and the MBIST
  // with it, indefinitely. The gate therefore opens once the chain is loaded.
  assign repair_ready_o = mailbox_status.boot_done && chain_loaded_o &&
                          !mailbox_status.entering &&
                          (mailbox_status.stalled || (!mailbox_status.held && !bira_busy_i));

  // ==========================================================================
  // Commands, messages and registers
  // ==========================================================================

  hw_lrc_regs u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cmd_valid_i     (cmd_valid_i),
      .cmd_ready_o     (cmd_ready_o),
      .cmd_i           (cmd_i),
      .msg_valid_o     (msg_valid_o),
      .msg_ready_i     (msg_ready_i),
      .msg_o           (msg_o),
      .reg_req_i       (reg_req_i),
      .reg_rsp_o       (reg_rsp_o),
      .report_valid_i  (report_valid),
      .report_i        (report),
      .report_count_o  (report_count),
      .report_credit_i (report_credit_i),
      .restart_o       (restart),
      .restart_ok_i    (restart_ok),
      .clear_o         (clear),
      .reload_o        (reload),
      .reload_ok_i     (reload_ok),
      .reload_aborted_i(reload_aborted),
      .soft_enable_o   (soft_enable),
      .retry_timeout_o (retry_timeout),
      .retry_limit_o   (retry_limit),
      .mailbox_i       (mailbox_status),
      .entries_i       (entries),
      .used_i          (used),
      .bira_busy_i     (bira_busy_i),
      .bira_discard_i  (bira_discard_i),
      .chain_loaded_i  (chain_loaded_o),
      .repair_ready_i  (repair_ready_o),
      .chain_busy_i    (chain_busy),
      .load_held_i     (chain_busy && mbist_run_i),
      .chain_loads_i   (chain_loads),
      .chain_ones_i    (chain_ones)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT(LrcBuildSize_A, Srams <= MaxSrams)
  `HW_ASSERT(LrcEntriesBound_A, used <= EntryCountWidth'(LrcEntries))
  `HW_ASSERT(LrcBusyWithResult_A, result_valid_i && result_ready_o |-> !lrc_busy_o)
  `HW_ASSERT(LrcLoadedPower_A, chain_loaded_o |-> pwr_ok_i)
  `HW_ASSERT(LrcReadyLoaded_A, repair_ready_o |-> chain_loaded_o && mailbox_status.boot_done)
  `HW_ASSERT(
      LrcSoftRequestQueued_A,
      update && update_state == ENTRY_SOFT_REQUESTED |-> entries[update_index].state == ENTRY_SOFT_QUEUED)
  // Soft load pending after fill
  `HW_ASSERT(LrcReadyAfterSoft_A, fill && fill_entry.state == ENTRY_SOFT_QUEUED |=> !repair_ready_o)
  `HW_ASSERT_KNOWN(LrcBusyKnown_A, lrc_busy_o)
  `HW_ASSERT_KNOWN(LrcLoadedKnown_A, chain_loaded_o)

endmodule
