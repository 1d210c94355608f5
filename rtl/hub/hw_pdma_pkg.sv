// ============================================================================
// hw_pdma_pkg.sv  Pattern DMA sizes and internal formats
// ============================================================================

package hw_pdma_pkg;

  import hw_pkg::*;
  import hw_reg_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned RegDataWidth = 32;

  // 32 slots of 64 bytes
  localparam int unsigned SlotWidth = $clog2(StagingSlots);
  localparam int unsigned SlotCountWidth = $clog2(StagingSlots + 1);
  localparam int unsigned StageWordWidth = 256;
  localparam int unsigned WordsPerSlot = SlotBytes * 8 / StageWordWidth;
  localparam int unsigned StageWords = StagingSlots * WordsPerSlot;
  localparam int unsigned StageAddrWidth = $clog2(StageWords);
  localparam int unsigned SlicesPerWord = StageWordWidth / PayloadWidth;
  localparam int unsigned LaneWidth = $clog2(SlicesPerWord);
  localparam int unsigned SliceCountWidth = $clog2(SlicesPerPacket + 1);

  // AXI bursts and counts. A descriptor read takes words 0 to 3 only.
  localparam int unsigned BeatBytes = AxiDataWidth / 8;
  localparam int unsigned DataBeats = SlotBytes / BeatBytes;
  localparam int unsigned DescBeats = 1;
  localparam int unsigned BeatIndexWidth = $clog2(DataBeats);
  localparam int unsigned ReadCountWidth = $clog2(MaxReadsOutstanding + 1);
  localparam int unsigned WriteCountWidth = $clog2(MaxWritesOutstanding + 1);

  // Block address fields
  localparam int unsigned BlockLsb = $clog2(SlotBytes);
  localparam int unsigned BlockWidth = AxiAddrWidth - BlockLsb;
  localparam int unsigned DescLsb = $clog2(DescBytes);
  localparam int unsigned DescBaseWidth = AxiAddrWidth - DescLsb;
  localparam int unsigned LogLsb = $clog2(LogRecordBytes);
  localparam int unsigned LogBaseWidth = AxiAddrWidth - LogLsb;
  localparam int unsigned SliceLsb = $clog2(PayloadWidth / 8);

  // A well-formed job has at most 65,536 x 2,048 slices, which is 2^24 packets.
  localparam int unsigned PacketCountWidth = 25;
  localparam int unsigned ResultCountWidth = 32;
  localparam int unsigned FailingWidth = 16;
  localparam int unsigned RingSizeWidth = RingIndexWidth + 1;
  localparam int unsigned MinRingSize = 2;
  localparam int unsigned SeqWidth = 32;
  localparam int unsigned ByteCountWidth = 8;
  localparam int unsigned JobCountWidth = 16;

  // Refill target and cap
  localparam int unsigned RefillTarget = 4;
  localparam int unsigned RefillCap = 16;
  localparam int unsigned RefillNeedWidth = $clog2(2 * RefillCap + 1);

  // Log queue depths
  localparam int unsigned LogQueueDepth = 8;
  localparam int unsigned LogPendingWidth = $clog2(LogQueueDepth + MaxWritesOutstanding + 1);

  // ==========================================================================
  // AXI encodings
  // ==========================================================================

  localparam logic [2:0] AxiSizeBeat = 3'($clog2(BeatBytes));
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [3:0] AxiCacheModifiable = 4'b0011;
  localparam logic [7:0] AxiLenData = 8'(DataBeats - 1);
  localparam logic [7:0] AxiLenDesc = 8'(DescBeats - 1);
  localparam logic [BeatBytes-1:0] StatusStrobe = 16'h00FF;
  localparam logic [BeatBytes-1:0] LogStrobe = 16'hFFFF;

  // Descriptor words 4 and 5 start 16 bytes into the descriptor.
  localparam logic [DescLsb-1:0] StatusOffset = 5'h10;

  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;

  function automatic logic axi_error(logic [1:0] resp);
    return (resp == AxiRespSlvErr) || (resp == AxiRespDecErr);
  endfunction

  // ==========================================================================
  // Internal formats
  // ==========================================================================

  typedef enum logic [1:0] {
    SLOT_FREE    = 2'd0,
    SLOT_READING = 2'd1,
    SLOT_READY   = 2'd2,
    SLOT_TAKEN   = 2'd3
  } slot_state_e;

  // Read in flight
  typedef struct packed {
    logic                    desc;
    logic [ClusterWidth-1:0] cluster;
    logic [SlotWidth-1:0]    slot;
  } read_track_t;

  // Write in flight
  typedef struct packed {
    logic                    status;
    logic [ClusterWidth-1:0] cluster;
  } write_track_t;

  typedef enum logic [1:0] {
    DESC_OK        = 2'd0,
    DESC_MALFORMED = 2'd1,
    DESC_AXI_ERROR = 2'd2
  } desc_verdict_e;

  // Checked descriptor
  typedef struct packed {
    logic [BlockWidth-1:0]       block;
    logic [PacketCountWidth-1:0] packets;
    logic [SliceCountWidth-1:0]  last_slices;
    scan_setup_fields_t          setup;
    pdma_desc_ctrl_t             ctrl;
  } job_desc_t;

  // Taken packet to output
  typedef struct packed {
    head_t                      head;
    logic [SliceCountWidth-1:0] slices;
  } stream_pkt_t;

  // Words left to read
  typedef struct packed {
    logic [SlotWidth-1:0] slot;
    logic                 two_words;
  } stream_read_t;

  // Word into the RAM
  typedef struct packed {
    logic [StageAddrWidth-1:0] addr;
    logic                      last;
    logic [StageWordWidth-1:0] data;
  } stage_write_t;

  // Log record to write
  typedef struct packed {
    logic [ClusterWidth-1:0] cluster;
    logic [AxiAddrWidth-1:0] addr;
    pdma_log_t               record;
  } log_write_t;

  // ==========================================================================
  // Register formats
  // ==========================================================================

  typedef struct packed {
    logic [6:0]                zero_high;
    logic                      log_full;
    logic [1:0]                zero_slots;
    logic [SlotCountWidth-1:0] slots;
    logic [2:0]                zero_max;
    logic [ReadCountWidth-1:0] most_reads;
    logic [2:0]                zero_reads;
    logic [ReadCountWidth-1:0] reads;
  } pdma_status_t;

  typedef struct packed {
    logic [ByteCountWidth-1:0] zero;
    logic [ByteCountWidth-1:0] error_jobs;
    logic [ByteCountWidth-1:0] malformed;
    logic [ByteCountWidth-1:0] axi_errors;
  } pdma_counts_t;

  typedef struct packed {
    logic [RegDataWidth-2:0] zero;
    logic                    clear;
  } pdma_ctrl_t;

  typedef struct packed {
    logic [RegDataWidth-4:0] zero;
    logic                    restart;
    logic                    disable_ring;
    logic                    enable;
  } ring_ctrl_wr_t;

  typedef struct packed {
    logic [6:0]                zero_high;
    logic                      status_failed;
    job_cause_e                last_cause;
    logic [1:0]                zero_low;
    status_e                   last_status;
    logic                      in_progress;
    logic                      stopped;
    logic                      enabled;
    logic [RingIndexWidth-1:0] head;
  } ring_ctrl_rd_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Most results of one SCAN_DATA packet, 1 + floor(7 / L)
  function automatic logic [3:0] data_answers(logic [ChainLengthWidth-1:0] length_m1);
    unique case (length_m1)
      11'd0:                      return 4'd8;
      11'd1:                      return 4'd4;
      11'd2:                      return 4'd3;
      11'd3, 11'd4, 11'd5, 11'd6: return 4'd2;
      default:                    return 4'd1;
    endcase
  endfunction

endpackage
