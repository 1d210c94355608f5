// ============================================================================
// hw_access_tap.sv  TAP controller, instruction and data registers
// ============================================================================

module hw_access_tap
  import hw_access_pkg::*;
(
    input  logic            tck_i,
    input  logic            trst_ni,
    input  logic            tms_i,
    input  logic            tdi_i,
    output logic            tdo_o,
    output logic            tdo_oe_o,
    output logic            load_o,
    output logic            launch_o,
    output fabric_cmd_t     cmd_o,
    input  fabric_capture_t capture_i
);

  `include "hw_assert.svh"

  logic [IrWidth-1:0] ir_shift_q, ir_shift_d;
  logic bypass_q, bypass_d;
  logic [FabricDrWidth-1:0] dr_q, dr_d;
  logic tdo_q, tdo_d;
  logic tdo_oe_q;
  tap_state_e state_q, state_d;
  tap_instr_e ir_q, ir_d;

  // ==========================================================================
  // State machine
  // ==========================================================================

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      TAP_TEST_LOGIC_RESET: state_d = tms_i ? TAP_TEST_LOGIC_RESET : TAP_RUN_TEST_IDLE;
      TAP_RUN_TEST_IDLE:    state_d = tms_i ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      TAP_SELECT_DR_SCAN:   state_d = tms_i ? TAP_SELECT_IR_SCAN : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR:       state_d = tms_i ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:         state_d = tms_i ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:         state_d = tms_i ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:         state_d = tms_i ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:         state_d = tms_i ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:        state_d = tms_i ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      TAP_SELECT_IR_SCAN:   state_d = tms_i ? TAP_TEST_LOGIC_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR:       state_d = tms_i ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:         state_d = tms_i ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:         state_d = tms_i ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:         state_d = tms_i ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:         state_d = tms_i ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR:        state_d = tms_i ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      default:              state_d = TAP_TEST_LOGIC_RESET;
    endcase
  end

  // ==========================================================================
  // Instruction register
  // ==========================================================================

  always_comb begin
    ir_shift_d = ir_shift_q;
    ir_d       = ir_q;
    unique case (state_q)
      TAP_TEST_LOGIC_RESET: ir_d = IR_IDCODE;
      TAP_CAPTURE_IR:       ir_shift_d = IrCaptureValue;
      TAP_SHIFT_IR:         ir_shift_d = {tdi_i, ir_shift_q[IrWidth-1:1]};
      TAP_UPDATE_IR: begin
        unique case (ir_shift_q)
          IR_IDCODE: ir_d = IR_IDCODE;
          IR_FABRIC: ir_d = IR_FABRIC;
          default:   ir_d = IR_BYPASS;
        endcase
      end
      default:              ;
    endcase
  end

  // ==========================================================================
  // Data registers
  // ==========================================================================

  // IDCODE shares the low bits of the FABRIC register. Update-DR clears start,
  // so start is set only in the DR column and a trst_ni transient of the state
  // register that passes through Update-DR from an IR state launches nothing.
  always_comb begin
    dr_d     = dr_q;
    bypass_d = bypass_q;
    unique case (state_q)
      TAP_CAPTURE_DR: begin
        bypass_d = 1'b0;
        unique case (ir_q)
          IR_IDCODE: dr_d = FabricDrWidth'(IdcodeValue);
          IR_FABRIC: dr_d = capture_i;
          default:   ;
        endcase
      end
      TAP_SHIFT_DR: begin
        bypass_d = tdi_i;
        unique case (ir_q)
          IR_IDCODE: dr_d[IdcodeWidth-1:0] = {tdi_i, dr_q[IdcodeWidth-1:1]};
          IR_FABRIC: dr_d = {tdi_i, dr_q[FabricDrWidth-1:1]};
          default:   ;
        endcase
      end
      TAP_UPDATE_DR: dr_d[FabricDrWidth-1] = 1'b0;
      default: ;
    endcase
  end

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      state_q    <= TAP_TEST_LOGIC_RESET;
      ir_shift_q <= IrCaptureValue;
      ir_q       <= IR_IDCODE;
      bypass_q   <= 1'b0;
      dr_q       <= '0;
    end else begin
      state_q    <= state_d;
      ir_shift_q <= ir_shift_d;
      ir_q       <= ir_d;
      bypass_q   <= bypass_d;
      dr_q       <= dr_d;
    end
  end

  // ==========================================================================
  // Fabric access launch
  // ==========================================================================

  // Load in Exit1-DR and Exit2-DR, the states that precede Update-DR
  assign cmd_o    = dr_q;
  assign load_o   = (state_q inside {TAP_EXIT1_DR, TAP_EXIT2_DR}) && (ir_q == IR_FABRIC);
  assign launch_o = (state_q == TAP_UPDATE_DR) && (ir_q == IR_FABRIC) && cmd_o.start;

  // ==========================================================================
  // TDO on the falling edge
  // ==========================================================================

  always_comb begin
    tdo_d = 1'b0;
    if (state_q == TAP_SHIFT_IR) begin
      tdo_d = ir_shift_q[0];
    end else if (state_q == TAP_SHIFT_DR) begin
      unique case (ir_q)
        IR_IDCODE, IR_FABRIC: tdo_d = dr_q[0];
        default:              tdo_d = bypass_q;
      endcase
    end
  end

  always_ff @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tdo_q    <= 1'b0;
      tdo_oe_q <= 1'b0;
    end else begin
      tdo_q    <= tdo_d;
      tdo_oe_q <= (state_q == TAP_SHIFT_IR) || (state_q == TAP_SHIFT_DR);
    end
  end

  assign tdo_o    = tdo_q;
  assign tdo_oe_o = tdo_oe_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT_CLK(TapStateKnown_A, !$isunknown(state_q), tck_i, trst_ni)
  `HW_ASSERT_CLK(TapFiveOnesReset_A, tms_i [* 5] |=> state_q == TAP_TEST_LOGIC_RESET, tck_i,
                 trst_ni)
  `HW_ASSERT_CLK(TapResetSelectsIdcode_A, state_q == TAP_TEST_LOGIC_RESET |=> ir_q == IR_IDCODE,
                 tck_i, trst_ni)
  `HW_ASSERT_CLK(TapLaunchOnlyInUpdate_A, launch_o |-> state_q == TAP_UPDATE_DR, tck_i, trst_ni)
  `HW_ASSERT_CLK(TapLaunchAfterLoad_A, launch_o |-> $past(load_o) && $stable(cmd_o), tck_i, trst_ni)
  `HW_ASSERT_CLK(TapStartInDrColumn_A,
                 cmd_o.start |-> state_q inside {[TAP_SHIFT_DR : TAP_UPDATE_DR]}, tck_i, trst_ni)

endmodule
