// ============================================================================
// hw_ref_pdma.svh  Pattern DMA reference: descriptors, packets, log, ends
// ============================================================================

localparam int unsigned PdmaDescWords = DescBytes / 4;
localparam int unsigned PdmaStatusOffset = 16;
localparam int unsigned PdmaSlotSlices = SlotBytes / 8;
localparam int unsigned PdmaMinRingSize = 2;
localparam int unsigned PdmaFailingMax = 65535;
localparam int unsigned PdmaCountMax = 255;
localparam int unsigned PdmaDroppedMax = 65535;
localparam int unsigned PdmaLogBuffer = 8;
localparam logic [AxiDataWidth/8-1:0] PdmaStatusStrobe = 16'h00FF;
localparam logic [AxiDataWidth/8-1:0] PdmaLogStrobe = 16'hFFFF;
localparam logic [7:0] PdmaDescBeats = 8'd0;
localparam logic [7:0] PdmaDataBeats = 8'd3;

// Ways of writing a descriptor: well formed, then each malformed kind of
// Interface Specification section 14.2
typedef enum int unsigned {
  PDMA_DESC_GOOD,
  PDMA_DESC_ADDR_ALIGN,
  PDMA_DESC_LENGTH,
  PDMA_DESC_PAST_TOP,
  PDMA_DESC_NO_PATTERNS,
  PDMA_DESC_SETUP_ZERO,
  PDMA_DESC_CTRL_ZERO_LOW,
  PDMA_DESC_CTRL_ZERO_HIGH,
  PDMA_DESC_NO_COST
} pdma_desc_kind_e;

localparam int unsigned PdmaDescKinds = 9;

// RING_CTRL read value
typedef struct packed {
  logic [6:0]                zero_high;
  logic                      status_failed;
  logic [7:0]                cause;
  logic [1:0]                zero_low;
  status_e                   status;
  logic                      in_progress;
  logic                      stopped;
  logic                      enabled;
  logic [RingIndexWidth-1:0] head;
} pdma_ring_ctrl_t;

// ============================================================================
// Descriptors
// ============================================================================

function automatic pdma_desc_t pdma_desc_encode(logic [31:0] addr, int unsigned chain_length,
                                                int unsigned patterns, int unsigned cost, bit irq,
                                                bit stop);
  pdma_desc_t desc;
  desc                 = '0;
  desc.addr            = addr;
  desc.length          = 32'(8 * (patterns + 1) * chain_length);
  desc.setup.length_m1 = ChainLengthWidth'(chain_length - 1);
  desc.setup.patterns  = PatternWidth'(patterns);
  desc.ctrl.cost       = JobCostWidth'(cost);
  desc.ctrl.irq        = irq;
  desc.ctrl.stop       = stop;
  return desc;
endfunction

function automatic logic [31:0] pdma_desc_word(pdma_desc_t desc, int unsigned word);
  case (word)
    0:       return desc.addr;
    1:       return desc.length;
    2:       return desc.setup;
    3:       return desc.ctrl;
    default: return '0;
  endcase
endfunction

