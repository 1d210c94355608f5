// ============================================================================
// hw_alloc_fv.sv  Allocator between abstract caches and fuse macro
// ============================================================================

module hw_alloc_fv
  import hw_pkg::*;
  import hw_reg_pkg::*;
#(
    parameter  int unsigned FuseRecords = 4,
    parameter  int unsigned Srams       = 4,
    localparam int unsigned MeshX       = 2,
    localparam int unsigned MeshY       = 1,
    localparam int unsigned Clusters    = MeshX * MeshY
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    // Cache choices: send, which cluster, what copy, a new repair, a bad flit
    input logic                         send_i,
    input logic                         send_cluster_i,
    input logic [             1:0]      send_kind_i,
    input logic                         send_repair_i,
    input logic [PayloadWidth-1:0]      send_payload_i,
    input logic                         rsp_ready_i,
    // Host register writes: which register, and the data
    input logic                         reg_write_i,
    input logic [             1:0]      reg_select_i,
    input logic [RegAddrWidth-1:0]      reg_addr_i,
    input logic [            31:0]      reg_wdata_i,
    // Fuse macro choices: the die, taken in reset, and whether a pulse
    // blows its bit
    input logic [ FuseRecords-1:0][1:0] die_i,
    input logic                         fuse_blows_i
);

  `include "hw_assert.svh"

  localparam int unsigned IndexWidth = $clog2(FuseRecords);
  localparam int unsigned OwedWidth = 3;
  localparam int unsigned MaxCopies = 3;

  typedef enum logic [1:0] {
    SEND_CURRENT  = 2'd0,
    SEND_PREVIOUS = 2'd1,
    SEND_STALE    = 2'd2,
    SEND_BAD      = 2'd3
  } send_kind_e;

  // ==========================================================================
  // Fuse macro
  // ==========================================================================

  typedef enum logic [1:0] {
    DIE_BLANK  = 2'd0,
    DIE_OWNED0 = 2'd1,
    DIE_OWNED1 = 2'd2,
    DIE_LOST   = 2'd3
  } die_record_e;

  // Each record of the die starts blank, owned by either cluster or half
  // programmed, chosen freely in reset, and keeps every bit blown since. The
  // harness is reset in its first cycle only.
  die_record_e die_q[FuseRecords];
  logic [FuseRecordWidth-1:0] blown_q[FuseRecords];
  logic [FuseRecordWidth-1:0] owned_code[Clusters];
  logic [FuseRecordWidth-1:0] die_code;
  fuse_req_t fuse_req;
  fuse_rsp_t fuse_rsp;

  for (genvar c = 0; c < Clusters; c++) begin : gen_owned_code
    fuse_record_t data;
    always_comb begin
      data       = '0;
      data.valid = 3'b111;
      data.owner = ClusterWidth'(c);
    end
    hw_secded_enc u_encode (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .data_i(data[RecordDataWidth-1:0]),
        .code_o(owned_code[c])
    );
  end

  always_comb begin
    unique case (die_q[IndexWidth'(fuse_req.record)])
      DIE_OWNED0: die_code = owned_code[0];
      DIE_OWNED1: die_code = owned_code[1];
      DIE_LOST:   die_code = 32'h0040_0001;
      default:    die_code = '0;
    endcase
  end

  assign fuse_rsp.rdata = die_code | blown_q[IndexWidth'(fuse_req.record)];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned r = 0; r < FuseRecords; r++) begin
        die_q[r]   <= die_record_e'(die_i[r]);
        blown_q[r] <= '0;
      end
    end
    if (fuse_req.strobe && fuse_req.write && fuse_blows_i) begin
      blown_q[IndexWidth'(fuse_req.record)][fuse_req.bit_index] <= 1'b1;
    end
  end

  // ==========================================================================
  // Host
  // ==========================================================================

  // Reads change nothing, so the host only writes: a setting of either
  // cluster, the control register, or any other address
  reg_req_t reg_req;

  always_comb begin
    reg_req       = '0;
    reg_req.valid = reg_write_i;
    reg_req.write = 1'b1;
    reg_req.host  = HOST_APB;
    reg_req.wdata = reg_wdata_i;
    unique case (reg_select_i)
      2'd0:    reg_req.addr = REG_ALLOC_SETTING;
      2'd1:    reg_req.addr = REG_ALLOC_SETTING + RegAddrWidth'(4);
      2'd2:    reg_req.addr = REG_ALLOC_CTRL;
      default: reg_req.addr = {1'b1, reg_addr_i[RegAddrWidth-2:0]};
    endcase
  end

  // ==========================================================================
  // Allocator
  // ==========================================================================

  logic req_valid;
  logic req_ready;
  pkt_flit_t req_flit;
  logic rsp_valid;
  pkt_flit_t rsp_flit;
  reg_rsp_t reg_rsp;
  logic [NumIrqs-1:0] irq_event;

  // The shortest timing, so that the boot read fits the proof depth
  hw_alloc #(
      .MeshX        (MeshX),
      .MeshY        (MeshY),
      .Srams        (Srams),
      .FuseRecords  (FuseRecords),
      .StrobeReset  (1),
      .PulseReset   (1),
      .RecoveryReset(FuseRecoveryFloor)
  ) u_alloc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .reg_req_i   (reg_req),
      .reg_rsp_o   (reg_rsp),
      .lock_owner_i(HOST_APB),
      .req_valid_i (req_valid),
      .req_ready_o (req_ready),
      .req_flit_i  (req_flit),
      .rsp_valid_o (rsp_valid),
      .rsp_ready_i (rsp_ready_i),
      .rsp_flit_o  (rsp_flit),
      .fuse_req_o  (fuse_req),
      .fuse_rsp_i  (fuse_rsp),
      .irq_event_o (irq_event)
  );

  // ==========================================================================
  // Caches
  // ==========================================================================

  // Each cache has at most one request outstanding, numbered as the Mailbox
  // Protocol requires, and keeps the answer it accepted last
  logic [Clusters-1:0][TagWidth-1:0] seq_q;
  logic [Clusters-1:0] outstanding_q;
  repair_t [Clusters-1:0] repair_q;
  repair_t [Clusters-1:0] previous_repair_q;
  logic [Clusters-1:0] previous_valid_q;
  logic [Clusters-1:0] previous_grant_q;
  logic [Clusters-1:0][RecordWidth-1:0] previous_value_q;
  logic [Clusters-1:0][OwedWidth-1:0] owed_q;
  logic [Clusters-1:0][OwedWidth-1:0] previous_owed_q;
  logic [Clusters-1:0][OwedWidth-1:0] copies_q;
  logic [Clusters-1:0][FuseRecords-1:0] holds_q;
  logic [Clusters-1:0][RecordWidth-1:0] boot_count_q;
  logic [Clusters-1:0] boot_ended_q;

  head_t send_head;
  spare_req_fields_t send_fields;
  logic [TagWidth-1:0] send_tag;
  logic send_legal;
  logic sent;

  always_comb begin
    send_tag = seq_q[send_cluster_i];
    unique case (send_kind_e'(send_kind_i))
      SEND_PREVIOUS: send_tag = seq_q[send_cluster_i] - 8'd1;
      SEND_STALE:    send_tag = seq_q[send_cluster_i] - 8'd2;
      default:       ;
    endcase
  end

  always_comb begin
    send_fields = '0;
    send_fields.cluster = ClusterWidth'(send_cluster_i);
    send_fields.repair  = (send_kind_e'(send_kind_i) == SEND_CURRENT) && outstanding_q[send_cluster_i]
        ? repair_q[send_cluster_i] : '{
        sram: '0,
        kind: REPAIR_ROW,
        spare: send_repair_i,
        address: '0
    };
    if (send_kind_e'(send_kind_i) == SEND_PREVIOUS) begin
      send_fields.repair = previous_repair_q[send_cluster_i];
    end
    send_head        = '0;
    send_head.dst    = '{x: '0, y: '0, port: EP_ALLOC};
    send_head.src    = '{x: CoordWidth'(send_cluster_i), y: '0, port: EP_CLUSTER};
    send_head.mtype  = MSG_SPARE_REQ;
    send_head.len    = LengthWidth'(1);
    send_head.tag    = send_tag;
    send_head.fields = FieldsWidth'(send_fields);
  end

  // A bad flit is anything but a well-formed request
  head_t bad_head;

  assign bad_head = head_t'(send_payload_i);
  assign send_legal = (send_kind_e'(send_kind_i) != SEND_BAD) || (bad_head.mtype != MSG_SPARE_REQ);

  assign req_valid = send_i && send_legal && (copies_q[send_cluster_i] < OwedWidth'(MaxCopies));
  assign req_flit = (send_kind_e'(send_kind_i) == SEND_BAD) ?
      '{head: 1'b1, tail: 1'b1, payload: send_payload_i}
      : '{head: 1'b1, tail: 1'b1, payload: PayloadWidth'(send_head)};
  assign sent = req_valid && req_ready && (send_kind_e'(send_kind_i) != SEND_BAD);

  // Answers and boot messages seen at the RSP port
  head_t rsp_head;
  spare_grant_fields_t rsp_fields;
  logic [IndexWidth-1:0] rsp_record;
  logic rsp_cluster;
  logic rsp_taken;
  logic is_answer;
  logic is_grant;
  logic accepted;
  logic repeated;
  logic matches_previous;
  logic other_holds;

  assign rsp_head = head_t'(rsp_flit.payload);
  assign rsp_fields = spare_grant_fields_t'(rsp_head.fields);
  assign rsp_record = IndexWidth'(rsp_fields.record);
  assign rsp_cluster = rsp_head.dst.x[0];
  assign rsp_taken = rsp_valid && rsp_ready_i;
  assign is_grant = rsp_head.mtype == MSG_SPARE_GRANT;
  assign is_answer = is_grant || (rsp_head.mtype == MSG_SPARE_REFUSE);
  assign accepted    = rsp_taken && is_answer && outstanding_q[rsp_cluster]
      && (rsp_head.tag == seq_q[rsp_cluster]);
  assign repeated = rsp_taken && is_answer && !accepted;
  assign matches_previous = previous_valid_q[rsp_cluster]
      && (rsp_head.tag == seq_q[rsp_cluster] - 8'd1)
      && (is_grant == previous_grant_q[rsp_cluster])
      && (rsp_fields.record == previous_value_q[rsp_cluster])
      && (rsp_fields.repair == previous_repair_q[rsp_cluster]);
  assign other_holds = holds_q[!rsp_cluster][rsp_record];

  // Copies owed an answer. A retry sent in the cycle its request is answered
  // is a copy of the request just answered.
  logic [Clusters-1:0][OwedWidth-1:0] owed_d;
  logic [Clusters-1:0][OwedWidth-1:0] previous_owed_d;

  always_comb begin
    for (int unsigned c = 0; c < Clusters; c++) begin
      owed_d[c]          = owed_q[c];
      previous_owed_d[c] = previous_owed_q[c];
      if (sent && (send_cluster_i == 1'(c)) && (send_kind_e'(send_kind_i) == SEND_CURRENT)) begin
        owed_d[c] = owed_d[c] + 1'b1;
      end
      if (sent && (send_cluster_i == 1'(c)) && (send_kind_e'(send_kind_i) == SEND_PREVIOUS)) begin
        previous_owed_d[c] = previous_owed_d[c] + 1'b1;
      end
      if (accepted && (rsp_cluster == 1'(c))) begin
        previous_owed_d[c] = owed_d[c] - 1'b1;
        owed_d[c]          = '0;
      end
      if (repeated && (rsp_cluster == 1'(c))) begin
        previous_owed_d[c] = previous_owed_d[c] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q             <= '0;
      outstanding_q     <= '0;
      repair_q          <= '0;
      previous_repair_q <= '0;
      previous_valid_q  <= '0;
      previous_grant_q  <= '0;
      previous_value_q  <= '0;
      owed_q            <= '0;
      previous_owed_q   <= '0;
      copies_q          <= '0;
      holds_q           <= '0;
      boot_count_q      <= '0;
      boot_ended_q      <= '0;
    end else begin
      if (sent) begin
        if (send_kind_e'(send_kind_i) == SEND_CURRENT) begin
          outstanding_q[send_cluster_i] <= 1'b1;
          repair_q[send_cluster_i]      <= send_fields.repair;
        end
        copies_q[send_cluster_i] <= copies_q[send_cluster_i] + 1'b1;
      end
      owed_q          <= owed_d;
      previous_owed_q <= previous_owed_d;
      if (accepted) begin
        outstanding_q[rsp_cluster]     <= 1'b0;
        seq_q[rsp_cluster]             <= seq_q[rsp_cluster] + 1'b1;
        previous_valid_q[rsp_cluster]  <= 1'b1;
        previous_grant_q[rsp_cluster]  <= is_grant;
        previous_value_q[rsp_cluster]  <= rsp_fields.record;
        previous_repair_q[rsp_cluster] <= rsp_fields.repair;
        copies_q[rsp_cluster]          <= '0;
        if (is_grant) begin
          holds_q[rsp_cluster][rsp_record] <= 1'b1;
        end
      end
      if (rsp_taken && (rsp_head.mtype == MSG_BOOT_RECORD)) begin
        holds_q[rsp_cluster][rsp_record] <= 1'b1;
        boot_count_q[rsp_cluster] <= boot_count_q[rsp_cluster] + 1'b1;
      end
      if (rsp_taken && (rsp_head.mtype == MSG_BOOT_END)) begin
        boot_ended_q[rsp_cluster] <= 1'b1;
      end
    end
  end

  // Copies of the last answered request that were sent before its answer
  // was taken, answered ahead of any copy sent after it
  logic [Clusters-1:0][OwedWidth-1:0] crossing_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crossing_q <= '0;
    end else begin
      for (int unsigned c = 0; c < Clusters; c++) begin
        if (accepted && (rsp_cluster == 1'(c))) begin
          crossing_q[c] <= previous_owed_d[c];
        end else if (repeated && (rsp_cluster == 1'(c)) && (crossing_q[c] != '0)) begin
          crossing_q[c] <= crossing_q[c] - 1'b1;
        end
      end
    end
  end

  // Answers to the host, interrupts, the check bits of the die's records and
  // the flit type of one-flit packets are not checked here
  logic unused_outputs;
  assign unused_outputs = ^{reg_rsp, irq_event, rsp_flit.head, rsp_flit.tail, reg_addr_i};

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic refused_in_quota;
  logic [0:0] s3_cluster;
  logic relocated_q;

  // Refusal of a new request by the commit stage, against the active setting
  assign s3_cluster = u_alloc.u_pipe.s3_q.cluster[0];
  assign refused_in_quota = u_alloc.u_pipe.s3_valid_q && u_alloc.u_pipe.s3_q.is_new
      && !u_alloc.u_pipe.s3_q.answer.grant
      && (u_alloc.u_pipe.owned_q[s3_cluster] < u_alloc.u_settings.quota_q[s3_cluster]);

  // A relocation may take a record that backs a quota
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      relocated_q <= 1'b0;
    end else if (u_alloc.relocate_ack) begin
      relocated_q <= 1'b1;
    end
  end

`ifdef FORMAL
  `include "hw_fv_reset.svh"

  // Every group of properties is proved by k-induction. Ownership, boot and
  // answers share their lemmas, and the quota needs only its own.
`ifdef ALLOC_FV_OWNERSHIP
  // Record owned by at most one cluster
  OneOwner_P :
  assert property (@(posedge clk_i) f_first || !(rsp_taken && (accepted && is_grant
      || rsp_head.mtype == MSG_BOOT_RECORD) && other_holds));

  // Boot records of a cluster come before its marker, which counts them
  BootOrder_P :
  assert property (@(posedge clk_i) f_first || !(rsp_taken && rsp_head.mtype == MSG_BOOT_RECORD
      && boot_ended_q[rsp_cluster]));
  BootCount_P :
  assert property (@(posedge clk_i) f_first || !(rsp_taken && rsp_head.mtype == MSG_BOOT_END
      && rsp_fields.record != boot_count_q[rsp_cluster]));
