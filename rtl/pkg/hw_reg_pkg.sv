// ============================================================================
// hw_reg_pkg.sv  Hub and cluster register map
// ============================================================================

package hw_reg_pkg;

  import hw_pkg::*;

  // ==========================================================================
  // Hub register space, byte addresses
  // ==========================================================================

  // hw_access
  localparam logic [RegAddrWidth-1:0] REG_ID = 12'h000;
  localparam logic [RegAddrWidth-1:0] REG_BUILD = 12'h004;
  localparam logic [RegAddrWidth-1:0] REG_LOCK = 12'h008;
  localparam logic [RegAddrWidth-1:0] REG_SCRATCH = 12'h00C;
  localparam logic [RegAddrWidth-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [RegAddrWidth-1:0] REG_IRQ_ENABLE = 12'h014;

  // hw_sched
  localparam logic [RegAddrWidth-1:0] REG_SCHED_STATUS = 12'h100;
  localparam logic [RegAddrWidth-1:0] REG_PROGRESS_TIMEOUT = 12'h104;
  localparam logic [RegAddrWidth-1:0] REG_POWER_BUDGET = 12'h108;
  localparam logic [RegAddrWidth-1:0] REG_HOST_WEIGHT = 12'h10C;
  localparam logic [RegAddrWidth-1:0] REG_INJ_DATA = 12'h200;
  localparam logic [RegAddrWidth-1:0] REG_INJ_COMMIT = 12'h280;
  localparam logic [RegAddrWidth-1:0] REG_INJ_STATUS = 12'h284;
  localparam logic [RegAddrWidth-1:0] REG_CQ_STATUS = 12'h300;
  localparam logic [RegAddrWidth-1:0] REG_CQ_FIELDS = 12'h304;
  localparam logic [RegAddrWidth-1:0] REG_CQ_INFO = 12'h308;
  localparam logic [RegAddrWidth-1:0] REG_CQ_DATA = 12'h30C;
  localparam logic [RegAddrWidth-1:0] REG_CQ_POP = 12'h310;
  localparam logic [RegAddrWidth-1:0] REG_CL_STATUS = 12'h400;
  localparam logic [RegAddrWidth-1:0] REG_CL_WEIGHT = 12'h480;
  localparam logic [RegAddrWidth-1:0] REG_CL_CTRL = 12'h4C0;

  // Windows of the other hub units
  localparam logic [RegAddrWidth-1:0] REG_PDMA_BASE = 12'h600;
  localparam logic [RegAddrWidth-1:0] REG_ALLOC_BASE = 12'h800;

  // Unit windows, decoded from address bits [11:8]. Window 5 is unmapped and
  // is refused by hw_access before this decode is used.
  typedef enum logic [1:0] {
    HUB_UNIT_ACCESS = 2'd0,
    HUB_UNIT_SCHED  = 2'd1,
    HUB_UNIT_PDMA   = 2'd2,
    HUB_UNIT_ALLOC  = 2'd3
  } hub_unit_e;

  function automatic hub_unit_e hub_unit_of(logic [3:0] window);
    unique case (window)
      4'h0:                   return HUB_UNIT_ACCESS;
      4'h1, 4'h2, 4'h3, 4'h4: return HUB_UNIT_SCHED;
      4'h6, 4'h7:             return HUB_UNIT_PDMA;
      default:                return HUB_UNIT_ALLOC;
    endcase
  endfunction

  // ==========================================================================
  // Register fields
  // ==========================================================================

  localparam logic [31:0] IdValue = 32'h4850_0100;
  localparam logic [15:0] LockBreakKey = 16'hB4EA;
  localparam int unsigned InjectWords = 2 * MaxPacketFlits;
  localparam int unsigned CqDepth = 32;

  typedef enum logic [1:0] {
    LOCK_OP_NONE    = 2'd0,
    LOCK_OP_CLAIM   = 2'd1,
    LOCK_OP_RELEASE = 2'd2,
    LOCK_OP_BREAK   = 2'd3
  } lock_op_e;

  typedef struct packed {
    logic [15:0] key;
    logic [13:0] zero;
    lock_op_e    op;
  } lock_wr_t;

  typedef struct packed {
    logic [3:0] zero;
    logic [3:0] cluster;
    logic [7:0] zero_tag;
    logic [7:0] tag;
    logic [2:0] zero_type;
    msg_type_e  mtype;
  } cq_info_t;

  typedef struct packed {
    logic [24:0] zero;
    vnet_e       vnet;
    logic        zero_len;
    logic [3:0]  length;
  } inj_commit_t;

  // Interrupt status bits
  typedef enum int unsigned {
    IRQ_CQ_NONEMPTY = 0,
    IRQ_FENCE       = 1,
    IRQ_LOCK_BROKEN = 2,
    IRQ_INJ_ERROR   = 3,
    IRQ_JOB_DONE    = 4,
    IRQ_JOB_ERROR   = 5,
    IRQ_ALLOC_ERROR = 6,
    IRQ_FUSE_DONE   = 7
  } irq_bit_e;

  localparam int unsigned NumIrqs = 8;

  // ==========================================================================
  // Cluster register space, unit on bits [11:8]
  // ==========================================================================

  localparam logic [7:0] CREG_NI_ID = 8'h00;
  localparam logic [7:0] CREG_NI_STATUS = 8'h04;
  localparam logic [7:0] CREG_NI_UNKNOWN = 8'h08;
  localparam logic [7:0] CREG_NI_SCRATCH = 8'h0C;

  localparam logic [7:0] CREG_SCAN_STATUS = 8'h00;
  localparam logic [7:0] CREG_SCAN_PATTERNS = 8'h04;
  localparam logic [7:0] CREG_SCAN_FAILS = 8'h08;
  localparam logic [7:0] CREG_SCAN_LOG = 8'h40;

  localparam logic [7:0] CREG_MBIST_STATUS = 8'h00;
  localparam logic [7:0] CREG_MBIST_FAILS = 8'h04;
  localparam logic [7:0] CREG_MBIST_PROGRAM = 8'h40;
  localparam logic [7:0] CREG_MBIST_LOG = 8'h80;

endpackage
