// ============================================================================
// hw_access_tap_fv.sv  Fabric request through a TAP reset at any edge
// ============================================================================

module hw_access_tap_fv
  import hw_pkg::*;
  import hw_access_pkg::*;
#(
    parameter bit TestMode = 1'b0
) (
    input logic                          tck_i,
    input logic                          trst_ni,
    input logic                          rst_ni,
    input logic                          tms_i,
    input logic                          tdi_i,
    input logic                          ack_i,
    input host_rsp_t                     ack_data_i,
    input logic                          window_i,
    input logic                          pick_load_i,
    input logic                          pick_launch_i,
    input logic      [FabricDrWidth-1:0] pick_cmd_i,
    input logic                          step_i
);

  logic tap_load;
  logic tap_launch;
  fabric_cmd_t tap_cmd;
  logic seen_load;
  logic seen_launch;
  fabric_cmd_t seen_cmd;
  fabric_capture_t capture;
  logic req;
  host_req_t req_data;
  logic unused_tdo;
  logic unused_tdo_oe;

  hw_access_tap u_tap (
      .tck_i    (tck_i),
      .trst_ni  (trst_ni),
      .tms_i    (tms_i),
      .tdi_i    (tdi_i),
      .tdo_o    (unused_tdo),
      .tdo_oe_o (unused_tdo_oe),
      .load_o   (tap_load),
      .launch_o (tap_launch),
      .cmd_o    (tap_cmd),
      .capture_i(capture)
  );

  // ==========================================================================
  // TAP reset meeting an edge
  // ==========================================================================

  // In a window cycle trst_ni falls within the setup and hold time of the
  // closing edge. Each TAP output bit is then taken at that edge either as
  // driven or at its reset value, which is zero for all of them.
  assign seen_load   = tap_load && (!window_i || pick_load_i);
  assign seen_launch = tap_launch && (!window_i || pick_launch_i);
  assign seen_cmd    = window_i ? (tap_cmd & pick_cmd_i) : tap_cmd;

  hw_access_cdc_tck u_cdc_tck (
      .tck_i      (tck_i),
      .trst_ni    (trst_ni),
      .rst_ni     (rst_ni),
      .test_mode_i(TestMode),
      .load_i     (seen_load),
      .launch_i   (seen_launch),
      .cmd_i      (seen_cmd),
      .capture_o  (capture),
      .req_o      (req),
      .req_data_o (req_data),
      .ack_i      (ack_i),
      .ack_data_i (ack_data_i)
  );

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

  // Both resets are low in the first cycle and free afterwards. A window
  // cycle has trst_ni high and is followed by a cycle with trst_ni low. In the
  // scan tasks both can also fall and rise between two TCK edges.
  logic f_first = 1'b1;
  logic f_window_q;
  logic f_rst_q;
  logic f_reset_q;

  always_ff @(posedge tck_i) begin
    f_first    <= 1'b0;
    f_window_q <= window_i;
    f_rst_q    <= rst_ni;
  end

  // Set by rst_ni and cleared by the first TCK edge after it rises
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
      assume (!window_i);
    end else begin
      if (window_i) begin
        assume (trst_ni);
      end
      if (f_window_q) begin
        assume (!trst_ni);
      end
    end
  end

  // ==========================================================================
  // Clock side
  // ==========================================================================

  // Answer handshake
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

  // ==========================================================================
  // Launched command
  // ==========================================================================

  // Fields of the command that the TAP drives in each launch cycle, before
  // any window
  host_req_t f_fields_q;
  host_req_t f_req_data_q;
  logic      f_launch_q;
  logic      f_window_launch_q;
  logic      f_pulse_launch_q;

  // A pulse launch has a fabric reset pulse that holds no TCK edge between
  // its load edge and its launch edge
  always_ff @(posedge tck_i) begin
    f_launch_q        <= tap_launch;
    f_window_launch_q <= tap_launch && window_i;
    f_pulse_launch_q  <= tap_launch && f_reset_q && rst_ni && f_rst_q;
    f_req_data_q      <= req_data;
    if (tap_launch) begin
      f_fields_q <= '{
          write: tap_cmd.write,
          addr: {tap_cmd.word_addr, 2'b00},
          wdata: tap_cmd.wdata
      };
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (!f_first) begin
      // The request rises only after a launch and with its whole command
      if (req && !f_req_q) begin
        assert (f_launch_q);
        assert (req_data == f_fields_q);
      end

      // The fields hold while the request is high
      if (req && f_req_q) begin
        assert (req_data == f_req_data_q);
      end

      // Reachability
      cover (f_window_launch_q && req && !f_req_q && (f_fields_q.write || (f_fields_q.addr != '0)));
      cover (f_window_launch_q && !req && !f_req_q);
    end
  end

  // ==========================================================================
  // Crossing assertions
  // ==========================================================================

  // A window edge takes each command bit on its own, which the launched
  // fields cannot follow, so the launch rule is not checked there
  hw_access_tck_check_fv #(
      .Fields  (1'b1),
      .CoverCut(1'b0)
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
      .launch_busy_i (seen_launch && u_cdc_tck.busy),
      .fields_valid_i(!window_i)
  );

  // A fabric reset pulse between the load and the launch
  if (TestMode) begin : g_scan_cover
    always_comb begin
      if (!f_first) begin
        cover (f_pulse_launch_q && !req && !f_req_q);
      end
    end
  end
`endif

endmodule
