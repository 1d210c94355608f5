// ============================================================================
// hw_alloc_fuse_port.sv  Timed fuse macro access
// ============================================================================

module hw_alloc_fuse_port
  import hw_pkg::*;
  import hw_reg_pkg::*;
#(
    parameter int unsigned RecoveryReset = FuseRecoveryMax
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Access request
    input  logic                                     start_i,
    input  logic                                     write_i,
    input  logic               [    RecordWidth-1:0] record_i,
    input  logic               [                4:0] bit_index_i,
    output logic                                     ready_o,
    output logic                                     done_o,
    output logic               [FuseRecordWidth-1:0] rdata_o,
    // Times, sampled at start
    input  alloc_fuse_timing_t                       timing_i,
    // Fuse macro
    output fuse_req_t                                fuse_req_o,
    input  fuse_rsp_t                                fuse_rsp_i
);

  `include "hw_assert.svh"

  // Strobe-low cycles that every access gives anyway: hold, the start cycle of
  // the next access and its setup.
  localparam int unsigned GapCycles = 3;
  localparam int unsigned CountWidth = FusePulseWidth;

  typedef enum logic [2:0] {
    PORT_IDLE    = 3'd0,
    PORT_SETUP   = 3'd1,
    PORT_STROBE  = 3'd2,
    PORT_HOLD    = 3'd3,
    PORT_RECOVER = 3'd4
  } port_state_e;

  port_state_e state_q, state_d;
  fuse_req_t request_q;
  logic [CountWidth-1:0] strobe_cycles_q;
  logic [FuseRecoveryWidth-1:0] recover_cycles_q;
  logic [CountWidth-1:0] count_q, count_d;
  logic done_q;
  logic [FuseRecordWidth-1:0] rdata_q;
  logic [FuseRecoveryWidth-1:0] recover_extra;

  assign ready_o = (state_q == PORT_IDLE);

  logic unused_timing;
  assign unused_timing = ^{timing_i.zero_hi, timing_i.zero_mid, timing_i.zero_lo};

  // Recovery beyond the gap
  assign recover_extra = (timing_i.recovery > FuseRecoveryWidth'(GapCycles))
      ? timing_i.recovery - FuseRecoveryWidth'(GapCycles) : '0;

  // ==========================================================================
  // Sequence
  // ==========================================================================

  always_comb begin
    state_d = state_q;
    count_d = count_q;
    unique case (state_q)
      PORT_IDLE: begin
        if (start_i) begin
          state_d = PORT_SETUP;
        end
      end
      PORT_SETUP: begin
        count_d = strobe_cycles_q - 1'b1;
        state_d = PORT_STROBE;
      end
      PORT_STROBE: begin
        if (count_q == '0) begin
          state_d = PORT_HOLD;
        end else begin
          count_d = count_q - 1'b1;
        end
      end
      PORT_HOLD: begin
        count_d = CountWidth'(recover_cycles_q);
        state_d = (request_q.write && (recover_cycles_q != '0)) ? PORT_RECOVER : PORT_IDLE;
      end
      PORT_RECOVER: begin
        if (count_q == CountWidth'(1)) begin
          state_d = PORT_IDLE;
        end else begin
          count_d = count_q - 1'b1;
        end
      end
      default: state_d = PORT_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // A reset may cut a pulse, so the first access waits out a recovery.
      state_q          <= PORT_RECOVER;
      count_q          <= CountWidth'(RecoveryReset);
      request_q        <= '0;
      strobe_cycles_q  <= '0;
      recover_cycles_q <= '0;
      done_q           <= 1'b0;
      rdata_q          <= '0;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
      done_q  <= (state_q == PORT_HOLD);
      if ((state_q == PORT_IDLE) && start_i) begin
        request_q.write     <= write_i;
        request_q.record    <= record_i;
        request_q.bit_index <= bit_index_i;
        strobe_cycles_q     <= write_i ? timing_i.program_pulse : CountWidth'(timing_i.read_strobe);
        recover_cycles_q    <= recover_extra;
      end
      request_q.strobe <= (state_d == PORT_STROBE);
      if (state_q == PORT_HOLD) begin
        rdata_q <= fuse_rsp_i.rdata;
      end
    end
  end

  assign done_o     = done_q;
  assign rdata_o    = rdata_q;
  assign fuse_req_o = request_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT(FusePortRecoveryReset_A, RecoveryReset >= 1)
  `HW_ASSERT(FusePortStartIdle_A, start_i |-> ready_o)
  `HW_ASSERT(FusePortFieldsStable_A, state_q != PORT_IDLE && state_q != PORT_RECOVER && $past
                                     (state_q != PORT_IDLE) |-> $stable
                                     ({request_q.write, request_q.record, request_q.bit_index}))
  `HW_ASSERT(FusePortStrobeInState_A, request_q.strobe == (state_q == PORT_STROBE))
  `HW_ASSERT(FusePortSetupBeforeStrobe_A, $rose(request_q.strobe) |-> $past(state_q == PORT_SETUP))
  `HW_ASSERT(FusePortStrobeLength_A, state_q == PORT_STROBE |-> strobe_cycles_q != '0)
  `HW_ASSERT(FusePortStrobeFields_A, request_q.strobe |-> $stable(request_q.record))

endmodule
