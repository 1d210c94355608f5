// ============================================================================
// hw_access_pkg.sv  TAP codes and host request formats
// ============================================================================

package hw_access_pkg;

  import hw_pkg::*;

  // ==========================================================================
  // TAP
  // ==========================================================================

  typedef enum logic [3:0] {
    TAP_TEST_LOGIC_RESET = 4'h0,
    TAP_RUN_TEST_IDLE    = 4'h1,
    TAP_SELECT_DR_SCAN   = 4'h2,
    TAP_CAPTURE_DR       = 4'h3,
    TAP_SHIFT_DR         = 4'h4,
    TAP_EXIT1_DR         = 4'h5,
    TAP_PAUSE_DR         = 4'h6,
    TAP_EXIT2_DR         = 4'h7,
    TAP_UPDATE_DR        = 4'h8,
    TAP_SELECT_IR_SCAN   = 4'h9,
    TAP_CAPTURE_IR       = 4'hA,
    TAP_SHIFT_IR         = 4'hB,
    TAP_EXIT1_IR         = 4'hC,
    TAP_PAUSE_IR         = 4'hD,
    TAP_EXIT2_IR         = 4'hE,
    TAP_UPDATE_IR        = 4'hF
  } tap_state_e;

  localparam int unsigned IrWidth = 4;

  typedef enum logic [IrWidth-1:0] {
    IR_IDCODE = 4'b0001,
    IR_FABRIC = 4'b1000,
    IR_BYPASS = 4'b1111
  } tap_instr_e;

  // Capture-IR value, low bits 01
  localparam logic [IrWidth-1:0] IrCaptureValue = 4'b0001;

  localparam int unsigned IdcodeWidth = 32;
  localparam logic [IdcodeWidth-1:0] IdcodeValue = 32'h1485_0001;

  // ==========================================================================
  // FABRIC data register
  // ==========================================================================

  localparam int unsigned WordAddrWidth = RegAddrWidth - 2;
  localparam int unsigned RegDataWidth = 32;

  typedef enum logic [2:0] {
    FABRIC_OK      = 3'd0,
    FABRIC_BUSY    = 3'd1,
    FABRIC_DENIED  = 3'd2,
    FABRIC_ERROR   = 3'd3,
    FABRIC_ABORTED = 3'd4
  } fabric_status_e;

  // Shifted in at Update-DR
  typedef struct packed {
    logic                     start;
    logic                     write;
    logic [WordAddrWidth-1:0] word_addr;
    logic [RegDataWidth-1:0]  wdata;
  } fabric_cmd_t;

  // Loaded at Capture-DR
  typedef struct packed {
    logic [8:0]              zero;
    fabric_status_e          status;
    logic [RegDataWidth-1:0] rdata;
  } fabric_capture_t;

  localparam int unsigned FabricDrWidth = $bits(fabric_cmd_t);

  // ==========================================================================
  // Host requests into the register file
  // ==========================================================================

  localparam int unsigned NumHubUnits = 4;

  typedef struct packed {
    logic                    write;
    logic [RegAddrWidth-1:0] addr;
    logic [RegDataWidth-1:0] wdata;
  } host_req_t;

  // OK, DENIED or ERROR
  typedef struct packed {
    fabric_status_e          status;
    logic [RegDataWidth-1:0] rdata;
  } host_rsp_t;

endpackage