`endif

`ifdef ALLOC_FV_QUOTA
  // No cluster refused inside its quota while no record was lost after boot
  NeverRefusedInQuota_P :
  assert property (@(posedge clk_i) f_first || !refused_in_quota || relocated_q);
`endif

`ifdef ALLOC_FV_ANSWERS
  // A record is granted to a cache once
  NoSecondGrant_P :
  assert property (@(posedge clk_i) f_first || !(accepted && is_grant
      && holds_q[rsp_cluster][rsp_record]));

  // One answer per distinct request: only for a request sent, and a repeat
  // is identical and answers a copy
  AnswerForSent_P :
  assert property (@(posedge clk_i) f_first || !(accepted && owed_q[rsp_cluster] == '0));
  RepeatIdentical_P :
  assert property (@(posedge clk_i) f_first || !(repeated && !matches_previous));
  RepeatForCopy_P :
  assert property (@(posedge clk_i) f_first || !(repeated && previous_owed_q[rsp_cluster] == '0));
`endif

`ifdef ALLOC_FV_LEMMAS
  // --------------------------------------------------------------------------
  // Strengthening invariants for the induction proof of the quota property
  // --------------------------------------------------------------------------

  localparam int unsigned SumWidth = hw_alloc_pkg::SumWidth;
  localparam int unsigned CountWidth = hw_alloc_pkg::CountWidth;

  logic [Clusters-1:0][OwnedWidth-1:0] f_owned;
  logic [Clusters-1:0][OwnedWidth-1:0] f_quota;
  logic [Clusters-1:0][OwnedWidth-1:0] f_staged;
  logic [SumWidth-1:0] f_unused;
  logic [SumWidth-1:0] f_staged_unused;
  logic [SumWidth-1:0] f_staged_claim;
  logic f_staged_legal;
  logic [SumWidth-1:0] f_owned_sum;
  logic [CountWidth-1:0] f_free_bits;
  logic f_s3_grant;
  logic f_s3_reserve_grant;
  logic f_checking;
  logic [0:0] f_s2_cluster;

  assign f_owned  = u_alloc.owned;
  assign f_quota  = u_alloc.quota;
  assign f_staged = u_alloc.staged_quota;

  always_comb begin
    f_unused        = '0;
    f_staged_unused = '0;
    f_staged_claim  = '0;
    f_staged_legal  = 1'b1;
    f_owned_sum     = '0;
    f_free_bits     = '0;
    for (int unsigned c = 0; c < Clusters; c++) begin
      f_owned_sum = f_owned_sum + SumWidth'(f_owned[c]);
      if (f_owned[c] < f_quota[c]) begin
        f_unused = f_unused + SumWidth'(f_quota[c] - f_owned[c]);
      end
      if (f_owned[c] < f_staged[c]) begin
        f_staged_unused = f_staged_unused + SumWidth'(f_staged[c] - f_owned[c]);
        f_staged_claim  = f_staged_claim + SumWidth'(f_staged[c]);
      end else begin
        f_staged_claim = f_staged_claim + SumWidth'(f_owned[c]);
      end
      if (f_staged[c] > OwnedWidth'(RecordCeiling)) begin
        f_staged_legal = 1'b0;
      end
    end
    for (int unsigned r = 0; r < FuseRecords; r++) begin
      f_free_bits = f_free_bits + CountWidth'(u_alloc.free[r]);
    end
  end

  assign f_s3_grant = u_alloc.u_pipe.s3_valid_q && u_alloc.u_pipe.s3_q.is_new
      && u_alloc.u_pipe.s3_q.answer.grant;
  assign f_s3_reserve_grant = f_s3_grant && u_alloc.u_pipe.s3_q.reserve;
  assign f_checking = (u_alloc.u_settings.state_q == 2'd2) || (u_alloc.u_settings.state_q == 2'd3);
  assign f_s2_cluster = u_alloc.u_pipe.s2_q.cluster[0];

  FreeCount_L :
  assert property (@(posedge clk_i) f_first || u_alloc.free_count == f_free_bits);
  UnusedTracks_L :
  assert property (@(posedge clk_i) f_first
      || u_alloc.u_pipe.unused_total_q + SumWidth'(f_s3_reserve_grant) == f_unused);
  Accounting_L :
  assert property (@(posedge clk_i) f_first || relocated_q
      || SumWidth'(u_alloc.free_count) + SumWidth'(u_alloc.lost_count) + f_owned_sum
         + SumWidth'(f_s3_grant) == SumWidth'(FuseRecords));
  Backed_L :
  assert property (@(posedge clk_i) f_first || relocated_q
      || SumWidth'(u_alloc.free_count) >= u_alloc.u_pipe.unused_total_q);
  SumRegistered_L :
  assert property (@(posedge clk_i) f_first || u_alloc.u_settings.state_q != 2'd3
      || (u_alloc.u_settings.claim_q == f_staged_claim
          && u_alloc.u_settings.unused_q == f_staged_unused
          && u_alloc.u_settings.quotas_legal_q == f_staged_legal));
  QuotaLegal_L :
  assert property (@(posedge clk_i) f_first
      || (f_quota[0] <= OwnedWidth'(RecordCeiling) && f_quota[1] <= OwnedWidth'(RecordCeiling)));
  CheckEmpty_L :
  assert property (@(posedge clk_i) f_first || !f_checking || u_alloc.pipe_empty);
  QuotaBeforeBoot_L :
  assert property (@(posedge clk_i) f_first || u_alloc.boot_done || f_quota == '0);
  OneClusterInFlight_L :
  assert property (@(posedge clk_i) f_first || !(u_alloc.u_pipe.s2_valid_q
      && u_alloc.u_pipe.s3_valid_q && u_alloc.u_pipe.s2_q.cluster == u_alloc.u_pipe.s3_q.cluster));
  ClusterKnown_L :
  assert property (@(posedge clk_i) f_first
      || (!u_alloc.u_pipe.s2_valid_q || u_alloc.u_pipe.s2_q.cluster < 4'd2)
      && (!u_alloc.u_pipe.s3_valid_q || u_alloc.u_pipe.s3_q.cluster < 4'd2));
  S2Reserve_L :
  assert property (@(posedge clk_i) f_first || !(u_alloc.u_pipe.s2_valid_q
      && u_alloc.u_pipe.s2_q.is_new) || u_alloc.u_pipe.s2_q.reserve
      == (f_owned[f_s2_cluster] < f_quota[f_s2_cluster]));
  S3Reserve_L :
  assert property (@(posedge clk_i) f_first || !(u_alloc.u_pipe.s3_valid_q
      && u_alloc.u_pipe.s3_q.is_new) || u_alloc.u_pipe.s3_q.reserve
      == (f_owned[s3_cluster] < f_quota[s3_cluster]));
  // Boot read: records not yet read are still free, and the read, decode and
  // classify cycles of one record follow each other
  logic f_booting;
  logic f_unread_free;

  assign f_booting = u_alloc.u_fuse.state_q <= 3'd1;

  // Macro access in progress (recovery aside), and a read just done
  logic f_port_busy;
  logic f_read_done;

  assign f_port_busy = u_alloc.u_fuse.u_port.state_q != 3'd0
      && u_alloc.u_fuse.u_port.state_q != 3'd4;
  assign f_read_done = u_alloc.u_fuse.u_port.done_q && !u_alloc.u_fuse.fuse_req_o.write;

  always_comb begin
    f_unread_free = 1'b1;
    for (int unsigned r = 0; r < FuseRecords; r++) begin
      if ((IndexWidth'(r) >= u_alloc.u_fuse.index_q) && !u_alloc.free[r]) begin
        f_unread_free = 1'b0;
      end
    end
  end

  BootUnreadFree_L :
  assert property (@(posedge clk_i) f_first || !f_booting || f_unread_free);
  BootStart_L :
  assert property (@(posedge clk_i) f_first || u_alloc.u_fuse.state_q != 3'd0
      || (u_alloc.u_fuse.index_q == '0 && !f_port_busy
          && !f_read_done && !u_alloc.u_fuse.decoded_q));
  ReadThenDecode_L :
  assert property (@(posedge clk_i) f_first || !f_read_done
      || (!f_port_busy && !u_alloc.u_fuse.decoded_q));
  DecodeAlone_L :
  assert property (@(posedge clk_i) f_first || !u_alloc.u_fuse.decoded_q || !f_port_busy);
  ReadsWhereAwaited_L :
  assert property (@(posedge clk_i) f_first
      || !(f_read_done || u_alloc.u_fuse.decoded_q
           || f_port_busy && !u_alloc.u_fuse.fuse_req_o.write)
      || u_alloc.u_fuse.state_q == 3'd1 || u_alloc.u_fuse.state_q == 3'd6);
  WritesInBlow_L :
  assert property (@(posedge clk_i) f_first
      || !(f_port_busy && u_alloc.u_fuse.fuse_req_o.write)
      || u_alloc.u_fuse.state_q == 3'd5);
  BootClosed_L :
  assert property (@(posedge clk_i) f_first || !f_booting
      || (u_alloc.u_dist.state_q == 2'd0 && !u_alloc.boot_done));
  ProgramAfterBoot_L :
  assert property (@(posedge clk_i) f_first || u_alloc.u_fuse.state_q <= 3'd2 || u_alloc.boot_done);
  DistAfterRead_L :
  assert property (@(posedge clk_i) f_first || u_alloc.u_dist.state_q == 2'd0
      || u_alloc.u_fuse.state_q >= 3'd2);
  NoWaitingInBoot_L :
  assert property (@(posedge clk_i) f_first || u_alloc.boot_done || u_alloc.waiting == '0);
  EmptyBeforeBoot_L :
  assert property (@(posedge clk_i) f_first || u_alloc.boot_done
      || (u_alloc.pipe_empty && u_alloc.u_settings.state_q == 2'd0));
  CommitAfterBoot_L :
  assert property (@(posedge clk_i) f_first || u_alloc.u_settings.state_q == 2'd0
      || u_alloc.boot_done);
  OwnedCeiling_L :
  assert property (@(posedge clk_i) f_first
      || (f_owned[0] <= OwnedWidth'(RecordCeiling) && f_owned[1] <= OwnedWidth'(RecordCeiling)));
  S2Ceiling_L :
  assert property (@(posedge clk_i) f_first || !(u_alloc.u_pipe.s2_valid_q
      && u_alloc.u_pipe.s2_q.is_new) || u_alloc.u_pipe.s2_q.ceiling
      == (f_owned[f_s2_cluster] >= OwnedWidth'(RecordCeiling)));
  S3GrantUnderCeiling_L :
  assert property (@(posedge clk_i) f_first || !f_s3_grant
      || f_owned[s3_cluster] < OwnedWidth'(RecordCeiling));
  S3GrantTaken_L :
  assert property (@(posedge clk_i) f_first || !f_s3_grant
      || u_alloc.record_state[IndexWidth'(u_alloc.u_pipe.s3_q.answer.value)] == RECORD_OWNED);
  ProgramsWaiting_L :
  assert property (@(posedge clk_i) f_first || u_alloc.u_fuse.state_q < 3'd4
      || u_alloc.record_state[u_alloc.u_fuse.index_q] == RECORD_PENDING);
  S3ReserveGranted_L :
  assert property (@(posedge clk_i) f_first || relocated_q || !(u_alloc.u_pipe.s3_valid_q
      && u_alloc.u_pipe.s3_q.is_new && u_alloc.u_pipe.s3_q.reserve)
      || u_alloc.u_pipe.s3_q.answer.grant);
`endif

`ifdef ALLOC_FV_ANSWER_LEMMAS
  // --------------------------------------------------------------------------
  // Strengthening invariants for the induction proof of the answers
  // --------------------------------------------------------------------------

  // Per cluster, the allocator's table holds the last tag it answered as new
  // (one behind the cache, or equal while that answer is on its way) and the
  // answer it gave. Every request and answer in flight carries the cache's
  // current tag or the one before it, with the contents that the cache
  // expects, and there are never more in flight than copies sent.
  localparam int unsigned InFlightWidth = 3;

  logic [Clusters-1:0][TagWidth-1:0] f_last_tag;
  logic [Clusters-1:0] f_answered;
  hw_alloc_pkg::answer_t [Clusters-1:0] f_stored;
  logic [Clusters-1:0][TagWidth-1:0] f_seq_before;
  logic [Clusters-1:0] f_waiting;
  logic f_boot_reading;
  hw_alloc_pkg::stage_t f_s2;
  hw_alloc_pkg::stage_t f_s3;
  logic [0:0] f_s1_cluster;
  logic [TagWidth-1:0] f_s1_tag;
  repair_t f_s1_repair;
  logic f_s1_request;

  assign f_last_tag     = u_alloc.u_pipe.last_tag_q;
  assign f_answered     = u_alloc.u_pipe.answered_q;
  assign f_stored       = u_alloc.u_pipe.stored_q;
  assign f_boot_reading = u_alloc.u_fuse.state_q <= 3'd1;
  assign f_s2           = u_alloc.u_pipe.s2_q;
  assign f_s3           = u_alloc.u_pipe.s3_q;
  assign f_s1_cluster   = u_alloc.u_pipe.cluster;
  assign f_s1_tag       = u_alloc.u_pipe.head.tag;
  assign f_s1_repair    = u_alloc.u_pipe.fields.repair;
  assign f_s1_request   = u_alloc.u_pipe.s1_valid_q && u_alloc.u_pipe.well_formed;

  // The table is one behind the cache, or level with it while the new answer
  // is on its way, and then its record is neither held nor free
  logic [Clusters-1:0] f_table_tag;
  logic [Clusters-1:0] f_table_previous;
  logic [Clusters-1:0] f_table_waiting;

  for (genvar c = 0; c < Clusters; c++) begin : gen_answer_state
    assign f_seq_before[c] = seq_q[c] - 8'd1;
    assign f_waiting[c] = f_answered[c] && (f_last_tag[c] == seq_q[c]);
    assign f_table_tag[c] = (f_last_tag[c] == f_seq_before[c]) || f_waiting[c] && outstanding_q[c];
    assign f_table_previous[c] = !(f_answered[c] && (f_last_tag[c] == f_seq_before[c]))
        || previous_valid_q[c] && (f_stored[c] == {previous_grant_q[c], previous_value_q[c]});
    assign f_table_waiting[c] = !(f_waiting[c] && f_stored[c].grant)
        || !holds_q[c][IndexWidth'(f_stored[c].value)]
           && !u_alloc.free[IndexWidth'(f_stored[c].value)];
  end

  // RSP queue, oldest entry first
  logic [1:0] f_slot_valid;
  head_t [1:0] f_slot_head;
  logic [1:0] f_slot_answer;
  logic [1:0] f_slot_ok;
  logic [1:0] f_slot_current;
  logic [1:0] f_slot_previous;
  logic [1:0][0:0] f_slot_cluster;

  always_comb begin
    for (int unsigned i = 0; i < 2; i++) begin
      head_t h;
      spare_grant_fields_t f;
      logic [0:0] c;
      logic g;
      h = head_t'(u_alloc.u_rsp_queue.mem_q[u_alloc.u_rsp_queue.rd_ptr_q ^ 1'(i)]);
      f = spare_grant_fields_t'(h.fields);
      c = h.dst.x[0];
      g = h.mtype == MSG_SPARE_GRANT;
      f_slot_valid[i]    = u_alloc.u_rsp_queue.count_q > 2'(i);
      f_slot_head[i]     = h;
      f_slot_cluster[i]  = c;
      f_slot_answer[i]   = f_slot_valid[i] && (g || (h.mtype == MSG_SPARE_REFUSE));
      f_slot_current[i]  = f_slot_answer[i] && (h.tag == seq_q[c]);
      f_slot_previous[i] = f_slot_answer[i] && (h.tag == f_seq_before[c]);
      f_slot_ok[i]       = 1'b1;
      if (f_slot_answer[i]) begin
        f_slot_ok[i] = u_alloc.boot_done
            && ((h.tag == seq_q[c]) && outstanding_q[c] && f_waiting[c]
                && (g == f_stored[c].grant) && (f.record == f_stored[c].value)
                && (f.repair == repair_q[c])
             || (h.tag == f_seq_before[c]) && previous_valid_q[c]
                && (g == previous_grant_q[c]) && (f.record == previous_value_q[c])
                && (f.repair == previous_repair_q[c]));
      end
      if (f_slot_valid[i] && (h.mtype == MSG_BOOT_RECORD)) begin
        f_slot_ok[i] = !u_alloc.boot_done && !u_alloc.free[IndexWidth'(f.record)];
      end
    end
  end

  // Requests and answers in flight per cluster, with the current tag and the
  // one before it
  logic [Clusters-1:0][InFlightWidth-1:0] f_current_count;
  logic [Clusters-1:0][InFlightWidth-1:0] f_previous_count;

  always_comb begin
    for (int unsigned c = 0; c < Clusters; c++) begin
      f_current_count[c]  = '0;
      f_previous_count[c] = '0;
      if (f_s1_request && (f_s1_cluster == 1'(c))) begin
        f_current_count[c]  = f_current_count[c] + InFlightWidth'(f_s1_tag == seq_q[c]);
        f_previous_count[c] = f_previous_count[c] + InFlightWidth'(f_s1_tag == f_seq_before[c]);
      end
      if (u_alloc.u_pipe.s2_valid_q && (f_s2.cluster == ClusterWidth'(c))) begin
        f_current_count[c]  = f_current_count[c] + InFlightWidth'(f_s2.tag == seq_q[c]);
        f_previous_count[c] = f_previous_count[c] + InFlightWidth'(f_s2.tag == f_seq_before[c]);
      end
      if (u_alloc.u_pipe.s3_valid_q && (f_s3.cluster == ClusterWidth'(c))) begin
        f_current_count[c]  = f_current_count[c] + InFlightWidth'(f_s3.tag == seq_q[c]);
        f_previous_count[c] = f_previous_count[c] + InFlightWidth'(f_s3.tag == f_seq_before[c]);
      end
      for (int unsigned i = 0; i < 2; i++) begin
        if (f_slot_cluster[i] == 1'(c)) begin
          f_current_count[c]  = f_current_count[c] + InFlightWidth'(f_slot_current[i]);
          f_previous_count[c] = f_previous_count[c] + InFlightWidth'(f_slot_previous[i]);
        end
      end
    end
  end

  // A stage's request against the cache and the table
  function automatic logic stage_ok(hw_alloc_pkg::stage_t st, logic [TagWidth-1:0] seq,
                                    logic outstanding, repair_t repair, repair_t previous_repair,
                                    logic [TagWidth-1:0] last_tag, logic answered,
                                    hw_alloc_pkg::answer_t stored);
    logic ok;
    ok = (st.cluster < 4'd2) && (st.x == CoordWidth'(st.cluster)) && (st.y == '0);
    if (st.is_new) begin
      ok = ok && (st.tag == seq) && outstanding && (last_tag == seq - 8'd1) && (st.repair == repair);
    end else begin
      ok = ok && answered && (st.tag == last_tag) && (st.answer == stored)
          && ((st.tag != seq) || outstanding && (st.repair == repair))
          && ((st.tag != seq - 8'd1) || (st.repair == previous_repair));
    end
    return ok;
  endfunction

  // An answer value: a record of the build, or a reason
  function automatic logic value_ok(hw_alloc_pkg::answer_t answer);
    return answer.grant ? (answer.value < RecordWidth'(FuseRecords)) : (answer.value < 7'd8);
  endfunction

  logic f_s2_ok;
  logic f_s3_ok;
  logic f_s3_grant_fresh;

  assign f_s2_ok = !u_alloc.u_pipe.s2_valid_q || stage_ok(
      f_s2, seq_q[f_s2.cluster[0]], outstanding_q[f_s2.cluster[0]], repair_q[f_s2.cluster[0]],
      previous_repair_q[f_s2.cluster[0]], f_last_tag[f_s2.cluster[0]],
      f_answered[f_s2.cluster[0]], f_stored[f_s2.cluster[0]]);
  assign f_s3_ok = !u_alloc.u_pipe.s3_valid_q || stage_ok(
      f_s3, seq_q[f_s3.cluster[0]], outstanding_q[f_s3.cluster[0]], repair_q[f_s3.cluster[0]],
      previous_repair_q[f_s3.cluster[0]], f_last_tag[f_s3.cluster[0]],
      f_answered[f_s3.cluster[0]], f_stored[f_s3.cluster[0]]) && value_ok(f_s3.answer);
  assign f_s3_grant_fresh = !(u_alloc.u_pipe.s3_valid_q && f_s3.is_new && f_s3.answer.grant)
      || !holds_q[f_s3.cluster[0]][IndexWidth'(f_s3.answer.value)];

  // Cache
  OwedOutstanding_L :
  assert property (@(posedge clk_i) f_first
      || (outstanding_q[0] == (owed_q[0] != '0)) && (outstanding_q[1] == (owed_q[1] != '0)));
  OwedCopies_L :
  assert property (@(posedge clk_i) f_first
      || (owed_q[0] <= copies_q[0]) && (copies_q[0] <= 3'd3)
         && (owed_q[1] <= copies_q[1]) && (copies_q[1] <= 3'd3));
  // Copies of the previous request are those owed at its answer, at most
  // two, and those sent since
  PreviousOwed_L :
  assert property (@(posedge clk_i) f_first
      || (4'(previous_owed_q[0]) + 4'(owed_q[0]) <= 4'(copies_q[0]) + 4'd2)
         && (4'(previous_owed_q[1]) + 4'(owed_q[1]) <= 4'(copies_q[1]) + 4'd2));
  HeldTaken_L :
  assert property (@(posedge clk_i) f_first
      || ((holds_q[0] | holds_q[1]) & u_alloc.free) == '0);
  NothingBeforeBoot_L :
  assert property (@(posedge clk_i) f_first || u_alloc.boot_done
      || (f_answered == '0) && (outstanding_q == '0));
  NothingHeldInBoot_L :
  assert property (@(posedge clk_i) f_first || !f_boot_reading
      || (holds_q == '0) && (u_alloc.u_rsp_queue.count_q == '0));

  // Table
  TableTag_L :
  assert property (@(posedge clk_i) f_first || &f_table_tag);
  TablePrevious_L :
  assert property (@(posedge clk_i) f_first || &f_table_previous);
  TableWaiting_L :
  assert property (@(posedge clk_i) f_first || &f_table_waiting);
  TableValue_L :
  assert property (@(posedge clk_i) f_first || value_ok(f_stored[0]) && value_ok(f_stored[1]));

  // Pipeline
  // A request waiting in S1 was sent at most two behind, and only one
  // answer can be taken while it waits
  logic [TagWidth-1:0] f_s1_behind;
  logic f_s1_new_ahead;

  assign f_s1_behind = seq_q[f_s1_cluster] - f_s1_tag;
  assign f_s1_new_ahead = u_alloc.u_pipe.s2_valid_q && f_s2.is_new
      && (f_s2.cluster[0] == f_s1_cluster)
      || u_alloc.u_pipe.s3_valid_q && f_s3.is_new && (f_s3.cluster[0] == f_s1_cluster);

  S1Request_L :
  assert property (@(posedge clk_i) f_first || !f_s1_request
      || ((f_s1_behind <= 8'd2)
          || (f_s1_behind == 8'd3) && !f_waiting[f_s1_cluster] && !f_s1_new_ahead)
         && ((f_s1_tag != seq_q[f_s1_cluster])
             || outstanding_q[f_s1_cluster] && (f_s1_repair == repair_q[f_s1_cluster]))
         && ((f_s1_tag != f_seq_before[f_s1_cluster]) || !previous_valid_q[f_s1_cluster]
             || (f_s1_repair == previous_repair_q[f_s1_cluster])));
  S2Request_L :
  assert property (@(posedge clk_i) f_first || f_s2_ok);
  S3Request_L :
  assert property (@(posedge clk_i) f_first || f_s3_ok && f_s3_grant_fresh);

  // RSP queue
  QueueShape_L :
  assert property (@(posedge clk_i) f_first || (u_alloc.u_rsp_queue.count_q <= 2'd2)
      && (u_alloc.u_rsp_queue.wr_ptr_q
          == (u_alloc.u_rsp_queue.rd_ptr_q ^ u_alloc.u_rsp_queue.count_q[0])));
  QueueAnswers_L :
  assert property (@(posedge clk_i) f_first || f_slot_ok == 2'b11);
  QueueOrder_L :
  assert property (@(posedge clk_i) f_first
      || !(f_slot_current[0] && f_slot_previous[1] && f_slot_cluster[0] == f_slot_cluster[1]));
  QueueMarkersLast_L :
  assert property (@(posedge clk_i) f_first
      || !(u_alloc.u_dist.state_q == 2'd2 && u_alloc.u_dist.cluster_q == 1'b1)
      || !f_slot_valid[0]
      || f_slot_head[u_alloc.u_rsp_queue.count_q == 2'd2].mtype == MSG_BOOT_END);
  DistStart_L :
  assert property (@(posedge clk_i) f_first || (u_alloc.u_dist.state_q >= 2'd2)
      || (u_alloc.u_dist.cluster_q == '0)
         && (u_alloc.u_dist.state_q != 2'd0 || u_alloc.u_rsp_queue.count_q == '0));
  DistOwned_L :
  assert property (@(posedge clk_i) f_first || ((u_alloc.u_dist.state_q == 2'd1)
      ? (u_alloc.u_dist.unsent_q & ~u_alloc.owned_records) == '0 : u_alloc.u_dist.unsent_q == '0));

  // In flight against copies sent
  InFlight_L :
  assert property (@(posedge clk_i) f_first
      || (f_current_count[0] <= owed_q[0]) && (f_previous_count[0] <= previous_owed_q[0])
         && (f_current_count[1] <= owed_q[1]) && (f_previous_count[1] <= previous_owed_q[1]));
`endif

`ifdef ALLOC_FV_OWNERSHIP_LEMMAS
  // --------------------------------------------------------------------------
  // Strengthening invariants for the induction proof of ownership and boot
  // --------------------------------------------------------------------------

  // Every record on its way to a cache, as a boot record not yet sent or
  // queued, a waiting grant or a new grant in S3, is held by no cache, and
  // no two of them name one record. Until the boot ends, the owned count of
  // each cluster is its boot records taken, queued and still to be sent.
  localparam int unsigned BootSumWidth = RecordWidth + 1;

  logic [FuseRecords-1:0] f_held;
  logic [FuseRecords-1:0] f_shadow_blank;
  logic [FuseRecords-1:0] f_owner_known;

  for (genvar r = 0; r < FuseRecords; r++) begin : gen_record_shadow
    assign f_shadow_blank[r] = u_alloc.shadow[r] == '0;
    assign f_owner_known[r]  = u_alloc.shadow[r].owner < 4'd2;
  end

  logic [1:0] f_slot_boot_record;
  logic [1:0] f_slot_boot_end;
  logic [1:0][IndexWidth-1:0] f_slot_record;
  logic [1:0] f_slot_fresh;
  logic [Clusters-1:0] f_waiting_grant;
  logic [Clusters-1:0][IndexWidth-1:0] f_waiting_record;
  logic [Clusters-1:0] f_waiting_written;
  logic f_s3_new_grant;
  logic [IndexWidth-1:0] f_s3_record;
  logic [Clusters-1:0][BootSumWidth-1:0] f_boot_sum;
  logic [Clusters-1:0][BootSumWidth-1:0] f_owned_boot;
  logic [1:0] f_slot_end_ok;

  assign f_held = holds_q[0] | holds_q[1];
  assign f_s3_new_grant = u_alloc.u_pipe.s3_valid_q && f_s3.is_new && f_s3.answer.grant;
  assign f_s3_record = IndexWidth'(f_s3.answer.value);

  for (genvar c = 0; c < Clusters; c++) begin : gen_waiting
    assign f_waiting_grant[c] = f_waiting[c] && f_stored[c].grant;
    assign f_waiting_record[c] = IndexWidth'(f_stored[c].value);
    assign f_waiting_written[c] = (u_alloc.record_state[f_waiting_record[c]] == RECORD_LOST)
        || (u_alloc.shadow[f_waiting_record[c]].valid == 3'b111);
  end

  always_comb begin
    for (int unsigned i = 0; i < 2; i++) begin
      f_slot_boot_record[i] = f_slot_valid[i] && (f_slot_head[i].mtype == MSG_BOOT_RECORD);
      f_slot_boot_end[i]    = f_slot_valid[i] && (f_slot_head[i].mtype == MSG_BOOT_END);
      f_slot_record[i]      = IndexWidth'(spare_grant_fields_t'(f_slot_head[i].fields).record);
      f_slot_fresh[i]       = !f_slot_boot_record[i]
          || !f_held[f_slot_record[i]] && !u_alloc.u_dist.unsent_q[f_slot_record[i]];
    end
    for (int unsigned c = 0; c < Clusters; c++) begin
      f_boot_sum[c]   = BootSumWidth'(boot_count_q[c]);
      f_owned_boot[c] = '0;
      for (int unsigned i = 0; i < 2; i++) begin
        f_boot_sum[c] = f_boot_sum[c]
            + BootSumWidth'(f_slot_boot_record[i] && (f_slot_cluster[i] == 1'(c)));
      end
      for (int unsigned r = 0; r < FuseRecords; r++) begin
        f_boot_sum[c] = f_boot_sum[c] + BootSumWidth'(u_alloc.u_dist.unsent_q[r]
            && (u_alloc.shadow[r].owner[0] == 1'(c)));
        f_owned_boot[c] = f_owned_boot[c] + BootSumWidth'(u_alloc.owned_records[r]
            && (u_alloc.shadow[r].owner[0] == 1'(c)));
      end
    end
    // A marker counts the boot records taken before it
    for (int unsigned i = 0; i < 2; i++) begin
      logic [0:0] c;
      logic [BootSumWidth-1:0] ahead;
      c = f_slot_cluster[i];
      ahead = BootSumWidth'(boot_count_q[c])
          + BootSumWidth'((i == 1) && f_slot_boot_record[0] && (f_slot_cluster[0] == c));
      f_slot_end_ok[i] = !f_slot_boot_end[i] || (u_alloc.u_dist.state_q >= 2'd2)
          && (BootSumWidth'(spare_grant_fields_t'(f_slot_head[i].fields).record) == ahead);
    end
  end

  OwnersApart_L :
  assert property (@(posedge clk_i) f_first || (holds_q[0] & holds_q[1]) == '0);
  UnsentFresh_L :
  assert property (@(posedge clk_i) f_first || (u_alloc.u_dist.unsent_q & f_held) == '0);
  QueuedBootFresh_L :
  assert property (@(posedge clk_i) f_first || (f_slot_fresh == 2'b11)
      && !(f_slot_boot_record == 2'b11 && f_slot_record[0] == f_slot_record[1]));
  WaitingFresh_L :
  assert property (@(posedge clk_i) f_first
      || (!f_waiting_grant[0] || !f_held[f_waiting_record[0]] && f_waiting_written[0])
         && (!f_waiting_grant[1] || !f_held[f_waiting_record[1]] && f_waiting_written[1])
         && !(f_waiting_grant == 2'b11 && f_waiting_record[0] == f_waiting_record[1]));
  S3GrantFresh_L :
  assert property (@(posedge clk_i) f_first || !f_s3_new_grant
      || !f_held[f_s3_record] && (u_alloc.shadow[f_s3_record] == '0));
  RelocationTaken_L :
  assert property (@(posedge clk_i) f_first || !u_alloc.u_store.reloc_valid_q
      || ((u_alloc.u_store.reloc_onehot_q & u_alloc.free) == '0)
         && (!f_s3_new_grant || !u_alloc.u_store.reloc_onehot_q[f_s3_record]));
  OwnerKnown_L :
  assert property (@(posedge clk_i) f_first
      || (((u_alloc.owned_records | u_alloc.waiting) & ~f_owner_known) == '0)
         && (u_alloc.u_fuse.state_q < 3'd5 || u_alloc.u_fuse.target_q.owner < 4'd2)
         && (!u_alloc.u_store.reloc_valid_q || u_alloc.u_store.reloc_record_q.owner < 4'd2));
  FreeBlank_L :
  assert property (@(posedge clk_i) f_first || (u_alloc.free & ~f_shadow_blank) == '0);
  MarkersAfterRecords_L :
  assert property (@(posedge clk_i) f_first
      || !(f_slot_boot_end[0] && f_slot_boot_record[1])
         && ((boot_ended_q == '0) || (u_alloc.u_dist.state_q >= 2'd2)
             && (f_slot_boot_record == '0)));
  BootSum_L :
  assert property (@(posedge clk_i) f_first || u_alloc.boot_done || u_alloc.u_dist.state_q == 2'd0
      || (f_boot_sum[0] == BootSumWidth'(u_alloc.owned[0]))
         && (f_boot_sum[1] == BootSumWidth'(u_alloc.owned[1])));
  BootOwned_L :
  assert property (@(posedge clk_i) f_first || u_alloc.u_dist.state_q != 2'd0
      || (boot_count_q == '0) && (holds_q == '0)
         && (f_owned_boot[0] == BootSumWidth'(u_alloc.owned[0]))
         && (f_owned_boot[1] == BootSumWidth'(u_alloc.owned[1])));
  MarkerCount_L :
  assert property (@(posedge clk_i) f_first || f_slot_end_ok == 2'b11);
`endif

`ifdef ALLOC_FV_ANSWER_COVERS
  // Reachability of the answers: a grant, a refusal, a repeat for a copy
  // sent after the answer was taken, and a repeated grant for a copy that
  // crossed it
  Granted_C :
  cover property (@(posedge clk_i) !f_first && accepted && is_grant);
  Refused_C :
  cover property (@(posedge clk_i) !f_first && accepted && !is_grant);
  RetryAnswered_C :
  cover property (@(posedge clk_i) !f_first && repeated && crossing_q[rsp_cluster] == '0);
  RetryCrossed_C :
  cover property (@(posedge clk_i) !f_first && repeated && is_grant
      && crossing_q[rsp_cluster] != '0);
`else
  // Reachability of a pool refusal and of a relocation
  RefusedPool_C :
  cover property (@(posedge clk_i) !f_first && accepted && !is_grant
      && rsp_fields.record[2:0] == 3'(REFUSE_POOL));
  Relocated_C :
  cover property (@(posedge clk_i) !f_first && u_alloc.relocate_ack && u_alloc.relocate_found);
`endif
`endif

endmodule
