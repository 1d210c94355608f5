// ============================================================================
// hw_reg_pkg.sv  Hub and cluster register map
// ============================================================================

package hw_reg_pkg;

  import hw_pkg::*;

  // ==========================================================================
  // Hub register space, byte addresses
  // ==========================================================================

  // hw_access registers
  localparam logic [RegAddrWidth-1:0] REG_ID = 12'h000;
  localparam logic [RegAddrWidth-1:0] REG_BUILD = 12'h004;
  localparam logic [RegAddrWidth-1:0] REG_LOCK = 12'h008;
  localparam logic [RegAddrWidth-1:0] REG_SCRATCH = 12'h00C;
  localparam logic [RegAddrWidth-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [RegAddrWidth-1:0] REG_IRQ_ENABLE = 12'h014;

  // hw_sched registers
  localparam logic [RegAddrWidth-1:0] REG_SCHED_STATUS = 12'h100;
  localparam logic [RegAddrWidth-1:0] REG_PROGRESS_TIMEOUT = 12'h104;
  localparam logic [RegAddrWidth-1:0] REG_POWER_BUDGET = 12'h108;
  localparam logic [RegAddrWidth-1:0] REG_HOST_WEIGHT = 12'h10C;
  localparam logic [RegAddrWidth-1:0] REG_JOB_TIMEOUT = 12'h110;
  localparam logic [RegAddrWidth-1:0] REG_JOB_STATUS = 12'h114;
  localparam logic [RegAddrWidth-1:0] REG_FENCE_STATUS = 12'h118;
  localparam logic [RegAddrWidth-1:0] REG_SLOT_CTRL = 12'h11C;
  localparam logic [RegAddrWidth-1:0] REG_SLOT_STATUS = 12'h120;
  localparam logic [RegAddrWidth-1:0] REG_SLOT_IDLE = 12'h124;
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

  // Other hub unit windows
  localparam logic [RegAddrWidth-1:0] REG_PDMA_BASE = 12'h600;
  localparam logic [RegAddrWidth-1:0] REG_ALLOC_BASE = 12'h800;

  // hw_pdma window
  localparam logic [RegAddrWidth-1:0] REG_PDMA_STATUS = 12'h600;
  localparam logic [RegAddrWidth-1:0] REG_PDMA_CTRL = 12'h604;
  localparam logic [RegAddrWidth-1:0] REG_PDMA_COUNTS = 12'h608;
  localparam logic [RegAddrWidth-1:0] REG_PDMA_JOBS = 12'h60C;
  localparam logic [RegAddrWidth-1:0] REG_LOG_BASE = 12'h610;
  localparam logic [RegAddrWidth-1:0] REG_LOG_SIZE = 12'h614;
  localparam logic [RegAddrWidth-1:0] REG_LOG_HEAD = 12'h618;
  localparam logic [RegAddrWidth-1:0] REG_LOG_TAIL = 12'h61C;
  localparam logic [RegAddrWidth-1:0] REG_LOG_DROPPED = 12'h620;
  localparam logic [RegAddrWidth-1:0] REG_RING_BASE = 12'h700;
  localparam logic [RegAddrWidth-1:0] REG_RING_SIZE = 12'h704;
  localparam logic [RegAddrWidth-1:0] REG_RING_TAIL = 12'h708;
  localparam logic [RegAddrWidth-1:0] REG_RING_CTRL = 12'h70C;
  localparam int unsigned RingRegStride = 16;

  // Unit windows are decoded from address bits [11:8]. Window 5 is unmapped and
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

  // hw_alloc window
  localparam logic [RegAddrWidth-1:0] REG_ALLOC_STATUS = 12'h800;
  localparam logic [RegAddrWidth-1:0] REG_ALLOC_CTRL = 12'h804;
  localparam logic [RegAddrWidth-1:0] REG_ALLOC_COUNTS = 12'h808;
  localparam logic [RegAddrWidth-1:0] REG_ALLOC_FUSE = 12'h80C;
  localparam logic [RegAddrWidth-1:0] REG_ALLOC_FUSE_CTRL = 12'h810;
  localparam logic [RegAddrWidth-1:0] REG_ALLOC_FUSE_COMMIT = 12'h814;
  localparam logic [RegAddrWidth-1:0] REG_ALLOC_FUSE_TIMING = 12'h818;
  localparam logic [RegAddrWidth-1:0] REG_ALLOC_FUSE_RESULT = 12'h81C;
  localparam logic [RegAddrWidth-1:0] REG_ALLOC_SETTING = 12'h840;
  localparam logic [RegAddrWidth-1:0] REG_ALLOC_ACTIVE = 12'h880;
  localparam logic [RegAddrWidth-1:0] REG_ALLOC_SHADOW = 12'h900;
  localparam logic [RegAddrWidth-1:0] REG_ALLOC_STATE = 12'hB00;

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

  localparam logic [7:0] CREG_LRC_STATUS = 8'h00;
  localparam logic [7:0] CREG_LRC_RETRY_TIMEOUT = 8'h04;
  localparam logic [7:0] CREG_LRC_RETRY_LIMIT = 8'h08;
  localparam logic [7:0] CREG_LRC_COUNTS = 8'h0C;
  localparam logic [7:0] CREG_LRC_UNREPAIRED = 8'h10;
  localparam logic [7:0] CREG_LRC_LAST = 8'h18;
  localparam logic [7:0] CREG_LRC_CHAIN = 8'h1C;
  localparam logic [7:0] CREG_LRC_CONFIG = 8'h20;
  localparam logic [7:0] CREG_LRC_ENTRY = 8'h80;

  // ==========================================================================
  // Allocator and LRC register fields
  // ==========================================================================

  typedef struct packed {
    logic [22:0] zero;
    logic        fuse_commit_refused;
    logic        fuse_commit_active;
    logic        commit_pending;
    logic        fuse_busy;
    logic        fuse_no_spare;
    logic        protocol_error;
    logic        reserve_broken;
    logic        settings_reject;
    logic        boot_done;
  } alloc_status_t;

  typedef struct packed {
    logic [29:0] zero;
    logic        clear;
    logic        commit;
  } alloc_ctrl_t;

  // Fuse programming registers
  localparam int unsigned FuseRetryWidth = 3;
  localparam int unsigned FuseStrobeWidth = 6;
  localparam int unsigned FusePulseWidth = 6;
  localparam int unsigned FuseRecoveryWidth = 4;
  localparam int unsigned FuseRecoveryFloor = 2;

  typedef struct packed {
    logic [24:0]                zero_hi;
    logic [FuseRetryWidth-1:0] retry_limit;
    logic [2:0]                 zero_lo;
    logic                       program_on_grant;
  } alloc_fuse_ctrl_t;

  typedef struct packed {
    logic [30:0] zero;
    logic        start;
  } alloc_fuse_commit_t;

  typedef struct packed {
    logic [11:0]                zero_hi;
    logic [FuseRecoveryWidth-1:0]   recovery;
    logic [1:0]                 zero_mid;
    logic [FusePulseWidth-1:0]      program_pulse;
    logic [1:0]                 zero_lo;
    logic [FuseStrobeWidth-1:0] read_strobe;
  } alloc_fuse_timing_t;

  typedef struct packed {
    logic [7:0] zero;
    logic [7:0] relocated;
    logic [7:0] retried;
    logic [7:0] programmed;
  } alloc_fuse_result_t;

  typedef struct packed {
    logic [18:0]            zero_hi;
    logic [OwnedWidth-1:0]  cap;
    logic [2:0]             zero_lo;
    logic [OwnedWidth-1:0]  quota;
  } alloc_setting_t;

  typedef struct packed {
    logic [10:0]            zero_hi;
    logic [OwnedWidth-1:0]  owned;
    logic [2:0]             zero_mid;
    logic [OwnedWidth-1:0]  cap;
    logic [2:0]             zero_lo;
    logic [OwnedWidth-1:0]  quota;
  } alloc_active_t;

  typedef enum logic [1:0] {
    RECORD_FREE    = 2'd0,
    RECORD_OWNED   = 2'd1,
    RECORD_LOST    = 2'd2,
    RECORD_PENDING = 2'd3
  } record_state_e;

  typedef struct packed {
    logic [5:0]  zero;
    logic        report_waiting;
    logic        load_held;
    logic        repair_ready;
    logic        no_entry;
    logic [5:0]  entries;
    logic [7:0]  seq;
    logic        reload_pending;
    logic        boot_mismatch;
    logic        protocol_error;
    logic        retry_limit_hit;
    logic        busy;
    logic        outstanding;
    logic        chain_loaded;
    logic        boot_done;
  } lrc_status_t;

  // Every state above ENTRY_RESERVED is applied to the repair chain.
  typedef enum logic [2:0] {
    ENTRY_FREE           = 3'd0,
    ENTRY_RESERVED       = 3'd1,
    ENTRY_GRANTED        = 3'd2,
    ENTRY_FUSE           = 3'd3,
    ENTRY_SOFT_QUEUED    = 3'd4,
    ENTRY_SOFT_REQUESTED = 3'd5,
    ENTRY_SOFT_REFUSED   = 3'd6
  } lrc_entry_state_e;

  typedef struct packed {
    logic [30:0] zero;
    logic        soft_enable;
  } lrc_config_t;

endpackage
