// ============================================================================
// hw_lrc_regs.sv  Local repair cache commands, messages and registers
// ============================================================================

module hw_lrc_regs
  import hw_pkg::*;
  import hw_reg_pkg::*;
  import hw_lrc_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Commands and messages
    input  logic                                        cmd_valid_i,
    output logic                                        cmd_ready_o,
    input  cmd_t                                        cmd_i,
    output logic                                        msg_valid_o,
    input  logic                                        msg_ready_i,
    output msg_t                                        msg_o,
    // Register bus
    input  reg_req_t                                    reg_req_i,
    output reg_rsp_t                                    reg_rsp_o,
    // Report stream
    input  logic                                        report_valid_i,
    input  lrc_report_fields_t                          report_i,
    output logic                [ ReportCountWidth-1:0] report_count_o,
    input  logic                                        report_credit_i,
    // Command actions
    output logic                                        restart_o,
    input  logic                                        restart_ok_i,
    output logic                                        clear_o,
    output logic                                        reload_o,
    input  logic                                        reload_ok_i,
    input  logic                                        reload_aborted_i,
    // Setting outputs
    output logic                                        soft_enable_o,
    output logic                [RetryTimeoutWidth-1:0] retry_timeout_o,
    output logic                [  RetryLimitWidth-1:0] retry_limit_o,
    // Register contents
    input  lrc_mailbox_status_t                         mailbox_i,
    input  lrc_entry_t          [       LrcEntries-1:0] entries_i,
    input  logic                [  EntryCountWidth-1:0] used_i,
    input  logic                                        bira_busy_i,
    input  logic                                        bira_discard_i,
    input  logic                                        chain_loaded_i,
    input  logic                                        repair_ready_i,
    input  logic                                        chain_busy_i,
    input  logic                                        load_held_i,
    input  logic                [  ChainCountWidth-1:0] chain_loads_i,
    input  logic                [  ChainCountWidth-1:0] chain_ones_i
);

  `include "hw_assert.svh"

  // ==========================================================================
  // Command buffer and execution
  // ==========================================================================

  logic awake_q;
  logic cmd_full_q;
  cmd_t cmd_q;
  lrc_cmd_fields_t cmd_fields;
  lrc_cmd_state_e cmd_state_q, cmd_state_d;
  status_e cmd_status_q, cmd_status_d;
  logic compl_load;

  // Ready after first edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awake_q <= 1'b0;
    end else begin
      awake_q <= 1'b1;
    end
  end

  assign cmd_ready_o = awake_q && !cmd_full_q;
  assign cmd_fields  = lrc_cmd_fields_t'(cmd_q.fields);

  always_comb begin
    cmd_state_d  = cmd_state_q;
    cmd_status_d = cmd_status_q;
    restart_o    = 1'b0;
    clear_o      = 1'b0;
    reload_o     = 1'b0;

    unique case (cmd_state_q)
      LRC_CMD_IDLE: begin
        if (cmd_full_q) begin
          cmd_state_d  = LRC_CMD_ANSWER;
          cmd_status_d = STATUS_ERROR;
          if (cmd_q.mtype == MSG_LRC_CMD) begin
            unique case (cmd_fields.op)
              LRC_OP_RESTART: begin
                restart_o    = 1'b1;
                cmd_status_d = restart_ok_i ? STATUS_OK : STATUS_ERROR;
              end
              LRC_OP_RELOAD: begin
                reload_o    = 1'b1;
                cmd_state_d = LRC_CMD_RELOAD;
              end
              LRC_OP_CLEAR: begin
                clear_o      = 1'b1;
                cmd_status_d = STATUS_OK;
              end
              default: cmd_status_d = STATUS_ERROR;
            endcase
          end
        end
      end

      LRC_CMD_RELOAD: begin
        if (reload_ok_i) begin
          cmd_state_d  = LRC_CMD_ANSWER;
          cmd_status_d = STATUS_OK;
        end else if (reload_aborted_i) begin
          cmd_state_d  = LRC_CMD_ANSWER;
          cmd_status_d = STATUS_ABORTED;
        end
      end

      LRC_CMD_ANSWER: begin
        if (compl_load) begin
          cmd_state_d = LRC_CMD_IDLE;
        end
      end

      default: cmd_state_d = LRC_CMD_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_full_q   <= 1'b0;
      cmd_q        <= '0;
      cmd_state_q  <= LRC_CMD_IDLE;
      cmd_status_q <= STATUS_OK;
    end else begin
      cmd_state_q  <= cmd_state_d;
      cmd_status_q <= cmd_status_d;
      if (cmd_valid_i && cmd_ready_o) begin
        cmd_full_q <= 1'b1;
        cmd_q      <= cmd_i;
      end else if (compl_load) begin
        cmd_full_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Report queue and message register
  // ==========================================================================

  logic                                      report_out_valid;
  logic                                      report_pop;
  logic                                      report_room;
  logic                                      credit_q;
  lrc_report_fields_t                        report_head;
  logic               [ReportCountWidth-1:0] report_count;

  hw_fifo #(
      .Width     (FieldsWidth),
      .Depth     (ReportDepth),
      .CountWidth(ReportCountWidth)
  ) u_reports (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (report_valid_i),
      .in_ready_o (report_room),
      .in_data_i  (report_i),
      .out_valid_o(report_out_valid),
      .out_ready_i(report_pop),
      .out_data_o (report_head),
      .count_o    (report_count)
  );

  logic msg_valid_q;
  msg_t msg_q;
  logic msg_free;
  compl_fields_t compl_fields;

  assign msg_free = !msg_valid_q || msg_ready_i;

  always_comb begin
    compl_fields        = '0;
    compl_fields.unit   = UNIT_LRC;
    compl_fields.status = cmd_status_q;
  end

  assign report_count_o = report_count;

  // The controller keeps one report entry for this cluster. It returns as a
  // credit when a host removes the report.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= 1'b1;
    end else if (report_credit_i) begin
      credit_q <= 1'b1;
    end else if (report_pop) begin
      credit_q <= 1'b0;
    end
  end

  // Report and COMPL order
  assign report_pop = msg_free && report_out_valid && credit_q;
  assign compl_load = msg_free && !report_pop && (cmd_state_q == LRC_CMD_ANSWER);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_valid_q <= 1'b0;
      msg_q       <= '0;
    end else begin
      if (report_pop) begin
        msg_valid_q  <= 1'b1;
        msg_q        <= '0;
        msg_q.mtype  <= MSG_LRC_REPORT;
        msg_q.fields <= report_head;
      end else if (compl_load) begin
        msg_valid_q  <= 1'b1;
        msg_q        <= '0;
        msg_q.mtype  <= MSG_COMPL;
        msg_q.tag    <= cmd_q.tag;
        msg_q.fields <= compl_fields;
      end else if (msg_ready_i) begin
        msg_valid_q <= 1'b0;
      end
    end
  end

  assign msg_valid_o = msg_valid_q;
  assign msg_o       = msg_q;

  // ==========================================================================
  // Settings and counts
  // ==========================================================================

  logic        [RetryTimeoutWidth-1:0] retry_timeout_q;
  logic        [  RetryLimitWidth-1:0] retry_limit_q;
  logic        [       CountWidth-1:0] discards_q;
  logic                                soft_enable_q;
  lrc_config_t                         config_read;
  logic                                timeout_write;
  logic                                limit_write;
  logic                                config_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_timeout_q <= RetryTimeoutReset;
      retry_limit_q   <= RetryLimitReset;
      discards_q      <= '0;
      soft_enable_q   <= 1'b0;
    end else begin
      if (config_write) begin
        soft_enable_q <= reg_req_i.wdata[0];
      end
      if (timeout_write) begin
        retry_timeout_q <= reg_req_i.wdata[RetryTimeoutWidth-1:0];
      end
      if (limit_write) begin
        retry_limit_q <= reg_req_i.wdata[RetryLimitWidth-1:0];
      end
      if (bira_discard_i && (discards_q != '1)) begin
        discards_q <= discards_q + 1'b1;
      end
    end
  end

  assign retry_timeout_o = retry_timeout_q;
  assign retry_limit_o   = retry_limit_q;
  assign soft_enable_o   = soft_enable_q;

  always_comb begin
    config_read             = '0;
    config_read.soft_enable = soft_enable_q;
  end

  // ==========================================================================
  // Register reads and writes
  // ==========================================================================

  lrc_status_t                       status;
  logic                              reg_hit;
  logic        [                7:0] reg_offset;
  logic        [EntryIndexWidth-1:0] entry_index;
  reg_rsp_t reg_rsp_q, reg_rsp_d;

  always_comb begin
    status                 = '0;
    status.boot_done       = mailbox_i.boot_done;
    status.chain_loaded    = chain_loaded_i;
    status.outstanding     = mailbox_i.outstanding;
    status.busy            = mailbox_i.requesting || bira_busy_i;
    status.retry_limit_hit = mailbox_i.retry_limit_hit;
    status.protocol_error  = mailbox_i.protocol_error;
    status.boot_mismatch   = mailbox_i.boot_mismatch;
    status.reload_pending  = chain_busy_i;
    status.seq             = mailbox_i.seq;
    status.entries         = used_i;
    status.no_entry        = mailbox_i.no_entry;
    status.repair_ready    = repair_ready_i;
    status.load_held       = load_held_i;
    status.report_waiting  = report_out_valid && !credit_q;
  end

  assign reg_hit     = reg_req_i.valid && (reg_req_i.addr[11:8] == 4'(UNIT_LRC));
  assign reg_offset  = reg_req_i.addr[7:0];
  assign entry_index = reg_offset[EntryIndexWidth+1:2];

  // Unmapped or read-only errors
  always_comb begin
    reg_rsp_d     = '0;
    timeout_write = 1'b0;
    limit_write   = 1'b0;
    config_write  = 1'b0;
    if (reg_hit) begin
      reg_rsp_d.error = 1'b0;
      if (reg_offset[1:0] != 2'b00) begin
        reg_rsp_d.error = 1'b1;
      end else if (reg_offset == CREG_LRC_RETRY_TIMEOUT) begin
        reg_rsp_d.rdata = 32'(retry_timeout_q);
        timeout_write   = reg_req_i.write;
      end else if (reg_offset == CREG_LRC_RETRY_LIMIT) begin
        reg_rsp_d.rdata = 32'(retry_limit_q);
        limit_write     = reg_req_i.write;
      end else if (reg_offset == CREG_LRC_CONFIG) begin
        reg_rsp_d.rdata = config_read;
        config_write    = reg_req_i.write;
      end else if (reg_req_i.write) begin
        reg_rsp_d.error = 1'b1;
      end else if (reg_offset == CREG_LRC_STATUS) begin
        reg_rsp_d.rdata = status;
      end else if (reg_offset == CREG_LRC_COUNTS) begin
        reg_rsp_d.rdata = {8'b0, discards_q, mailbox_i.resends, mailbox_i.dropped};
      end else if (reg_offset == CREG_LRC_UNREPAIRED) begin
        reg_rsp_d.rdata = mailbox_i.unrepaired[31:0];
      end else if (reg_offset == CREG_LRC_UNREPAIRED + 8'h04) begin
        reg_rsp_d.rdata = mailbox_i.unrepaired[63:32];
      end else if (reg_offset == CREG_LRC_LAST) begin
        reg_rsp_d.rdata = 32'(mailbox_i.last);
      end else if (reg_offset == CREG_LRC_CHAIN) begin
        reg_rsp_d.rdata = {chain_ones_i, chain_loads_i};
      end else if (reg_offset[7] == CREG_LRC_ENTRY[7]) begin
        reg_rsp_d.rdata = 32'(entries_i[entry_index]);
      end else begin
        reg_rsp_d.error = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rsp_q <= '0;
    end else begin
      reg_rsp_q <= reg_rsp_d;
    end
  end

  assign reg_rsp_o = reg_rsp_q;

  logic unused_fields;
  assign unused_fields = ^{reg_req_i.host, reg_req_i.wdata[31:RetryTimeoutWidth],
                           mailbox_i.entering, mailbox_i.held, mailbox_i.stalled,
                           cmd_fields.zero};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT_HANDSHAKE(LrcCmdHandshake_A, cmd_valid_i, cmd_ready_o, cmd_i)
  `HW_ASSERT_HANDSHAKE(LrcMsgHandshake_A, msg_valid_o, msg_ready_i, msg_o)
  `HW_ASSERT(LrcCmdOneDeep_A, cmd_valid_i && cmd_ready_o |-> !cmd_full_q)
  `HW_ASSERT(LrcCmdExecFull_A, cmd_state_q != LRC_CMD_IDLE |-> cmd_full_q)
  `HW_ASSERT(LrcReportPush_A, report_valid_i |-> report_room)
  `HW_ASSERT(LrcReportWithCredit_A, report_pop |-> credit_q)
  `HW_ASSERT(LrcCreditOnce_A, report_credit_i |-> !credit_q)
  `HW_ASSERT(LrcComplOnce_A, compl_load |-> cmd_full_q && cmd_state_q == LRC_CMD_ANSWER)
  `HW_ASSERT(LrcReloadOutcome_A, reload_ok_i || reload_aborted_i |-> cmd_state_q == LRC_CMD_RELOAD)
  `HW_ASSERT(LrcRegKnown_A, reg_hit |-> !$isunknown(reg_req_i))
  `HW_ASSERT_KNOWN(LrcMsgValidKnown_A, msg_valid_o)
  `HW_ASSERT_KNOWN(LrcCmdReadyKnown_A, cmd_ready_o)

endmodule
