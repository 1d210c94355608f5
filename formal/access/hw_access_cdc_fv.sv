// ============================================================================
// hw_access_cdc_fv.sv  TAP status through a fabric reset at any cycle
// ============================================================================

module hw_access_cdc_fv
  import hw_pkg::*;
  import hw_access_pkg::*;
#(
    parameter int unsigned AbortEdges  = 4,
    parameter int unsigned AcceptEdges = 4,
    parameter bit          TestMode    = 1'b0
) (
    input logic        tck_i,
    input logic        trst_ni,
    input logic        rst_ni,
    input logic        load_i,
    input logic        launch_i,
    input fabric_cmd_t cmd_i,
    input logic        ack_i,
    input host_rsp_t   ack_data_i,
    input logic        step_i
);

  fabric_capture_t capture;
  logic req;
  host_req_t req_data;

  hw_access_cdc_tck u_cdc_tck (
      .tck_i      (tck_i),
      .trst_ni    (trst_ni),
      .rst_ni     (rst_ni),
      .test_mode_i(TestMode),
      .load_i     (load_i),
      .launch_i   (launch_i),
      .cmd_i      (cmd_i),
      .capture_o  (capture),
      .req_o      (req),
      .req_data_o (req_data),
      .ack_i      (ack_i),
      .ack_data_i (ack_data_i)
  );

  logic unused_req_data;
  assign unused_req_data = ^req_data;

`ifdef FORMAL
  // ==========================================================================
  // Proof steps
  // ==========================================================================

`ifdef FORMAL_MULTICLOCK
  // The scan tasks take two proof steps for each TCK cycle, one in each phase.
  // The script turns the register below into one clocked by the proof step.
  logic f_step_tck_q;

  always_ff @(posedge step_i) begin
    f_step_tck_q <= tck_i;
  end

  always_comb begin
    assume (tck_i != f_step_tck_q);
  end
