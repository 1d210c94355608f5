// ============================================================================
// hw_sched_pkg.sv  Scheduler sizes and internal formats
// ============================================================================

package hw_sched_pkg;

  import hw_pkg::*;
  import hw_reg_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  // Hosts, JTAG 0, APB 1
  localparam int unsigned NumHosts = 2;
  localparam int unsigned HostIndexWidth = 1;

  localparam int unsigned CqCountWidth = $clog2(CqDepth + 1);
  localparam int unsigned CreditWidth = $clog2(CtrlQueuePackets + 1);
  localparam int unsigned WordIndexWidth = $clog2(InjectWords);
  localparam int unsigned InjCountWidth = 8;
  localparam int unsigned ErrorCountWidth = 8;
  localparam int unsigned TimeoutWidth = 16;
  localparam int unsigned RegDataWidth = 32;

  // Completion queue reservations
  localparam int unsigned MbistAnswers = MbistFailReports + 1;
  localparam int unsigned ScanDataAnswers = SlicesPerPacket;
  localparam int unsigned MaxAnswers = MbistAnswers;
  localparam int unsigned NeedWidth = $clog2(MaxAnswers + 1);

  // One entry per SCAN credit
  localparam int unsigned ScanWindow = ScanQueuePackets;
  localparam int unsigned ScanPtrWidth = $clog2(ScanWindow);
  localparam int unsigned ScanCountWidth = $clog2(ScanWindow + 1);

  // Release width
  localparam int unsigned ReleaseWidth = $clog2(ScanWindow * ScanDataAnswers + 1);

  // Job event queue
  localparam int unsigned JqCountWidth = $clog2(ClusterAnswerEntries + 1);

  // Weighted sharing
  localparam int unsigned QuantumWidth = 8;
  localparam int unsigned DeficitWidth = 8;
  localparam int unsigned DeficitCarry = MaxPacketFlits - 1;
  localparam int unsigned DeficitMax = ((1 << WeightWidth) - 1) * QuantumFlits + DeficitCarry;
  localparam int unsigned HostWeightReset = 1;
  localparam int unsigned ClusterWeightReset = 1;

  // A held slot is charged as a full packet, so that a held turn of weight w
  // takes w slots also when the packet waiting is a one-flit SCAN_SETUP.
  localparam int unsigned HeldSlotFlits = MaxPacketFlits;

  // Answer allowance in quarter entries, capped at a full SCAN window of
  // 8-answer packets
  localparam int unsigned AllowanceScale = 4;
  localparam int unsigned AllowanceMax = ScanWindow * ScanDataAnswers * AllowanceScale;
  localparam int unsigned AllowanceWidth = $clog2(AllowanceMax + 1);
  localparam int unsigned NeedValues = 1 << NeedWidth;

  // Lead of a held slot over its slot start. A job packet chosen 4 cycles
  // before a slot starts still takes it, and a host packet 2 cycles before.
  localparam int unsigned HeldLeadJob = 4;
  localparam int unsigned HeldLeadHost = 2;

  // Jobs and fencing
  localparam int unsigned BudgetReset = (1 << JobCostWidth) - 1;
  localparam int unsigned JobTimeoutWidth = 32;
  localparam int unsigned JobCountWidth = $clog2(MaxClusters + 1);

  // SCAN slot queue
  localparam int unsigned ScanQueueDepth = 2;
  localparam int unsigned SkidDepth = 2;

  // Slot grid. The reset length is the shortest at which no launch slipped in
  // the sharing measurements.
  localparam int unsigned SlotWidth = 4;
  localparam int unsigned SlotMin = MaxPacketFlits;
  localparam int unsigned SlotReset = 13;
  localparam int unsigned SlipWidth = 16;

  // Packet or idle run length
  localparam int unsigned RunWidth = (LengthWidth > WeightWidth) ? LengthWidth : WeightWidth;

  // ==========================================================================
  // Pending host packet
  // ==========================================================================

  typedef struct packed {
    logic                    valid;
    logic [ClusterWidth-1:0] cluster;
    vnet_e                   vnet;
    unit_e                   unit;
    logic [LengthWidth-1:0]  length;
    logic [NeedWidth-1:0]    need;
  } pkt_desc_t;

  typedef struct packed {
    logic [15:0]              zero_high;
    logic [InjCountWidth-1:0] injected;
    logic [5:0]               zero_low;
    logic                     error;
    logic                     pending;
  } inj_status_t;

  // ==========================================================================
  // Stream choices
  // ==========================================================================

  // Idle holds SCAN lane
  typedef enum logic [1:0] {
    SOURCE_HOST = 2'd0,
    SOURCE_DMA  = 2'd1,
    SOURCE_IDLE = 2'd2
  } source_e;

  typedef struct packed {
    source_e                   source;
    logic [HostIndexWidth-1:0] host;
    vnet_e                     vnet;
    logic [RunWidth-1:0]       length;
  } choice_t;

  // ==========================================================================
  // Status registers
  // ==========================================================================

  typedef struct packed {
    logic [7:0]                 zero_high;
    logic [ErrorCountWidth-1:0] dropped;
    logic [ErrorCountWidth-1:0] unmatched;
    logic [1:0]                 zero_low;
    logic [CqCountWidth-1:0]    reserved;
  } sched_status_t;

  typedef struct packed {
    logic [11:0]          zero;
    logic [SlotWidth-1:0] length;
    logic [SlipWidth-1:0] slips;
  } slot_status_t;

  typedef struct packed {
    logic [18:0]            zero;
    logic                   chain_loaded;
    logic [NumUnits-1:0]    outstanding;
    logic [CreditWidth-1:0] scan_credits;
    logic [CreditWidth-1:0] ctrl_credits;
    logic                   fenced;
    logic                   pwr_ok;
  } cl_status_t;

  // An end event keeps its status and cause in the field bits so that the queue
  // is no wider than an answer.
  typedef struct packed {
    job_event_kind_e         kind;
    logic [ClusterWidth-1:0] cluster;
    msg_type_e               mtype;
    logic [TagWidth-1:0]     tag;
    logic [FieldsWidth-1:0]  fields;
  } jq_entry_t;

  typedef struct packed {
    logic [15:0] zero_high;
    job_cause_e  cause;
    logic [4:0]  zero_low;
    status_e     status;
  } jq_end_fields_t;

  typedef struct packed {
    logic [2:0]                 zero_high;
    logic [JobCountWidth-1:0]   ready;
    logic [2:0]                 zero_mid;
    logic [JobCountWidth-1:0]   admitted;
    logic [2:0]                 zero_low;
    logic [JobCostSumWidth-1:0] sum;
  } job_status_t;

  // Fence causes, CL_CTRL[7:4]
  typedef struct packed {
    logic host;
    logic job_timer;
    logic progress;
    logic power;
  } fence_causes_t;

  typedef struct packed {
    logic [17:0]         zero_high;
    job_state_e          job;
    logic [NumUnits-1:0] expired;
    fence_causes_t       causes;
    logic                zero_low;
    logic                release_pending;
    fence_state_e        state;
  } cl_ctrl_t;

  typedef struct packed {
    logic [29:0] zero;
    logic        fence;
    logic        release_fence;
  } cl_ctrl_wr_t;

  // ==========================================================================
  // Inbound messages
  // ==========================================================================

  typedef struct packed {
    logic [FieldsWidth-1:0]  fields;
    msg_type_e               mtype;
    logic [TagWidth-1:0]     tag;
    logic [ClusterWidth-1:0] cluster;
    logic [RegDataWidth-1:0] data;
  } cq_entry_t;

  // Message effect
  typedef enum logic [2:0] {
    KIND_CREDIT    = 3'd0,
    KIND_HEARTBEAT = 3'd1,
    KIND_UNIT      = 3'd2,
    KIND_SCAN      = 3'd3,
    KIND_OTHER     = 3'd4,
    KIND_REPORT    = 3'd5
  } msg_kind_e;

  typedef struct packed {
    logic      valid;
    // Source is a known cluster
    logic      from_cluster;
    msg_kind_e kind;
    unit_e     unit;
    logic      final_answer;
    cq_entry_t entry;
  } rx_msg_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic [HostIndexWidth-1:0] host_index(host_e host);
    return (host == HOST_APB) ? HostIndexWidth'(1) : HostIndexWidth'(0);
  endfunction

  function automatic host_e host_of_index(logic [HostIndexWidth-1:0] index);
    return (index == HostIndexWidth'(1)) ? HOST_APB : HOST_JTAG;
  endfunction

  // 9 flits per weight unit
  function automatic logic [QuantumWidth-1:0] quantum_of(logic [WeightWidth-1:0] weight);
    return (QuantumWidth'(weight) << 3) + QuantumWidth'(weight);
  endfunction

  // Job event entries reserved by a job packet: one for a SCAN_SETUP, and for a
  // SCAN_DATA packet the count that the DMA gives.
  function automatic logic [NeedWidth-1:0] job_need(logic [LengthWidth-1:0] length,
                                                    logic [NeedWidth-1:0] answers);
    return (length == LengthWidth'(1)) ? NeedWidth'(1) : answers;
  endfunction

endpackage
