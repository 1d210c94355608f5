// ============================================================================
// hw_lrc_pkg.sv  Local repair cache internal types
// ============================================================================

package hw_lrc_pkg;

  import hw_pkg::*;
  import hw_reg_pkg::*;

  // ==========================================================================
  // Entry table
  // ==========================================================================

  localparam int unsigned EntryIndexWidth = $clog2(LrcEntries);
  localparam int unsigned EntryCountWidth = EntryIndexWidth + 1;

  // LRC_ENTRY layout
  typedef struct packed {
    lrc_entry_state_e state;
    repair_t          repair;
  } lrc_entry_t;

  // Applied entry states
  function automatic logic entry_applied(lrc_entry_state_e state);
    return (state != ENTRY_FREE) && (state != ENTRY_RESERVED);
  endfunction

  // Spare slots per SRAM
  localparam int unsigned NumSlots = 2 * SparesPerKind;
  localparam int unsigned SlotWidth = $clog2(NumSlots);

  // ==========================================================================
  // Mailbox
  // ==========================================================================

  localparam int unsigned RetryTimeoutWidth = 16;
  localparam int unsigned RetryLimitWidth = 4;
  localparam logic [RetryTimeoutWidth-1:0] RetryTimeoutReset = 16'd1024;
  localparam logic [RetryLimitWidth-1:0] RetryLimitReset = 4'd3;
  localparam int unsigned CountWidth = 8;

  // One report entry stays claimed for the answer of the outstanding request,
  // and a result needs two more for a soft request of the same cycle.
  localparam int unsigned ReportDepth = 3;
  // One bit wider than needed so that the queue's overflow check is not constant.
  localparam int unsigned ReportCountWidth = $clog2(ReportDepth + 1) + 1;

  typedef enum logic [1:0] {
    VERDICT_NONE         = 2'd0,
    VERDICT_NO_FAIL      = 2'd1,
    VERDICT_REPAIR       = 2'd2,
    VERDICT_UNREPAIRABLE = 2'd3
  } lrc_verdict_e;

  // LRC_LAST layout
  typedef struct packed {
    logic [SparesPerKind-1:0] col_chosen;
    logic [SparesPerKind-1:0] row_chosen;
    lrc_verdict_e             verdict;
    logic [SramWidth-1:0]     sram;
  } lrc_last_t;

  // Mailbox status
  typedef struct packed {
    logic                  boot_done;
    logic                  outstanding;
    logic                  requesting;
    logic                  entering;
    logic                  held;
    logic                  stalled;
    logic                  retry_limit_hit;
    logic                  protocol_error;
    logic                  boot_mismatch;
    logic                  no_entry;
    logic [TagWidth-1:0]   seq;
    logic [MaxSrams-1:0]   unrepaired;
    lrc_last_t             last;
    logic [CountWidth-1:0] dropped;
    logic [CountWidth-1:0] resends;
  } lrc_mailbox_status_t;

  // ==========================================================================
  // Repair chain
  // ==========================================================================

  localparam int unsigned ChainBitWidth = $clog2(RepairWordWidth);
  localparam int unsigned ChainCountWidth = 16;

  // Load start to first shift
  localparam int unsigned ChainFillCycles = 3;

  typedef enum logic [1:0] {
    CHAIN_IDLE   = 2'd0,
    CHAIN_FILL   = 2'd1,
    CHAIN_SHIFT  = 2'd2,
    CHAIN_UPDATE = 2'd3
  } lrc_chain_state_e;

  // ==========================================================================
  // Commands
  // ==========================================================================

  typedef enum logic [1:0] {
    LRC_CMD_IDLE   = 2'd0,
    LRC_CMD_RELOAD = 2'd1,
    LRC_CMD_ANSWER = 2'd2
  } lrc_cmd_state_e;

endpackage