`endif

  // ==========================================================================
  // Resets
  // ==========================================================================

  // Both resets are low in the first cycle. rst_ni is free afterwards, so the
  // fabric reset can fall and rise in any cycle. In the scan tasks it can
  // also fall and rise between two TCK edges.
  logic f_first = 1'b1;
  logic f_reset_q;

  always_ff @(posedge tck_i) begin
    f_first <= 1'b0;
  end

  // Set by rst_ni and cleared by the first TCK edge after it rises, so each
  // cycle in which the fabric reset was low reads it
  always_ff @(posedge tck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_reset_q <= 1'b1;
    end else begin
      f_reset_q <= 1'b0;
    end
  end

  always_comb begin
    if (f_first) begin
      assume (!trst_ni);
      assume (!rst_ni);
    end else begin
      assume (trst_ni);
    end
  end

  // ==========================================================================
  // Clock side
  // ==========================================================================

  // The register file never answers BUSY, and ABORTED carries no data. The
  // handshake itself is modelled by hw_access_ack_fv.
  logic f_req_q;
  logic f_ack_q;

  hw_access_ack_fv u_ack (
      .tck_i     (tck_i),
      .rst_ni    (rst_ni),
      .first_i   (f_first),
      .req_i     (req),
      .ack_i     (ack_i),
      .ack_data_i(ack_data_i),
      .req_q_o   (f_req_q),
      .ack_q_o   (f_ack_q)
  );

  always_comb begin
    assume (ack_data_i.status != FABRIC_BUSY);
    if (ack_data_i.status == FABRIC_ABORTED) begin
      assume (ack_data_i.rdata == '0);
    end
  end

  // ==========================================================================
  // Expected status
  // ==========================================================================

  // A launch is clean when no handshake can be in progress, so it is taken or
  // refused as launched in reset. The cut age counts cycles from the first
  // cycle of fabric reset after a clean launch. Each launch also records
  // whether its request rose, whether a fabric reset came after it, and
  // whether rst_ni was low at one of the edges since. The quiet count holds
  // the TCK edges since the last one that found the fabric reset, and a clean
  // launch after AcceptEdges of them is expected to raise its request.
  logic                  f_launched_q;
  logic                  f_answered_q;
  host_rsp_t             f_answer_q;
  logic            [1:0] f_ack_low_q;
  logic                  f_clean;
  logic                  f_open_q;
  logic            [2:0] f_cut_age_q;
  fabric_capture_t       f_capture_q;
  logic                  f_launch_q;
  logic                  f_rose_q;
  logic                  f_cut_q;
  logic                  f_cut_at_edge_q;
  logic            [2:0] f_quiet_q;
  logic                  f_take_q;

  assign f_clean = launch_i && !req && !ack_i && (f_ack_low_q == 2'd3);

  always_ff @(posedge tck_i) begin
    f_capture_q <= capture;
    f_launch_q  <= launch_i;
    f_take_q    <= f_clean && !f_reset_q && (f_quiet_q >= 3'(AcceptEdges));
    if (f_first || f_reset_q) begin
      f_quiet_q <= '0;
    end else if (f_quiet_q != 3'd7) begin
      f_quiet_q <= f_quiet_q + 3'd1;
    end
    if (f_first) begin
      f_launched_q    <= 1'b0;
      f_answered_q    <= 1'b0;
      f_answer_q      <= '0;
      f_ack_low_q     <= '0;
      f_open_q        <= 1'b0;
      f_cut_age_q     <= '0;
      f_rose_q        <= 1'b0;
      f_cut_q         <= 1'b0;
      f_cut_at_edge_q <= 1'b0;
    end else begin
      f_ack_low_q <= ack_i ? 2'd0 : ((f_ack_low_q == 2'd3) ? 2'd3 : f_ack_low_q + 2'd1);
      if (launch_i) begin
        f_launched_q    <= 1'b1;
        f_answered_q    <= 1'b0;
        f_open_q        <= f_clean;
        f_cut_age_q     <= (f_clean && f_reset_q) ? 3'd1 : 3'd0;
        f_rose_q        <= 1'b0;
        f_cut_q         <= f_reset_q;
        f_cut_at_edge_q <= !rst_ni;
      end else begin
        if (ack_i && !f_ack_q) begin
          f_answered_q <= 1'b1;
          f_answer_q   <= ack_data_i;
        end
        if (f_open_q && (f_cut_age_q != 3'd0) && (f_cut_age_q != 3'd7)) begin
          f_cut_age_q <= f_cut_age_q + 3'd1;
        end else if (f_open_q && (f_cut_age_q == 3'd0) && f_reset_q) begin
          f_cut_age_q <= 3'd1;
        end
        if (req && !f_req_q) begin
          f_rose_q <= 1'b1;
        end
        if (f_reset_q) begin
          f_cut_q <= 1'b1;
        end
        if (!rst_ni) begin
          f_cut_at_edge_q <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (!f_first) begin
      // Only an answer of the clock side ends other than BUSY or ABORTED
      if (f_launched_q && (capture.status != FABRIC_BUSY) &&
          (capture.status != FABRIC_ABORTED)) begin
        assert (f_answered_q);
        assert (capture.status == f_answer_q.status);
        assert (capture.rdata == f_answer_q.rdata);
      end

      // No read data without an answer
      if (f_launched_q && ((capture.status == FABRIC_BUSY) ||
                           (capture.status == FABRIC_ABORTED))) begin
        assert (capture.rdata == '0);
      end

      // A cut access leaves BUSY within the bound
      if (f_open_q && (f_cut_age_q >= 3'(AbortEdges))) begin
        assert (capture.status != FABRIC_BUSY);
      end

      // A result holds until the next launch
      if (!f_launch_q && (f_capture_q.status != FABRIC_BUSY)) begin
        assert (capture == f_capture_q);
      end

      // The TAP's own ABORTED only for an access whose request never rose or
      // was cut
      if (f_launched_q && f_rose_q && (capture.status == FABRIC_ABORTED) &&
          !(f_answered_q && (f_answer_q.status == FABRIC_ABORTED))) begin
        assert (f_cut_q);
      end

      // A clean launch long after the fabric reset is taken
      if (f_take_q && !f_reset_q) begin
        assert (req);
      end

      // Reachability
      cover (f_open_q && !f_answered_q && (f_cut_age_q == 3'(AbortEdges)) &&
             (capture.status == FABRIC_ABORTED));
      cover (f_open_q && f_answered_q && (f_cut_age_q != 3'd0) &&
             (capture.status == FABRIC_DENIED));
    end
  end

  // ==========================================================================
  // Crossing assertions
  // ==========================================================================

  // Loads and launches are free here, so the field rules are left to the
  // request harness
  hw_access_tck_check_fv #(
      .Fields  (1'b0),
      .CoverCut(TestMode)
  ) u_check (
      .tck_i         (tck_i),
      .first_i       (f_first),
      .check_rst_ni  (u_cdc_tck.check_rst_n),
      .req_i         (u_cdc_tck.req_q),
      .ack_i         (u_cdc_tck.ack_sync),
      .mark_i        (u_cdc_tck.reset_mark_q),
      .req_data_i    (u_cdc_tck.req_data_q),
      .accept_i      (u_cdc_tck.accept),
      .cmd_fields_i  (u_cdc_tck.cmd_fields),
      .abort_seen_i  (u_cdc_tck.fabric_reset_seen),
      .launch_busy_i (launch_i && u_cdc_tck.busy),
      .fields_valid_i(1'b0)
  );

  // Reset pulses that hold no TCK edge, before and after the request rose
  if (TestMode) begin : g_scan_cover
    always_comb begin
      if (!f_first) begin
        cover (f_launched_q && !f_rose_q && f_cut_q && !f_cut_at_edge_q &&
               (capture.status == FABRIC_ABORTED));
        cover (f_launched_q && f_rose_q && f_cut_q && !f_cut_at_edge_q &&
               (capture.status == FABRIC_ABORTED));
      end
    end
  end
`endif

endmodule
