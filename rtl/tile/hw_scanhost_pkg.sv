// ============================================================================
// hw_scanhost_pkg.sv  Scan host internal types
// ============================================================================

package hw_scanhost_pkg;

  import hw_pkg::*;

  // Queue depth and log size
  localparam int unsigned EventDepth = 8;
  localparam int unsigned LogEntries = 8;
  localparam int unsigned LogSlotWidth = $clog2(LogEntries);
  localparam int unsigned HalfChains = NumChains / 2;
  localparam int unsigned HalfCountWidth = $clog2(HalfChains + 1);
  localparam int unsigned ChainIndexWidth = $clog2(NumChains);
  localparam int unsigned HeartbeatWidth = $clog2(HeartbeatPeriod);

  // Issue register slot
  typedef enum logic [1:0] {
    ISSUE_NONE    = 2'd0,
    ISSUE_SHIFT   = 2'd1,
    ISSUE_CAPTURE = 2'd2,
    ISSUE_MARKER  = 2'd3
  } scan_issue_e;

  // Op to compare pipeline
  typedef struct packed {
    logic                        compare;
    logic                        window_end;
    logic [ChainLengthWidth-1:0] cell_index;
    logic                        packet_end;
    logic                        error;
    logic [TagWidth-1:0]         tag;
  } scan_op_t;

  typedef struct packed {
    scan_issue_e          kind;
    logic [NumChains-1:0] stimulus;
    logic [NumChains-1:0] expected;
    logic [NumChains-1:0] mask;
    scan_op_t             op;
  } scan_issue_t;

  typedef enum logic [1:0] {
    EVENT_NONE   = 2'd0,
    EVENT_RESULT = 2'd1,
    EVENT_COMPL  = 2'd2
  } scan_event_e;

  // Message, then packet release
  typedef struct packed {
    scan_event_e         kind;
    status_e             status;
    logic [TagWidth-1:0] tag;
    scan_result_fields_t result;
    logic                packet_end;
  } scan_event_t;

  // Failing pattern log entry
  typedef struct packed {
    logic [PatternWidth-1:0]     pattern;
    logic [ChainIndexWidth-1:0]  chain;
    logic [ChainLengthWidth-1:0] cell_index;
    logic [FailCountWidth-1:0]   fail_bits;
  } scan_log_t;

endpackage