// Malformed by the rules of section 14.2
function automatic bit pdma_desc_malformed(pdma_desc_t desc);
  longint unsigned chain_length;
  longint unsigned patterns;
  chain_length = longint'(desc.setup.length_m1) + 1;
  patterns     = longint'(desc.setup.patterns);
  if (desc.addr[5:0] != '0) return 1'b1;
  if (longint'(desc.length) != 8 * (patterns + 1) * chain_length) return 1'b1;
  if (longint'(desc.addr) + longint'(desc.length) > 64'h1_0000_0000) return 1'b1;
  if (patterns == 0) return 1'b1;
  if (desc.setup.zero != '0) return 1'b1;
  if (desc.ctrl.zero_low != '0 || desc.ctrl.zero_high != '0) return 1'b1;
  if (desc.ctrl.cost == '0) return 1'b1;
  return 1'b0;
endfunction

// A well-formed descriptor turned into one of the malformed kinds
function automatic pdma_desc_t pdma_desc_spoil(pdma_desc_t desc, pdma_desc_kind_e kind);
  case (kind)
    PDMA_DESC_ADDR_ALIGN: desc.addr = desc.addr + 32'(8 * $urandom_range(7, 1));
    PDMA_DESC_LENGTH: desc.length = desc.length + 32'(8 * $urandom_range(8, 1));
    // Needs more than one block of data, so that an aligned address can overrun
    PDMA_DESC_PAST_TOP:
    desc.addr = 32'(64'h1_0000_0000 + SlotBytes -
                    SlotBytes * ((longint'(desc.length) + SlotBytes - 1) / SlotBytes));
    PDMA_DESC_NO_PATTERNS: begin
      desc.setup.patterns = '0;
      desc.length         = 32'(8 * (int'(desc.setup.length_m1) + 1));
    end
    PDMA_DESC_SETUP_ZERO: desc.setup.zero = 5'(1 << $urandom_range(4, 0));
    PDMA_DESC_CTRL_ZERO_LOW: desc.ctrl.zero_low = 4'(1 << $urandom_range(3, 0));
    PDMA_DESC_CTRL_ZERO_HIGH: desc.ctrl.zero_high = 14'(1 << $urandom_range(13, 0));
    PDMA_DESC_NO_COST: desc.ctrl.cost = '0;
    default: ;
  endcase
  return desc;
endfunction

function automatic int unsigned pdma_slices(pdma_desc_t desc);
  return (int'(desc.setup.patterns) + 1) * (int'(desc.setup.length_m1) + 1);
endfunction

function automatic int unsigned pdma_data_packets(pdma_desc_t desc);
  return (pdma_slices(desc) + PdmaSlotSlices - 1) / PdmaSlotSlices;
endfunction

// Most results one SCAN_DATA packet can cause at a chain length
function automatic int unsigned pdma_answer_bound(int unsigned chain_length);
  return job_answer_bound(chain_length);
endfunction

function automatic endpoint_t pdma_cluster_endpoint(int unsigned cluster, int unsigned mesh_x);
  endpoint_t endpoint;
  endpoint.x    = CoordWidth'(cluster % mesh_x);
  endpoint.y    = CoordWidth'(cluster / mesh_x);
  endpoint.port = EP_CLUSTER;
  return endpoint;
endfunction

// ============================================================================
// Job ends
// ============================================================================

// End status and cause. An error the DMA saw first decides, then the
// scheduler's end event, then the count of results.
function automatic void pdma_end_status(input int unsigned results, input int unsigned failing,
                                        input int unsigned patterns, input job_cause_e error,
                                        input status_e event_status, input job_cause_e event_cause,
                                        output status_e status, output job_cause_e cause);
  if (error != JOB_CAUSE_NONE) begin
    status = STATUS_ERROR;
    cause  = error;
  end else if (event_status == STATUS_ERROR) begin
    status = STATUS_ERROR;
    cause  = event_cause;
  end else if (event_status == STATUS_FENCED) begin
    status = STATUS_FENCED;
    cause  = JOB_CAUSE_NONE;
  end else if (results != patterns) begin
    status = STATUS_ERROR;
    cause  = JOB_CAUSE_RESULTS;
  end else begin
    status = (failing != 0) ? STATUS_FAIL : STATUS_OK;
    cause  = JOB_CAUSE_NONE;
  end
endfunction

function automatic pdma_desc_status_t pdma_status_word(status_e status, job_cause_e cause,
                                                       int unsigned failing);
  pdma_desc_status_t word;
  word         = '0;
  word.status  = status;
  word.done    = 1'b1;
  word.cause   = cause;
  word.failing = 16'((failing > PdmaFailingMax) ? PdmaFailingMax : failing);
  return word;
endfunction

// ============================================================================
// One job
// ============================================================================

class hw_ref_pdma_job;

  int unsigned                cluster;
  int unsigned                index;
  int unsigned                serial;
  int unsigned                mesh_x;
  logic                [31:0] desc_addr;
  logic                [31:0] data_base;
  pdma_desc_t                 desc;
  pdma_desc_kind_e            kind;
  logic                [63:0] slices            [];
  logic                [31:0] spare_words       [4 ];

  // Results that the cluster returns, one per pattern, and how many of them
  scan_result_fields_t        plan              [];
  int unsigned                deliver;
  // Packet after which a COMPL with status ERROR comes (0 the SCAN_SETUP),
  // or -1, and a COMPL of another status after the SCAN_SETUP
  int                         compl_error_after;
  bit                         setup_compl_ok;
  // COMPL answers of the SCAN_SETUP queued and not yet taken
  int unsigned                setup_compls;

  // Faults planted in memory for this job
  bit                         desc_error;
  int                         data_error_block;
  bit                         log_error;
  bit                         status_error;

  // What the DMA has seen, as the scheduler model hands it events
  int unsigned                results;
  int unsigned                failing;
  job_cause_e                 error;
  longint unsigned            error_cycle;
  int unsigned                blocks_read;
  bit                         ended;
  int unsigned                log_open;
  status_e                    end_status;
  job_cause_e                 end_cause;

  function new(int unsigned cluster, int unsigned index, int unsigned serial, int unsigned mesh_x,
               logic [31:0] desc_addr, logic [31:0] data_addr, int unsigned chain_length,
               int unsigned patterns, int unsigned cost, bit irq, bit stop,
               int unsigned fail_percent);
    this.cluster   = cluster;
    this.index     = index;
    this.serial    = serial;
    this.mesh_x    = mesh_x;
    this.desc_addr = desc_addr;
    data_base      = data_addr;
    desc           = pdma_desc_encode(data_addr, chain_length, patterns, cost, irq, stop);
    kind           = PDMA_DESC_GOOD;
    slices         = new[pdma_slices(desc)];
    foreach (slices[i]) slices[i] = {$urandom, $urandom};
    foreach (spare_words[i]) spare_words[i] = $urandom;
    plan = new[patterns];
    foreach (plan[p]) begin
      plan[p]         = '0;
      plan[p].pattern = PatternWidth'(p);
      if ($urandom_range(99) < fail_percent) begin
        plan[p].fail      = 1'b1;
        plan[p].fail_bits = FailCountWidth'($urandom_range(4095, 1));
      end
    end
    deliver           = patterns;
    compl_error_after = -1;
    setup_compl_ok    = 1'b0;
    setup_compls      = 0;
    desc_error        = 1'b0;
    data_error_block  = -1;
    log_error         = 1'b0;
    status_error      = 1'b0;
    results           = 0;
    failing           = 0;
    error             = JOB_CAUSE_NONE;
    error_cycle       = 0;
    blocks_read       = 0;
    ended             = 1'b0;
    log_open          = 0;
    end_status        = STATUS_OK;
    end_cause         = JOB_CAUSE_NONE;
  endfunction

  // Results planned to fail, among those delivered
  function int unsigned planned_failing();
    int unsigned count;
    count = 0;
    for (int unsigned p = 0; p < deliver && p < patterns(); p++) count += plan[p].fail;
    return count;
  endfunction

  // Only the listed pattern fails, or none when it is past the last
  function void fail_only(int unsigned pattern);
    foreach (plan[p]) begin
      plan[p].fail      = (p == pattern);
      plan[p].fail_bits = (p == pattern) ? FailCountWidth'($urandom_range(4095, 1)) : '0;
    end
  endfunction

  function void spoil(pdma_desc_kind_e how);
    kind = how;
    desc = pdma_desc_spoil(desc, how);
  endfunction

  function bit malformed();
    return pdma_desc_malformed(desc);
  endfunction

  // The job reaches the scheduler
  function bit offered();
    return !malformed() && !desc_error;
  endfunction

  function int unsigned chain_length();
    return int'(desc.setup.length_m1) + 1;
  endfunction

  function int unsigned patterns();
    return int'(desc.setup.patterns);
  endfunction

  function int unsigned data_packets();
    return pdma_data_packets(desc);
  endfunction

  // Packets 0 (SCAN_SETUP) to data_packets()
  function int unsigned packets();
    return data_packets() + 1;
  endfunction

  function logic [31:0] status_addr();
    return desc_addr + PdmaStatusOffset;
  endfunction

  function logic [31:0] block_addr(int unsigned block);
    return desc.addr + 32'(SlotBytes * block);
  endfunction

  // ==========================================================================
  // Packets
  // ==========================================================================

  function int unsigned packet_slices(int unsigned packet);
    int unsigned first;
    if (packet == 0) return 0;
    first = (packet - 1) * PdmaSlotSlices;
    return (pdma_slices(
        desc
    ) - first > PdmaSlotSlices) ? PdmaSlotSlices : pdma_slices(
        desc
    ) - first;
  endfunction

  function pdma_pkt_t packet_info(int unsigned packet);
    pdma_pkt_t info;
    info.len     = LengthWidth'(packet_slices(packet) + 1);
    info.answers = 4'(job_packet_answers(chain_length(), patterns(), packet));
    info.last    = (packet == data_packets());
    return info;
  endfunction

  function logic [PayloadWidth-1:0] head_word(int unsigned packet);
    head_t head;
    head          = '0;
    head.dst      = pdma_cluster_endpoint(cluster, mesh_x);
    head.src      = '0;
    head.src.port = EP_CTRL;
    head.mtype    = (packet == 0) ? MSG_SCAN_SETUP : MSG_SCAN_DATA;
    head.len      = LengthWidth'(packet_slices(packet) + 1);
    head.tag      = TagWidth'(index);
    head.fields   = (packet == 0) ? FieldsWidth'(desc.setup) : '0;
    return head;
  endfunction

  function pkt_flit_t flit(int unsigned packet, int unsigned number);
    pkt_flit_t expected;
    expected.head = (number == 0);
    expected.tail = (number == packet_slices(packet));
    expected.payload = (number == 0) ? head_word(packet) :
        slices[(packet-1)*PdmaSlotSlices+number-1];
    return expected;
  endfunction

  // Patterns whose unload window ends in SCAN_DATA packet 'packet'
  function void packet_results(int unsigned packet, ref int unsigned found[$]);
    int unsigned first;
    int unsigned last;
    found.delete();
    if (packet == 0) return;
    first = (packet - 1) * PdmaSlotSlices;
    last  = first + packet_slices(packet);
    for (int unsigned pattern = 0; pattern < patterns(); pattern++) begin
      int unsigned end_slice;
      end_slice = (pattern + 2) * chain_length() - 1;
      if (end_slice >= first && end_slice < last && pattern < deliver) found.push_back(pattern);
    end
  endfunction

  // ==========================================================================
  // Events and the end
  // ==========================================================================

  // An answer taken by the DMA; the failing result it logs, if any
  function bit take_answer(job_event_t event_in, output scan_result_fields_t result);
    compl_fields_t answer_fields;
    result = scan_result_fields_t'(event_in.fields);
    if (event_in.mtype == MSG_SCAN_RESULT) begin
      results++;
      if (result.fail) begin
        failing++;
        return 1'b1;
      end
    end else if (event_in.mtype == MSG_COMPL) begin
      // An ERROR charged to the SCAN_SETUP ended an earlier run and leaves the status
      answer_fields = compl_fields_t'(event_in.fields);
      if (setup_compls != 0) setup_compls--;
      else if (answer_fields.status == STATUS_ERROR) note_error(JOB_CAUSE_SCAN_ERROR);
    end
    return 1'b0;
  endfunction

  function void note_error(job_cause_e cause);
    if (error == JOB_CAUSE_NONE) error = cause;
  endfunction

  function void take_end(status_e event_status, job_cause_e event_cause);
    ended = 1'b1;
    pdma_end_status(results, failing, patterns(), error, event_status, event_cause, end_status,
                    end_cause);
  endfunction

  // A job that never reaches the scheduler ends on its own
  function void end_unoffered();
    ended      = 1'b1;
    end_status = STATUS_ERROR;
    end_cause  = malformed() ? JOB_CAUSE_MALFORMED : JOB_CAUSE_AXI_DESC;
  endfunction

  // Words 4 and 5 as one beat, lanes 0 to 7
  function logic [63:0] status_beat();
    return {32'(results), 32'(pdma_status_word(end_status, end_cause, failing))};
  endfunction

  function bit irq_done();
    return desc.ctrl.irq && end_status != STATUS_ERROR;
  endfunction

  function bit stops_ring();
    return end_status == STATUS_ERROR || desc.ctrl.stop || status_error;
  endfunction

  function string describe();
    return $sformatf(
        "cluster %0d job %0d (ring index %0d, L %0d, N %0d, %s)",
        cluster,
        serial,
        index,
        chain_length(),
        patterns(),
        kind.name()
    );
  endfunction

endclass

// ============================================================================
// Miscompare log ring
// ============================================================================

class hw_ref_pdma_log;

  logic        [31:0] base;
  int unsigned        size;
  int unsigned        head;
  int unsigned        tail;
  logic        [31:0] seq;
  int unsigned        dropped;
  int unsigned        written;

  function new();
    reset();
  endfunction

  function void reset();
    base    = '0;
    size    = 0;
    head    = 0;
    tail    = 0;
    seq     = '0;
    dropped = 0;
    written = 0;
  endfunction

  function void set_base(logic [31:0] value);
    base = {value[31:4], 4'b0};
  endfunction

  function void set_size(int unsigned records);
    size = records;
    head = 0;
    tail = 0;
  endfunction

  // LOG_HEAD at or above LOG_SIZE is refused
  function bit set_head(int unsigned value);
    if (value >= size) return 1'b0;
    head = value;
    return 1'b1;
  endfunction

  function bit full();
    if (size < 2) return 1'b1;
    return (tail + 1) % size == head;
  endfunction

  function void clear_dropped();
    dropped = 0;
  endfunction

  // A failing result as taken; returns 1 with its record and address when written
  function bit add(hw_ref_pdma_job job, scan_result_fields_t result, output logic [31:0] addr,
                   output pdma_log_t record);
    record            = '0;
    record.cluster    = ClusterWidth'(job.cluster);
    record.index      = RingIndexWidth'(job.index);
    record.pattern    = result.pattern;
    record.fail_bits  = result.fail_bits;
    record.addr       = job.desc.addr;
    record.seq_number = seq;
    seq               = seq + 1;
    addr              = base + 32'(LogRecordBytes * tail);
    if (full()) begin
      if (dropped < PdmaDroppedMax) dropped++;
      return 1'b0;
    end
    tail = (tail + 1) % size;
    written++;
    return 1'b1;
  endfunction

endclass

// ============================================================================
// One descriptor ring and its registers
// ============================================================================

class hw_ref_pdma_ring;

  logic        [31:0] base;
  int unsigned        size;
  int unsigned        head;
  int unsigned        tail;
  bit                 enabled;
  bit                 stopped;
  status_e            last_status;
  job_cause_e         last_cause;
  bit                 status_failed;

  function new();
    reset();
  endfunction

  function void reset();
    base          = '0;
    size          = PdmaMinRingSize;
    head          = 0;
    tail          = 0;
    enabled       = 1'b0;
    stopped       = 1'b0;
    last_status   = STATUS_OK;
    last_cause    = JOB_CAUSE_NONE;
    status_failed = 1'b0;
  endfunction

  function logic [31:0] desc_addr(int unsigned index);
    return base + 32'(DescBytes * index);
  endfunction

  // Each returns 1 when the write is taken
  function bit write_base(logic [31:0] value);
    if (enabled) return 1'b0;
    base = {value[31:5], 5'b0};
    return 1'b1;
  endfunction

  function bit write_size(logic [31:0] value);
    int unsigned records;
    records = int'(value[8:0]);
    if (enabled || records < PdmaMinRingSize || records > MaxRingSize) return 1'b0;
    size = records;
    head = 0;
    tail = 0;
    return 1'b1;
  endfunction

  function bit write_tail(logic [31:0] value);
    if (int'(value[7:0]) >= size) return 1'b0;
    tail = int'(value[7:0]);
    return 1'b1;
  endfunction

  // Enable and disable together are refused
  function bit write_ctrl(logic [31:0] value);
    if (value[0] && value[1]) return 1'b0;
    if (value[0]) enabled = 1'b1;
    if (value[1]) enabled = 1'b0;
    if (value[2]) begin
      stopped       = 1'b0;
      status_failed = 1'b0;
    end
    return 1'b1;
  endfunction

  // A job's status has been written back, or its write failed
  function void job_end(hw_ref_pdma_job job);
    last_status = job.end_status;
    last_cause  = job.end_cause;
    if (job.status_error) begin
      last_status   = STATUS_ERROR;
      last_cause    = JOB_CAUSE_AXI_STATUS;
      status_failed = 1'b1;
    end
    head = (head + 1) % size;
    if (job.stops_ring()) stopped = 1'b1;
  endfunction

  function bit pending();
    return enabled && !stopped && head != tail;
  endfunction

  function pdma_ring_ctrl_t ctrl_value(bit in_progress);
    pdma_ring_ctrl_t value;
    value               = '0;
    value.head          = RingIndexWidth'(head);
    value.enabled       = enabled;
    value.stopped       = stopped;
    value.in_progress   = in_progress;
    value.status        = last_status;
    value.cause         = last_cause;
    value.status_failed = status_failed;
    return value;
  endfunction

endclass

// ============================================================================
// Registers of the DMA
// ============================================================================

typedef enum int unsigned {
  PDMA_REG_STATUS,
  PDMA_REG_CTRL,
  PDMA_REG_COUNTS,
  PDMA_REG_JOBS,
  PDMA_REG_LOG_BASE,
  PDMA_REG_LOG_SIZE,
  PDMA_REG_LOG_HEAD,
  PDMA_REG_LOG_TAIL,
  PDMA_REG_LOG_DROPPED,
  PDMA_REG_RING_BASE,
  PDMA_REG_RING_SIZE,
  PDMA_REG_RING_TAIL,
  PDMA_REG_RING_CTRL,
  PDMA_REG_UNMAPPED
} pdma_reg_e;

// Expected answer; only the bits set in rmask are compared, and error only when error_known
typedef struct {
  bit          error;
  bit          error_known;
  logic [31:0] rdata;
  logic [31:0] rmask;
} pdma_answer_t;

class hw_ref_pdma;

  int unsigned     clusters;
  int unsigned     mesh_x;
  hw_ref_pdma_ring rings      [];
  hw_ref_pdma_log  log;
  int unsigned     axi_errors;
  int unsigned     malformed;
  int unsigned     jobs_error;
  int unsigned     jobs_ended;
  int unsigned     reads_max;

  function new(int unsigned mesh_x, int unsigned mesh_y);
    this.mesh_x = mesh_x;
    clusters    = mesh_x * mesh_y;
    rings       = new[clusters];
    foreach (rings[c]) rings[c] = new();
    log = new();
    reset();
  endfunction

  // Fabric reset
  function void reset();
    foreach (rings[c]) rings[c].reset();
    log.reset();
    clear_counts();
    jobs_ended = 0;
  endfunction

  function void clear_counts();
    axi_errors = 0;
    malformed  = 0;
    jobs_error = 0;
    reads_max  = 0;
    log.clear_dropped();
  endfunction

  function void count_axi_error();
    if (axi_errors < PdmaCountMax) axi_errors++;
  endfunction

  // Status of a job written back (or its write answered with an error)
  function void job_end(hw_ref_pdma_job job);
    rings[job.cluster].job_end(job);
    jobs_ended = (jobs_ended + 1) % 65536;
    if ((job.end_status == STATUS_ERROR || job.status_error) && jobs_error < PdmaCountMax) begin
      jobs_error++;
    end
    if (job.end_cause == JOB_CAUSE_MALFORMED && malformed < PdmaCountMax) malformed++;
  endfunction

  function pdma_reg_e decode(logic [RegAddrWidth-1:0] addr, output int unsigned cluster);
    cluster = 0;
    if (addr[1:0] != 2'b00) return PDMA_REG_UNMAPPED;
    case (addr)
      REG_PDMA_STATUS: return PDMA_REG_STATUS;
      REG_PDMA_CTRL:   return PDMA_REG_CTRL;
      REG_PDMA_COUNTS: return PDMA_REG_COUNTS;
      REG_PDMA_JOBS:   return PDMA_REG_JOBS;
      REG_LOG_BASE:    return PDMA_REG_LOG_BASE;
      REG_LOG_SIZE:    return PDMA_REG_LOG_SIZE;
      REG_LOG_HEAD:    return PDMA_REG_LOG_HEAD;
      REG_LOG_TAIL:    return PDMA_REG_LOG_TAIL;
      REG_LOG_DROPPED: return PDMA_REG_LOG_DROPPED;
      default: ;
    endcase
    if (addr >= REG_RING_BASE && int'(addr) < int'(REG_RING_BASE) + RingRegStride * MaxClusters)
    begin
      cluster = (int'(addr) - int'(REG_RING_BASE)) / RingRegStride;
      if (cluster >= clusters) return PDMA_REG_UNMAPPED;
      case ((int'(addr) - int'(REG_RING_BASE)) % RingRegStride)
        0:       return PDMA_REG_RING_BASE;
        4:       return PDMA_REG_RING_SIZE;
        8:       return PDMA_REG_RING_TAIL;
        default: return PDMA_REG_RING_CTRL;
      endcase
    end
    return PDMA_REG_UNMAPPED;
  endfunction

  // One access at a quiet point: no job in progress and no AXI transfer
  // outstanding. Fields that move with traffic are left out of rmask.
  function pdma_answer_t access (host_e host, host_e owner, bit write,
                                 logic [RegAddrWidth-1:0] addr, logic [31:0] wdata);
    pdma_answer_t answer;
    pdma_reg_e    kind;
    int unsigned  cluster;
    bit           taken;
    answer = '{error: 1'b0, error_known: 1'b1, rdata: '0, rmask: '1};
    kind   = decode(addr, cluster);

    if (kind == PDMA_REG_UNMAPPED) begin
      answer.error = 1'b1;
      answer.rmask = '0;
      return answer;
    end

    if (!write) begin
      case (kind)
        PDMA_REG_STATUS: begin
          answer.rdata = {7'b0, log.full(), 2'b0, 6'(0), 3'b0, 5'(reads_max), 3'b0, 5'(0)};
          // The most reads outstanding is checked against the memory model instead
          answer.rmask = 32'hFFFF_E0FF;
        end
        PDMA_REG_CTRL: answer.rmask = '0;
        PDMA_REG_COUNTS: answer.rdata = {8'b0, 8'(jobs_error), 8'(malformed), 8'(axi_errors)};
        PDMA_REG_JOBS: answer.rdata = {16'b0, 16'(jobs_ended)};
        PDMA_REG_LOG_BASE: answer.rdata = log.base;
        PDMA_REG_LOG_SIZE: answer.rdata = {16'b0, 16'(log.size)};
        PDMA_REG_LOG_HEAD: answer.rdata = {16'b0, 16'(log.head)};
        PDMA_REG_LOG_TAIL: answer.rdata = {16'b0, 16'(log.tail)};
        PDMA_REG_LOG_DROPPED: answer.rdata = {16'b0, 16'(log.dropped)};
        PDMA_REG_RING_BASE: answer.rdata = rings[cluster].base;
        PDMA_REG_RING_SIZE: answer.rdata = 32'(rings[cluster].size);
        PDMA_REG_RING_TAIL: answer.rdata = 32'(rings[cluster].tail);
        PDMA_REG_RING_CTRL: answer.rdata = rings[cluster].ctrl_value(1'b0);
        default: ;
      endcase
      return answer;
    end

    // Writes need the lock
    answer.rmask = '0;
    if (host != owner || host == HOST_NONE) begin
      answer.error = 1'b1;
      return answer;
    end
    taken = 1'b1;
    case (kind)
      PDMA_REG_CTRL: if (wdata[0]) clear_counts();
      PDMA_REG_LOG_BASE: log.set_base(wdata);
      PDMA_REG_LOG_SIZE: log.set_size(int'(wdata[15:0]));
      PDMA_REG_LOG_HEAD: taken = log.set_head(int'(wdata[15:0]));
      PDMA_REG_RING_BASE: taken = rings[cluster].write_base(wdata);
      PDMA_REG_RING_SIZE: taken = rings[cluster].write_size(wdata);
      PDMA_REG_RING_TAIL: taken = rings[cluster].write_tail(wdata);
      PDMA_REG_RING_CTRL: taken = rings[cluster].write_ctrl(wdata);
      // Writes of read-only registers change nothing; their answer is left open
      default: answer.error_known = 1'b0;
    endcase
    answer.error = !taken;
    return answer;
  endfunction

endclass
