// ============================================================================
// hw_pkg.sv  Shared sizes, flit and message formats
// ============================================================================

package hw_pkg;

  // ==========================================================================
  // Build sizes
  // ==========================================================================

  // Widths fit the large build, so both builds share every struct.
  localparam int unsigned MaxMeshDim = 4;
  localparam int unsigned MaxClusters = 16;
  localparam int unsigned MaxSrams = 64;
  localparam int unsigned MaxRecords = 128;

  localparam int unsigned CoordWidth = 2;
  localparam int unsigned ClusterWidth = 4;
  localparam int unsigned SramWidth = 6;
  localparam int unsigned RecordWidth = 7;

  localparam int unsigned LargeMeshDim = 4;
  localparam int unsigned LargeSrams = 64;
  localparam int unsigned LargeRecords = 128;
  localparam int unsigned SmallMeshDim = 2;
  localparam int unsigned SmallSrams = 16;
  localparam int unsigned SmallRecords = 32;

  // ==========================================================================
  // Network
  // ==========================================================================

  localparam int unsigned FlitWidth = 72;
  localparam int unsigned PayloadWidth = 64;
  localparam int unsigned NumVnets = 4;
  localparam int unsigned VcsPerVnet = 2;
  localparam int unsigned NumVcs = NumVnets * VcsPerVnet;
  localparam int unsigned VcIndexWidth = $clog2(NumVcs);
  localparam int unsigned VcDepth = 4;
  localparam int unsigned NumPorts = 5;
  localparam int unsigned MaxPacketFlits = 9;
  localparam int unsigned LengthWidth = 4;
  localparam int unsigned TagWidth = 8;
  localparam int unsigned FieldsWidth = 32;

  typedef enum logic [1:0] {
    VNET_CTRL = 2'd0,
    VNET_SCAN = 2'd1,
    VNET_REQ  = 2'd2,
    VNET_RSP  = 2'd3
  } vnet_e;

  typedef enum logic [1:0] {
    FLIT_BODY     = 2'b00,
    FLIT_HEAD     = 2'b01,
    FLIT_TAIL     = 2'b10,
    FLIT_HEADTAIL = 2'b11
  } flit_type_e;

  typedef enum logic [2:0] {
    PORT_LOCAL = 3'd0,
    PORT_NORTH = 3'd1,
    PORT_EAST  = 3'd2,
    PORT_SOUTH = 3'd3,
    PORT_WEST  = 3'd4
  } port_e;

  typedef enum logic [1:0] {
    EP_CLUSTER = 2'd0,
    EP_CTRL    = 2'd1,
    EP_ALLOC   = 2'd2,
    EP_NONE    = 2'd3
  } ep_port_e;

  typedef struct packed {
    logic [CoordWidth-1:0] x;
    logic [CoordWidth-1:0] y;
    ep_port_e              port;
  } endpoint_t;

  typedef struct packed {
    flit_type_e ftype;
    vnet_e      vnet;
    logic       vc;
    logic       err;
    logic [1:0] spare;
  } flit_ctrl_t;

  typedef struct packed {
    flit_ctrl_t              ctrl;
    logic [PayloadWidth-1:0] payload;
  } flit_t;

  // Link wires per direction
  typedef struct packed {
    logic  valid;
    flit_t flit;
  } link_flit_t;

  typedef struct packed {
    logic                    valid;
    logic [VcIndexWidth-1:0] vc;
  } link_credit_t;

  // XY route, then endpoint
  function automatic port_e xy_route(endpoint_t dst, logic [CoordWidth-1:0] x,
                                     logic [CoordWidth-1:0] y);
    if (dst.x > x) return PORT_EAST;
    if (dst.x < x) return PORT_WEST;
    if (dst.y > y) return PORT_NORTH;
    if (dst.y < y) return PORT_SOUTH;
    unique case (dst.port)
      EP_CTRL:  return PORT_WEST;
      EP_ALLOC: return PORT_SOUTH;
      default:  return PORT_LOCAL;
    endcase
  endfunction

  // Lookahead, one cycle early
  typedef struct packed {
    logic       valid;
    flit_type_e ftype;
    vnet_e      vnet;
    logic       vc;
    port_e      port;
  } link_la_t;

  // ==========================================================================
  // Messages
  // ==========================================================================

  typedef enum logic [4:0] {
    MSG_NONE         = 5'h00,
    // CTRL, controller to cluster
    MSG_REG_WR       = 5'h01,
    MSG_REG_RD       = 5'h02,
    MSG_MBIST_RUN    = 5'h03,
    MSG_LRC_CMD      = 5'h04,
    // SCAN, controller to cluster
    MSG_SCAN_SETUP   = 5'h08,
    MSG_SCAN_DATA    = 5'h09,
    // REQ and RSP mailbox
    MSG_SPARE_REQ    = 5'h10,
    MSG_SPARE_GRANT  = 5'h11,
    MSG_SPARE_REFUSE = 5'h12,
    MSG_BOOT_RECORD  = 5'h13,
    MSG_BOOT_END     = 5'h14,
    // CTRL, cluster to controller
    MSG_COMPL        = 5'h18,
    MSG_RD_DATA      = 5'h19,
    MSG_CREDIT       = 5'h1A,
    MSG_HEARTBEAT    = 5'h1B,
    MSG_MBIST_FAIL   = 5'h1C,
    MSG_SCAN_RESULT  = 5'h1D,
    MSG_LRC_REPORT   = 5'h1E
  } msg_type_e;

  typedef struct packed {
    endpoint_t              dst;
    endpoint_t              src;
    msg_type_e              mtype;
    logic [LengthWidth-1:0] len;
    logic [TagWidth-1:0]    tag;
    port_e                  la_port;
    logic [FieldsWidth-1:0] fields;
  } head_t;

  // Command-taking cluster units
  typedef enum logic [1:0] {
    UNIT_REGS  = 2'd0,
    UNIT_SCAN  = 2'd1,
    UNIT_MBIST = 2'd2,
    UNIT_LRC   = 2'd3
  } unit_e;

  localparam int unsigned NumUnits = 4;

  typedef enum logic [2:0] {
    STATUS_OK      = 3'd0,
    STATUS_FAIL    = 3'd1,
    STATUS_ERROR   = 3'd2,
    STATUS_FENCED  = 3'd3,
    STATUS_ABORTED = 3'd4,
    STATUS_BUSY    = 3'd5
  } status_e;

  // NI to unit command
  typedef struct packed {
    msg_type_e              mtype;
    logic [TagWidth-1:0]    tag;
    logic [FieldsWidth-1:0] fields;
  } cmd_t;

  // Unit message to controller
  typedef struct packed {
    msg_type_e               mtype;
    logic [TagWidth-1:0]     tag;
    logic [FieldsWidth-1:0]  fields;
    logic                    has_data;
    logic [PayloadWidth-1:0] data;
  } msg_t;

  // NI client stream flit
  typedef struct packed {
    logic                    head;
    logic                    tail;
    logic [PayloadWidth-1:0] payload;
  } pkt_flit_t;

  // ==========================================================================
  // Message fields
  // ==========================================================================

  localparam int unsigned RegAddrWidth = 12;

  // Register read and write
  typedef struct packed {
    logic [FieldsWidth-RegAddrWidth-1:0] zero;
    logic [RegAddrWidth-1:0]             addr;
  } reg_cmd_fields_t;

  // MBIST run fields
  typedef enum logic [1:0] {
    MARCH_C_MINUS    = 2'd0,
    MARCH_CHECKER    = 2'd1,
    MARCH_PROGRAMMED = 2'd2
  } march_algo_e;

  localparam int unsigned RowWidth = 10;
  localparam int unsigned ColWidth = 3;
  localparam int unsigned SramDataWidth = 32;
  localparam int unsigned BitWidth = 5;
  localparam int unsigned PhysColWidth = BitWidth + ColWidth;

  typedef struct packed {
    logic [FieldsWidth-16-1:0] zero;
    logic [1:0]                latency_m1;
    march_algo_e               algo;
    logic [1:0]                col_bits;
    logic [3:0]                row_bits;
    logic [SramWidth-1:0]      sram;
  } mbist_run_fields_t;

  // MBIST fail head fields
  typedef struct packed {
    logic [FieldsWidth-SramWidth-RowWidth-ColWidth-1:0] zero;
    logic [SramWidth-1:0]                               sram;
    logic [RowWidth-1:0]                                row;
    logic [ColWidth-1:0]                                col;
  } mbist_fail_fields_t;

  // Captured failing word
  typedef struct packed {
    logic [SramWidth-1:0]     sram;
    logic [RowWidth-1:0]      row;
    logic [ColWidth-1:0]      col;
    logic [SramDataWidth-1:0] bits;
  } fail_word_t;

  // Scan setup fields
  localparam int unsigned NumChains = 16;
  localparam int unsigned MaxChainLength = 2048;
  localparam int unsigned ChainLengthWidth = 11;
  localparam int unsigned PatternWidth = 16;

  typedef struct packed {
    logic [FieldsWidth-ChainLengthWidth-PatternWidth-1:0] zero;
    logic [PatternWidth-1:0]                              patterns;
    logic [ChainLengthWidth-1:0]                          length_m1;
  } scan_setup_fields_t;

  // One scan shift cycle
  typedef struct packed {
    logic [NumChains-1:0] spare;
    logic [NumChains-1:0] mask;
    logic [NumChains-1:0] expected;
    logic [NumChains-1:0] stimulus;
  } scan_slice_t;

  localparam int unsigned SlicesPerPacket = MaxPacketFlits - 1;

  // Scan result fields
  localparam int unsigned FailCountWidth = 12;

  typedef struct packed {
    logic                      fail;
    logic                      credit;
    logic [1:0]                zero;
    logic [FailCountWidth-1:0] fail_bits;
    logic [PatternWidth-1:0]   pattern;
  } scan_result_fields_t;

  // Completion fields
  typedef struct packed {
    logic [FieldsWidth-2-3-16-1:0] zero;
    unit_e                         unit;
    status_e                       status;
    logic [15:0]                   info;
  } compl_fields_t;

  // Credit return fields
  localparam int unsigned CreditCountWidth = 4;

  typedef struct packed {
    logic [FieldsWidth-2*CreditCountWidth-1:0] zero;
    logic [CreditCountWidth-1:0]               scan;
    logic [CreditCountWidth-1:0]               ctrl;
  } credit_fields_t;

  // LRC command fields
  typedef enum logic [3:0] {
    LRC_OP_NONE    = 4'd0,
    LRC_OP_RESTART = 4'd1,
    LRC_OP_RELOAD  = 4'd2,
    LRC_OP_CLEAR   = 4'd3
  } lrc_op_e;

  typedef struct packed {
    logic [FieldsWidth-4-1:0] zero;
    lrc_op_e                  op;
  } lrc_cmd_fields_t;

  // Unsolicited LRC report
  typedef enum logic [2:0] {
    LRC_EV_RETRY_LIMIT  = 3'd0,
    LRC_EV_REFUSED      = 3'd1,
    LRC_EV_UNREPAIRABLE = 3'd2,
    LRC_EV_NO_ENTRY     = 3'd3,
    LRC_EV_BOOT_COUNT   = 3'd4,
    LRC_EV_SOFT_REFUSED = 3'd5
  } lrc_event_e;

  typedef struct packed {
    logic [6:0]           zero_hi;
    logic [2:0]           reason;
    logic [SramWidth-1:0] sram;
    logic [TagWidth-1:0]  seq;
    logic [4:0]           zero_lo;
    lrc_event_e           event_code;
  } lrc_report_fields_t;

  // Inbound queue credits, packets
  localparam int unsigned CtrlQueuePackets = 4;
  localparam int unsigned ScanQueuePackets = 4;
  localparam int unsigned MaxCtrlFlits = 2;

  // MBIST fail report limit
  localparam int unsigned MbistFailReports = 8;

  // Timer and heartbeat defaults
  localparam int unsigned HeartbeatPeriod = 512;
  localparam int unsigned ProgressTimeout = 1024;

  // ==========================================================================
  // Register buses
  // ==========================================================================

  typedef enum logic [1:0] {
    HOST_NONE = 2'd0,
    HOST_JTAG = 2'd1,
    HOST_APB  = 2'd2
  } host_e;

  typedef struct packed {
    logic                    valid;
    logic                    write;
    host_e                   host;
    logic [RegAddrWidth-1:0] addr;
    logic [31:0]             wdata;
  } reg_req_t;

  typedef struct packed {
    logic        error;
    logic [31:0] rdata;
  } reg_rsp_t;

  // ==========================================================================
  // Cluster pins
  // ==========================================================================

  typedef struct packed {
    logic                 shift;
    logic                 capture;
    logic [NumChains-1:0] data;
  } scan_req_t;

  typedef struct packed {
    logic                 ready;
    logic [NumChains-1:0] data;
  } scan_rsp_t;

  typedef struct packed {
    logic                     test_en;
    logic                     req;
    logic                     write;
    logic [SramWidth-1:0]     sram;
    logic [RowWidth-1:0]      row;
    logic [ColWidth-1:0]      col;
    logic [SramDataWidth-1:0] wdata;
  } sram_req_t;

  typedef struct packed {
    logic shift;
    logic data;
    logic update;
  } repair_req_t;

  // Wrapper repair word
  localparam int unsigned RepairWordWidth = 40;

  typedef struct packed {
    logic                    col1_en;
    logic [PhysColWidth-1:0] col1;
    logic                    col0_en;
    logic [PhysColWidth-1:0] col0;
    logic                    row1_en;
    logic [RowWidth-1:0]     row1;
    logic                    row0_en;
    logic [RowWidth-1:0]     row0;
  } repair_word_t;

  // ==========================================================================
  // Repairs and the mailbox
  // ==========================================================================

  localparam int unsigned SparesPerKind = 2;
  localparam int unsigned RepairWidth = 18;
  localparam int unsigned LrcEntries = 32;
  localparam int unsigned RecordCeiling = 28;
  localparam int unsigned OwnedWidth = 5;
  localparam int unsigned BiraFailEntries = 8;

  typedef enum logic {
    REPAIR_ROW = 1'b0,
    REPAIR_COL = 1'b1
  } repair_kind_e;

  // A row address, or a physical column {bit, col} in [7:0] with [9:8] zero.
  typedef struct packed {
    logic [SramWidth-1:0] sram;
    repair_kind_e         kind;
    logic                 spare;
    logic [RowWidth-1:0]  address;
  } repair_t;

  typedef enum logic [2:0] {
    REFUSE_CEILING   = 3'd0,
    REFUSE_CAP       = 3'd1,
    REFUSE_POOL      = 3'd2,
    REFUSE_NO_RECORD = 3'd3
  } refuse_reason_e;

  // Spare request fields
  typedef struct packed {
    logic [9:0]              zero;
    logic [ClusterWidth-1:0] cluster;
    repair_t                 repair;
  } spare_req_fields_t;

  // Grant and boot record fields
  typedef struct packed {
    logic [2:0]              zero;
    logic [RecordWidth-1:0]  record;
    logic [ClusterWidth-1:0] cluster;
    repair_t                 repair;
  } spare_grant_fields_t;

  // Spare refusal fields
  typedef struct packed {
    logic [6:0]              zero;
    refuse_reason_e          reason;
    logic [ClusterWidth-1:0] cluster;
    repair_t                 repair;
  } spare_refuse_fields_t;

  // Boot end fields
  typedef struct packed {
    logic [2:0]              zero;
    logic [RecordWidth-1:0]  count;
    logic [ClusterWidth-1:0] cluster;
    logic [RepairWidth-1:0]  zero_repair;
  } boot_end_fields_t;

  // SEC-DED fuse record
  localparam int unsigned RecordDataWidth = 26;
  localparam int unsigned RecordCheckWidth = 6;

  // Shared check code
  localparam int unsigned HammingChecks = RecordCheckWidth - 1;
  localparam int unsigned HammingIndexWidth = $clog2(HammingChecks);

  // Data bit j sits at the j-th number from 3 up that is not a power of two, in
  // the 31-bit Hamming word.
  function automatic logic [HammingChecks-1:0] secded_position(int unsigned j);
    int unsigned seen;
    seen = 0;
    for (int unsigned pos = 3; pos < (1 << HammingChecks); pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        if (seen == j) begin
          return HammingChecks'(pos);
        end
        seen++;
      end
    end
    return '0;
  endfunction

  // Check bit coverage
  function automatic logic [RecordDataWidth-1:0] secded_coverage(logic [HammingIndexWidth-1:0] i);
    logic [RecordDataWidth-1:0] mask;
    mask = '0;
    for (int unsigned j = 0; j < RecordDataWidth; j++) begin
      mask[j] = secded_position(j) [i];
    end
    return mask;
  endfunction

  typedef struct packed {
    logic [RecordCheckWidth-1:0] check;
    logic                        zero;
    logic [2:0]                  valid;
    logic [ClusterWidth-1:0]     owner;
    repair_t                     repair;
  } fuse_record_t;

  // Repair result per SRAM
  typedef struct packed {
    logic [SramWidth-1:0]                       sram;
    logic                                       unrepairable;
    logic [SparesPerKind-1:0]                   row_en;
    logic [SparesPerKind-1:0][RowWidth-1:0]     row;
    logic [SparesPerKind-1:0]                   col_en;
    logic [SparesPerKind-1:0][PhysColWidth-1:0] col;
  } bira_result_t;

  // ==========================================================================
  // Fuse macro
  // ==========================================================================

  localparam int unsigned FuseRecordWidth = 32;

  // Macro time limits in fabric cycles. The timing registers reset to the maxima.
  localparam int unsigned FuseReadStrobeMin = 4;
  localparam int unsigned FuseReadStrobeMax = 63;
  localparam int unsigned FusePulseMin = 24;
  localparam int unsigned FusePulseMax = 63;
  localparam int unsigned FuseRecoveryMin = 6;
  localparam int unsigned FuseRecoveryMax = 15;

  // Fields are set in the cycle before the strobe rises and held through the
  // cycle after it falls.
  typedef struct packed {
    logic                   strobe;
    logic                   write;
    logic [RecordWidth-1:0] record;
    logic [4:0]             bit_index;
  } fuse_req_t;

  typedef struct packed {logic [FuseRecordWidth-1:0] rdata;} fuse_rsp_t;

  // ==========================================================================
  // AXI4 master, 128-bit data
  // ==========================================================================

  localparam int unsigned AxiAddrWidth = 32;
  localparam int unsigned AxiDataWidth = 128;
  localparam int unsigned AxiIdWidth = 4;

  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiAddrWidth-1:0] addr;
    logic [7:0]              len;
    logic [2:0]              size;
    logic [1:0]              burst;
    logic                    lock;
    logic [3:0]              cache;
    logic [2:0]              prot;
    logic [3:0]              qos;
  } axi_ax_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0]   data;
    logic [AxiDataWidth/8-1:0] strb;
    logic                      last;
  } axi_w_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [1:0]            resp;
  } axi_b_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiDataWidth-1:0] data;
    logic [1:0]              resp;
    logic                    last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
    axi_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    axi_b_t b;
    logic   b_valid;
    logic   ar_ready;
    axi_r_t r;
    logic   r_valid;
  } axi_rsp_t;

  // ==========================================================================
  // Test jobs and the pattern DMA
  // ==========================================================================

  localparam int unsigned JobCostWidth = 12;
  localparam int unsigned JobCostSumWidth = 13;
  localparam int unsigned RingIndexWidth = 8;
  localparam int unsigned MaxRingSize = 256;
  localparam int unsigned DescBytes = 32;
  localparam int unsigned SlotBytes = 64;
  localparam int unsigned StagingSlots = 32;
  localparam int unsigned MaxReadsOutstanding = 16;
  localparam int unsigned MaxWritesOutstanding = 4;
  localparam int unsigned LogRecordBytes = 16;
  localparam int unsigned LogIndexWidth = 16;
  localparam int unsigned ClusterAnswerEntries = 16;
  localparam int unsigned JobEventDepth = MaxClusters * (ClusterAnswerEntries + 1);
  localparam int unsigned WeightWidth = 4;
  localparam int unsigned QuantumFlits = MaxPacketFlits;
  localparam int unsigned HostClass = MaxClusters;
  localparam int unsigned MinProgressTimeout = 1024;

  typedef enum logic [7:0] {
    JOB_CAUSE_NONE        = 8'd0,
    JOB_CAUSE_MALFORMED   = 8'd1,
    JOB_CAUSE_OVER_BUDGET = 8'd2,
    JOB_CAUSE_AXI_DESC    = 8'd3,
    JOB_CAUSE_AXI_DATA    = 8'd4,
    JOB_CAUSE_AXI_LOG     = 8'd5,
    JOB_CAUSE_AXI_STATUS  = 8'd6,
    JOB_CAUSE_SCAN_ERROR  = 8'd7,
    JOB_CAUSE_RESULTS     = 8'd8
  } job_cause_e;

  // Descriptor word 3
  typedef struct packed {
    logic [13:0]             zero_high;
    logic                    stop;
    logic                    irq;
    logic [3:0]              zero_low;
    logic [JobCostWidth-1:0] cost;
  } pdma_desc_ctrl_t;

  // Descriptor words 0 to 3
  typedef struct packed {
    pdma_desc_ctrl_t    ctrl;
    scan_setup_fields_t setup;
    logic [31:0]        length;
    logic [31:0]        addr;
  } pdma_desc_t;

  // Descriptor word 4, written back
  typedef struct packed {
    logic [15:0] failing;
    job_cause_e  cause;
    logic        done;
    logic [3:0]  zero;
    status_e     status;
  } pdma_desc_status_t;

  // Miscompare log record
  typedef struct packed {
    logic [31:0]               seq_number;
    logic [31:0]               addr;
    logic [19:0]               zero_fail;
    logic [FailCountWidth-1:0] fail_bits;
    logic [PatternWidth-1:0]   pattern;
    logic [RingIndexWidth-1:0] index;
    logic [3:0]                zero_cluster;
    logic [ClusterWidth-1:0]   cluster;
  } pdma_log_t;

  // Next packet from DMA
  typedef struct packed {
    logic                   last;
    logic [3:0]             answers;
    logic [LengthWidth-1:0] len;
  } pdma_pkt_t;

  typedef enum logic {
    JOB_EVENT_ANSWER = 1'b0,
    JOB_EVENT_END    = 1'b1
  } job_event_kind_e;

  // Scheduler to DMA event
  typedef struct packed {
    job_event_kind_e         kind;
    logic [ClusterWidth-1:0] cluster;
    msg_type_e               mtype;
    logic [TagWidth-1:0]     tag;
    logic [FieldsWidth-1:0]  fields;
    status_e                 status;
    job_cause_e              cause;
  } job_event_t;

  typedef enum logic [1:0] {
    FENCE_ACTIVE   = 2'd0,
    FENCE_DRAINING = 2'd1,
    FENCE_FENCED   = 2'd2
  } fence_state_e;

  typedef enum logic [1:0] {
    JOB_NONE     = 2'd0,
    JOB_READY    = 2'd1,
    JOB_ADMITTED = 2'd2,
    JOB_ENDING   = 2'd3
  } job_state_e;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic [ClusterWidth-1:0] cluster_of(
      logic [CoordWidth-1:0] x, logic [CoordWidth-1:0] y, int unsigned mesh_x);
    return ClusterWidth'(y * mesh_x + x);
  endfunction

endpackage
