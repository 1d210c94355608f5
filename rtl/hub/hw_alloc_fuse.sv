// ============================================================================
// hw_alloc_fuse.sv  Fuse controller: boot read, programming, verify
// ============================================================================

module hw_alloc_fuse
  import hw_pkg::*;
  import hw_reg_pkg::*;
  import hw_alloc_pkg::*;
#(
    parameter  int unsigned Srams         = 16,
    parameter  int unsigned FuseRecords   = 32,
    parameter  int unsigned Clusters      = 4,
    parameter  int unsigned RecoveryReset = FuseRecoveryMax,
    localparam int unsigned IndexWidth    = $clog2(FuseRecords),
    localparam int unsigned ClusterIndex  = (Clusters > 1) ? $clog2(Clusters) : 1
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    // Fuse macro and timing
    output fuse_req_t                                               fuse_req_o,
    input  fuse_rsp_t                                               fuse_rsp_i,
    input  alloc_fuse_timing_t                                      timing_i,
    // Programming mode and commit
    input  logic                                                    program_on_grant_i,
    input  logic               [FuseRetryWidth-1:0]                 retry_limit_i,
    input  logic                                                    commit_start_i,
    input  logic                                                    grant_write_i,
    input  logic               [    CountWidth-1:0]                 waiting_count_i,
    output logic                                                    commit_active_o,
    output logic                                                    commit_end_o,
    // Boot read
    output logic                                                    boot_write_o,
    output logic               [    IndexWidth-1:0]                 boot_index_o,
    output fuse_record_t                                            boot_record_o,
    output record_state_e                                           boot_state_o,
    output logic                                                    boot_own_o,
    output logic               [  ClusterWidth-1:0]                 boot_owner_o,
    input  logic               [      Clusters-1:0][OwnedWidth-1:0] owned_i,
    output logic                                                    boot_read_done_o,
    input  logic                                                    boot_done_i,
    // Waiting record programming
    input  logic               [   FuseRecords-1:0]                 waiting_i,
    input  fuse_record_t       [   FuseRecords-1:0]                 shadow_i,
    output logic                                                    finish_valid_o,
    output logic               [    IndexWidth-1:0]                 finish_index_o,
    output logic                                                    finish_ok_o,
    output fuse_record_t                                            finish_record_o,
    // Failed record relocation
    output logic                                                    relocate_req_o,
    output fuse_record_t                                            relocate_record_o,
    input  logic                                                    relocate_ack_i,
    input  logic                                                    relocate_found_i,
    // Event pulses
    output logic                                                    programmed_o,
    output logic                                                    verify_fail_o,
    output logic                                                    retried_o,
    output logic                                                    no_spare_o
);

  `include "hw_assert.svh"

  localparam int unsigned BitIndexWidth = $clog2(FuseRecordWidth);

  typedef enum logic [2:0] {
    FUSE_BOOT_START = 3'd0,
    FUSE_BOOT_READ  = 3'd1,
    FUSE_DISTRIBUTE = 3'd2,
    FUSE_IDLE       = 3'd3,
    FUSE_LOAD       = 3'd4,
    FUSE_BLOW       = 3'd5,
    FUSE_VERIFY     = 3'd6,
    FUSE_RELOCATE   = 3'd7
  } fuse_state_e;

  fuse_state_e state_q, state_d;
  logic [FuseRecordWidth-1:0] rdata_q;
  logic [IndexWidth-1:0] index_q, index_d;
  fuse_record_t target_q;
  logic [FuseRecordWidth-1:0] blow_q, blow_d;
  logic markers_q, markers_d;
  logic [FuseRetryWidth-1:0] rounds_q, rounds_d;
  logic [FuseRetryWidth-1:0] limit_q;
  logic read_valid;
  logic decoded_q;
  logic start;
  logic start_write;
  logic [BitIndexWidth-1:0] start_bit;
  logic port_ready;
  logic port_done;
  logic [FuseRecordWidth-1:0] port_rdata;

  // ==========================================================================
  // Access to the macro
  // ==========================================================================

  // A record read is decoded in the cycle after it is done and used in the one after.
  hw_alloc_fuse_port #(
      .RecoveryReset(RecoveryReset)
  ) u_port (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (start),
      .write_i    (start_write),
      .record_i   (RecordWidth'(index_d)),
      .bit_index_i(start_bit),
      .ready_o    (port_ready),
      .done_o     (port_done),
      .rdata_o    (port_rdata),
      .timing_i   (timing_i),
      .fuse_req_o (fuse_req_o),
      .fuse_rsp_i (fuse_rsp_i)
  );

  assign rdata_q = port_rdata;

  assign read_valid = port_done && !fuse_req_o.write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decoded_q <= 1'b0;
    end else begin
      decoded_q <= read_valid;
    end
  end

  // ==========================================================================
  // Classification of the record read
  // ==========================================================================

  fuse_record_t raw;
  fuse_record_t fixed;
  fuse_record_t fixed_q;
  logic corrected;
  logic uncorrectable;
  logic class_free;
  logic class_lost;
  logic class_free_q;
  logic class_lost_q;
  logic marker_majority;
  logic owner_full;

  assign raw = fuse_record_t'(rdata_q);

  hw_secded_dec u_decode (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .code_i         (rdata_q),
      .code_o         (fixed),
      .corrected_o    (corrected),
      .uncorrectable_o(uncorrectable)
  );

  // The marker count is judged on the raw bits, before correction.
  assign class_free = (raw == '0);
  assign marker_majority = (raw.valid[0] && raw.valid[1]) || (raw.valid[0] && raw.valid[2])
      || (raw.valid[1] && raw.valid[2]);
  assign class_lost = !marker_majority || uncorrectable
      || (fixed.valid != ValidMarker) || fixed.zero
      || ((ClusterWidth + 1)'(fixed.owner) >= (ClusterWidth + 1)'(Clusters))
      || ((SramWidth + 1)'(fixed.repair.sram) >= (SramWidth + 1)'(Srams));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fixed_q      <= '0;
      class_free_q <= 1'b0;
      class_lost_q <= 1'b0;
    end else if (read_valid) begin
      fixed_q      <= fixed;
      class_free_q <= class_free;
      class_lost_q <= class_lost;
    end
  end

  // Owner full check
  assign owner_full = owned_i[ClusterIndex'(fixed_q.owner)] >= OwnedWidth'(RecordCeiling);

  always_comb begin
    boot_record_o = raw;
    boot_state_o  = RECORD_LOST;
    if (class_free_q) begin
      boot_state_o = RECORD_FREE;
    end else if (!class_lost_q && !owner_full) begin
      boot_record_o = fixed_q;
      boot_state_o  = RECORD_OWNED;
    end
  end

  // Corrected records used normally
  logic unused_corrected;
  assign unused_corrected = corrected;

  assign boot_write_o     = (state_q == FUSE_BOOT_READ) && decoded_q;
  assign boot_index_o     = index_q;
  assign boot_own_o       = boot_write_o && (boot_state_o == RECORD_OWNED);
  assign boot_owner_o     = fixed_q.owner;
  assign boot_read_done_o = (state_q != FUSE_BOOT_START) && (state_q != FUSE_BOOT_READ);


  // ==========================================================================
  // Sequence
  // ==========================================================================

  logic waiting_found;
  logic [FuseRecords-1:0] waiting_first;
  logic [IndexWidth-1:0] waiting_index;
  logic blow_found;
  logic [FuseRecordWidth-1:0] blow_first;
  logic [BitIndexWidth-1:0] blow_index;
  logic commit_active_q;
  logic program_enable;
  logic data_match;
  logic data_over;
  logic [FuseRecordWidth-1:0] data_under;
  logic [FuseRecordWidth-1:0] marker_under;
  logic rounds_left;
  logic retry;
  logic final_match;
  logic judge;

  hw_alloc_find #(
      .Width(FuseRecords)
  ) u_find_waiting (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .vector_i(waiting_i),
      .found_o (waiting_found),
      .onehot_o(waiting_first),
      .index_o (waiting_index)
  );

  logic unused_waiting_first;
  assign unused_waiting_first = ^waiting_first;

  hw_alloc_find #(
      .Width(FuseRecordWidth)
  ) u_find_bit (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .vector_i(blow_q),
      .found_o (blow_found),
      .onehot_o(blow_first),
      .index_o (blow_index)
  );

  assign program_enable = program_on_grant_i || commit_active_q;

  // In the data phase a blown bit that should be clear ends the record, and an
  // unblown bit is pulsed again while rounds are left. In the marker phase unblown
  // markers are pulsed again. Every other end is judged as the boot read would.
  assign data_over = ((rdata_q & ~target_q & ~MarkerMask) != '0);
  assign data_under = target_q & ~rdata_q & ~MarkerMask;
  assign data_match = !data_over && (data_under == '0);
  assign marker_under = MarkerMask & ~rdata_q;
  assign rounds_left = (rounds_q < limit_q);
  assign retry = markers_q ? ((marker_under != '0) && rounds_left) : (!data_over && rounds_left);
  assign final_match = !class_free_q && !class_lost_q && (fixed_q == target_q);
  assign judge = (state_q == FUSE_VERIFY) && decoded_q && !retry && (markers_q || !data_match);

  always_comb begin
    state_d     = state_q;
    index_d     = index_q;
    blow_d      = blow_q;
    markers_d   = markers_q;
    rounds_d    = rounds_q;
    start       = 1'b0;
    start_write = 1'b0;
    start_bit   = '0;
    unique case (state_q)
      // Boot read, one record at a time in record order. A record is classified
      // in the cycle that starts the read of the next.
      FUSE_BOOT_START: begin
        if (port_ready) begin
          start   = 1'b1;
          state_d = FUSE_BOOT_READ;
        end
      end
      FUSE_BOOT_READ: begin
        if (decoded_q) begin
          if (index_q == IndexWidth'(FuseRecords - 1)) begin
            state_d = FUSE_DISTRIBUTE;
          end else begin
            index_d = index_q + 1'b1;
            start   = 1'b1;
          end
        end
      end
      FUSE_DISTRIBUTE: begin
        if (boot_done_i) begin
          state_d = FUSE_IDLE;
        end
      end

      // Lowest waiting record first
      FUSE_IDLE: begin
        if (waiting_found && program_enable) begin
          index_d = waiting_index;
          state_d = FUSE_LOAD;
        end
      end
      FUSE_LOAD: begin
        blow_d    = shadow_i[index_q] & ~MarkerMask;
        markers_d = 1'b0;
        rounds_d  = '0;
        state_d   = FUSE_BLOW;
      end
      FUSE_BLOW: begin
        if (port_ready) begin
          start = 1'b1;
          if (blow_found) begin
            start_write = 1'b1;
            start_bit   = blow_index;
            blow_d      = blow_q & ~blow_first;
          end else begin
            state_d = FUSE_VERIFY;
          end
        end
      end
      FUSE_VERIFY: begin
        if (decoded_q) begin
          if (retry && (markers_q || !data_match)) begin
            blow_d   = markers_q ? marker_under : data_under;
            rounds_d = rounds_q + 1'b1;
            state_d  = FUSE_BLOW;
          end else if (!markers_q && data_match) begin
            blow_d    = MarkerMask;
            markers_d = 1'b1;
            state_d   = FUSE_BLOW;
          end else begin
            state_d = final_match ? FUSE_IDLE : FUSE_RELOCATE;
          end
        end
      end
      FUSE_RELOCATE: begin
        if (relocate_ack_i) begin
          state_d = FUSE_IDLE;
        end
      end
      default: state_d = FUSE_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= FUSE_BOOT_START;
      index_q   <= '0;
      target_q  <= '0;
      blow_q    <= '0;
      markers_q <= 1'b0;
      rounds_q  <= '0;
      limit_q   <= '0;
    end else begin
      state_q   <= state_d;
      index_q   <= index_d;
      blow_q    <= blow_d;
      markers_q <= markers_d;
      rounds_q  <= rounds_d;
      if (state_q == FUSE_LOAD) begin
        target_q <= shadow_i[index_q];
        limit_q  <= retry_limit_i;
      end
    end
  end

  // ==========================================================================
  // Fuse commit
  // ==========================================================================

  // A commit ends once nothing waits, with no grant being written and no record
  // in progress. A relocation keeps the waiting count above zero.
  logic commit_end;

  assign commit_end = commit_active_q && (state_q == FUSE_IDLE) && (waiting_count_i == '0)
      && !grant_write_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_active_q <= 1'b0;
    end else if (commit_start_i) begin
      commit_active_q <= 1'b1;
    end else if (commit_end) begin
      commit_active_q <= 1'b0;
    end
  end

  assign commit_active_o = commit_active_q;
  assign commit_end_o    = commit_end;

  // ==========================================================================
  // End of a record
  // ==========================================================================

  logic verified;
  logic failed;

  assign verified = judge && final_match;
  assign failed = judge && !final_match;

  // A failed record is marked lost together with the take of its replacement,
  // so the waiting count never reaches zero in between.
  assign finish_valid_o = verified || ((state_q == FUSE_RELOCATE) && relocate_ack_i);
  assign finish_index_o = index_q;
  assign finish_ok_o = verified;
  assign finish_record_o = raw;

  assign relocate_req_o = (state_q == FUSE_RELOCATE);
  assign relocate_record_o = target_q;

  assign programmed_o = verified;
  assign verify_fail_o = failed;
  assign retried_o = judge && (rounds_q != '0);
  assign no_spare_o = (state_q == FUSE_RELOCATE) && relocate_ack_i && !relocate_found_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT(
      FuseMarkersLast_A,
      fuse_req_o.strobe && fuse_req_o.write |-> MarkerMask[fuse_req_o.bit_index] == markers_q)
  `HW_ASSERT(FuseMarkersAfterData_A,
             state_q == FUSE_VERIFY && !markers_q && markers_d |-> data_match)
  `HW_ASSERT(
      FuseProgramsWaiting_A,
      (state_q == FUSE_BLOW) || (state_q == FUSE_VERIFY) || (state_q == FUSE_RELOCATE) |-> waiting_i[index_q])
  `HW_ASSERT(
      FuseRecordInRange_A,
      fuse_req_o.strobe |-> (RecordWidth + 1)'(fuse_req_o.record) < (RecordWidth + 1)'(FuseRecords))
  `HW_ASSERT(FuseTargetOwned_A, state_q == FUSE_BLOW |-> target_q.valid == ValidMarker)
  `HW_ASSERT(FuseDecodedAfterRead_A, decoded_q |-> !fuse_req_o.strobe)
  `HW_ASSERT(FuseBootStartIdle_A, state_q == FUSE_BOOT_START |-> !fuse_req_o.strobe)
  `HW_ASSERT(FuseRoundsInLimit_A,
             state_q == FUSE_BLOW || state_q == FUSE_VERIFY |-> rounds_q <= limit_q)
  `HW_ASSERT(FuseStartsOnlyEnabled_A,
             state_q == FUSE_IDLE && state_d == FUSE_LOAD |-> program_enable)
  `HW_ASSERT(FuseCommitAfterBoot_A, commit_start_i |-> boot_done_i && !commit_active_q)
  `HW_ASSERT(FuseCommitEndsEmpty_A, commit_end |-> waiting_count_i == '0 && !waiting_found)
  `HW_ASSERT(FuseOneVerdict_A, !(verified && failed))

endmodule
