// ============================================================================
// hw_alloc_pipe.sv  Request pipeline: classify, allocate, commit
// ============================================================================

module hw_alloc_pipe
  import hw_pkg::*;
  import hw_reg_pkg::*;
  import hw_alloc_pkg::*;
#(
    parameter  int unsigned MeshX        = 2,
    parameter  int unsigned MeshY        = 2,
    parameter  int unsigned FuseRecords  = 32,
    parameter  int unsigned Clusters     = MeshX * MeshY,
    localparam int unsigned IndexWidth   = $clog2(FuseRecords),
    localparam int unsigned ClusterIndex = (Clusters > 1) ? $clog2(Clusters) : 1
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // REQ packets while open
    input  logic                                            open_i,
    input  logic                                            req_valid_i,
    output logic                                            req_ready_o,
    input  pkt_flit_t                                       req_flit_i,
    // Answers to RSP queue
    output logic                                            answer_valid_o,
    input  logic                                            answer_ready_i,
    output logic         [PayloadWidth-1:0]                 answer_o,
    // Boot-read owned records
    input  logic                                            boot_own_i,
    input  logic         [ClusterWidth-1:0]                 boot_owner_i,
    output logic         [    Clusters-1:0][OwnedWidth-1:0] owned_o,
    // Active setting
    input  logic         [    Clusters-1:0][OwnedWidth-1:0] quota_i,
    input  logic         [    Clusters-1:0][OwnedWidth-1:0] cap_i,
    input  logic                                            unused_load_i,
    input  logic         [    SumWidth-1:0]                 unused_value_i,
    // Free records and take
    input  logic         [ FuseRecords-1:0]                 free_i,
    input  logic         [  CountWidth-1:0]                 free_count_i,
    output logic                                            take_valid_o,
    output logic         [ FuseRecords-1:0]                 take_onehot_o,
    output logic                                            take_relocate_o,
    output logic                                            take_request_o,
    // Failed record relocation
    input  logic                                            relocate_req_i,
    input  logic                                            relocate_block_i,
    output logic                                            relocate_ack_o,
    output logic                                            relocate_found_o,
    // Granted record to shadow
    output logic                                            grant_write_o,
    output logic         [  IndexWidth-1:0]                 grant_index_o,
    output fuse_record_t                                    grant_record_o,
    // State and events
    output logic                                            empty_o,
    output logic                                            protocol_error_o,
    output logic                                            stale_o,
    output logic                                            no_record_o,
    output logic                                            reserve_low_o
);

  `include "hw_assert.svh"

  // Per-cluster table, S1 and S3
  logic    [Clusters-1:0][  TagWidth-1:0] last_tag_q;
  logic    [Clusters-1:0]                 answered_q;
  answer_t [Clusters-1:0]                 stored_q;
  logic    [Clusters-1:0][OwnedWidth-1:0] owned_q;

  // Pool counter in S2
  logic    [SumWidth-1:0]                 unused_total_q;

  logic s1_valid_q, s2_valid_q, s3_valid_q;
  pkt_flit_t s1_flit_q;
  stage_t s2_q, s3_q;

  // ==========================================================================
  // S1 classify
  // ==========================================================================

  head_t head;
  spare_req_fields_t fields;
  logic [ClusterWidth-1:0] source;
  logic [ClusterIndex-1:0] cluster;
  logic well_formed;
  logic hazard;
  logic is_new;
  logic is_duplicate;
  logic s1_go;
  logic s1_drop_malformed;
  logic s1_drop_stale;
  logic s1_free;
  logic s2_free;
  logic s2_leaves;
  logic s3_leaves;
  stage_t s1_stage;

  assign head = head_t'(s1_flit_q.payload);
  assign fields = spare_req_fields_t'(head.fields);
  assign source = cluster_of(head.src.x, head.src.y, MeshX);
  assign cluster = ClusterIndex'(source);

  // The cluster is taken from the source endpoint, and the field must agree.
  assign well_formed = s1_flit_q.head && s1_flit_q.tail && (head.mtype == MSG_SPARE_REQ)
      && (head.len == LengthWidth'(1)) && (head.src.port == EP_CLUSTER)
      && ((CoordWidth + 1)'(head.src.x) < (CoordWidth + 1)'(MeshX))
      && ((CoordWidth + 1)'(head.src.y) < (CoordWidth + 1)'(MeshY))
      && (fields.cluster == source);

  // S3 writes the table, so a request waits while its cluster is further on.
  assign hazard = (s2_valid_q && (s2_q.cluster == source))
      || (s3_valid_q && (s3_q.cluster == source));

  assign is_new = (head.tag == last_tag_q[cluster] + 1'b1);
  assign is_duplicate = (head.tag == last_tag_q[cluster]) && answered_q[cluster];

  assign s1_drop_malformed = s1_valid_q && !well_formed;
  assign s1_drop_stale = s1_valid_q && well_formed && !hazard && !is_new && !is_duplicate;
  assign s1_go = s1_valid_q && well_formed && !hazard && (is_new || is_duplicate) && s2_free;
  assign s1_free = !s1_valid_q || s1_go || s1_drop_malformed || s1_drop_stale;

  assign req_ready_o = open_i && s1_free;

  // Reserve, ceiling and cap
  always_comb begin
    s1_stage = '0;
    s1_stage.cluster = source;
    s1_stage.x = head.src.x;
    s1_stage.y = head.src.y;
    s1_stage.tag = head.tag;
    s1_stage.repair = fields.repair;
    s1_stage.is_new = is_new;
    s1_stage.reserve = owned_q[cluster] < quota_i[cluster];
    s1_stage.ceiling = owned_q[cluster] >= OwnedWidth'(RecordCeiling);
    s1_stage.cap_hit = (OwnedWidth + 1)'(owned_q[cluster])
        >= (OwnedWidth + 1)'(quota_i[cluster]) + (OwnedWidth + 1)'(cap_i[cluster]);
    s1_stage.answer = stored_q[cluster];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_flit_q  <= '0;
    end else begin
      if (s1_free) begin
        s1_valid_q <= req_valid_i && req_ready_o;
      end
      if (req_valid_i && req_ready_o) begin
        s1_flit_q <= req_flit_i;
      end
    end
  end

  // Unchecked head fields
  logic unused_head;
  assign unused_head      = ^{head.dst, head.la_port, fields.zero};

  assign protocol_error_o = s1_drop_malformed;
  assign stale_o          = s1_drop_stale;

  // ==========================================================================
  // S2 allocate
  // ==========================================================================

  logic found;
  logic [FuseRecords-1:0] first_free;
  logic [IndexWidth-1:0] first_index;
  logic pool_open;
  logic wants_record;
  logic grant;
  refuse_reason_e reason;
  logic take_grant;
  stage_t s2_out;

  hw_alloc_find #(
      .Width(FuseRecords)
  ) u_find (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .vector_i(free_i),
      .found_o (found),
      .onehot_o(first_free),
      .index_o (first_index)
  );

  // Pool check and find-first
  assign pool_open = (SumWidth + 1)'(free_count_i) > (SumWidth + 1)'(unused_total_q);
  assign wants_record = s2_q.reserve || (!s2_q.ceiling && !s2_q.cap_hit && pool_open);
  assign grant = wants_record && found;

  always_comb begin
    if (wants_record) begin
      reason = REFUSE_NO_RECORD;
    end else if (s2_q.ceiling) begin
      reason = REFUSE_CEILING;
    end else if (s2_q.cap_hit) begin
      reason = REFUSE_CAP;
    end else begin
      reason = REFUSE_POOL;
    end
  end

  always_comb begin
    s2_out = s2_q;
    if (s2_q.is_new) begin
      s2_out.answer.grant = grant;
      s2_out.answer.value = grant ? AnswerValueWidth'(first_index) : AnswerValueWidth'(reason);
    end
  end

  assign s2_free = !s2_valid_q || s2_leaves;
  assign s2_leaves = s2_valid_q && (!s3_valid_q || s3_leaves);
  assign take_grant = s2_leaves && s2_q.is_new && grant;

  // A relocation uses the find-first only in a cycle without a new request in S2.
  assign relocate_ack_o = relocate_req_i && !relocate_block_i && !(s2_valid_q && s2_q.is_new);
  assign relocate_found_o = found;

  assign take_valid_o = take_grant || (relocate_ack_o && found);

  // The same take without the find-first feeds the record counts. A record is
  // free exactly when the free count is not zero, and the find-first is the
  // long path into the counters.
  assign take_request_o = (s2_leaves && s2_q.is_new && wants_record) || relocate_ack_o;
  assign take_onehot_o = first_free;
  assign take_relocate_o = !take_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q     <= 1'b0;
      s2_q           <= '0;
      unused_total_q <= '0;
    end else begin
      if (s2_free) begin
        s2_valid_q <= s1_go;
      end
      if (s1_go) begin
        s2_q <= s1_stage;
      end
      if (unused_load_i) begin
        unused_total_q <= unused_value_i;
      end else if (take_grant && s2_q.reserve) begin
        unused_total_q <= unused_total_q - 1'b1;
      end
    end
  end

  assign no_record_o   = s2_leaves && s2_q.is_new && wants_record && !found;
  assign reserve_low_o = (SumWidth + 1)'(free_count_i) < (SumWidth + 1)'(unused_total_q);

  // ==========================================================================
  // S3 commit
  // ==========================================================================

  logic [ClusterIndex-1:0] s3_cluster;
  logic [ClusterIndex-1:0] boot_cluster;
  logic s3_writes;
  fuse_record_t granted;
  head_t answer_head;
  spare_grant_fields_t grant_fields;
  spare_refuse_fields_t refuse_fields;

  assign s3_cluster = ClusterIndex'(s3_q.cluster);
  assign boot_cluster = ClusterIndex'(boot_owner_i);
  assign s3_leaves = s3_valid_q && answer_ready_i;
  assign s3_writes = s3_leaves && s3_q.is_new;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_q       <= '0;
    end else begin
      if (!s3_valid_q || s3_leaves) begin
        s3_valid_q <= s2_leaves;
      end
      if (s2_leaves) begin
        s3_q <= s2_out;
      end
    end
  end

  // Per-cluster table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_tag_q <= {Clusters{ResetTag}};
      answered_q <= '0;
      stored_q   <= '0;
      owned_q    <= '0;
    end else begin
      if (s3_writes) begin
        last_tag_q[s3_cluster] <= s3_q.tag;
        answered_q[s3_cluster] <= 1'b1;
        stored_q[s3_cluster]   <= s3_q.answer;
      end
      if (s3_writes && s3_q.answer.grant) begin
        owned_q[s3_cluster] <= owned_q[s3_cluster] + 1'b1;
      end
      if (boot_own_i) begin
        owned_q[boot_cluster] <= owned_q[boot_cluster] + 1'b1;
      end
    end
  end

  assign owned_o = owned_q;

  // Granted record with check
  fuse_record_t grant_data;

  always_comb begin
    grant_data        = '0;
    grant_data.valid  = ValidMarker;
    grant_data.owner  = s3_q.cluster;
    grant_data.repair = s3_q.repair;
  end

  hw_secded_enc u_encode (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(grant_data[RecordDataWidth-1:0]),
      .code_o(granted)
  );

  // Ceiling and cap are spent in S2, and the owner and cluster of the build are
  // narrower than their fields.
  logic unused_s3;
  assign unused_s3 = ^{s3_q.ceiling, s3_q.cap_hit, grant_data.check, boot_owner_i};

  assign grant_write_o = s3_writes && s3_q.answer.grant;
  assign grant_index_o = IndexWidth'(s3_q.answer.value);
  assign grant_record_o = granted;

  // Answer echoes request repair
  always_comb begin
    grant_fields = '0;
    grant_fields.record = s3_q.answer.value;
    grant_fields.cluster = s3_q.cluster;
    grant_fields.repair = s3_q.repair;
    refuse_fields = '0;
    refuse_fields.reason = refuse_reason_e'(s3_q.answer.value[2:0]);
    refuse_fields.cluster = s3_q.cluster;
    refuse_fields.repair = s3_q.repair;
    answer_head = rsp_head(
      '{x: s3_q.x, y: s3_q.y, port: EP_CLUSTER},
      s3_q.answer.grant ? MSG_SPARE_GRANT : MSG_SPARE_REFUSE,
      s3_q.tag,
      s3_q.answer.grant ? FieldsWidth'(grant_fields) : FieldsWidth'(refuse_fields)
    );
  end

  assign answer_valid_o = s3_valid_q;
  assign answer_o       = PayloadWidth'(answer_head);
  assign empty_o        = !s1_valid_q && !s2_valid_q && !s3_valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Operands are passed in so that the assertion samples them.
  function automatic logic [SumWidth-1:0] unused_sum(logic [Clusters-1:0][OwnedWidth-1:0] owned,
                                                     logic [Clusters-1:0][OwnedWidth-1:0] quota);
    logic [SumWidth-1:0] sum;
    sum = '0;
    for (int unsigned c = 0; c < Clusters; c++) begin
      if (owned[c] < quota[c]) begin
        sum = sum + SumWidth'(quota[c] - owned[c]);
      end
    end
    return sum;
  endfunction

  logic s3_reserve_grant;
  assign s3_reserve_grant = s3_valid_q && s3_q.is_new && s3_q.reserve && s3_q.answer.grant;

  `HW_ASSERT_HANDSHAKE(PipeAnswerHandshake_A, answer_valid_o, answer_ready_i, answer_o)
  `HW_ASSERT(PipeIntakeOnlyOpen_A, req_valid_i && req_ready_o |-> open_i)
  `HW_ASSERT(PipeOneRequestPerCluster_A, s2_valid_q && s3_valid_q |-> s2_q.cluster != s3_q.cluster)
  `HW_ASSERT(PipeGrantTakesFree_A, take_grant |-> free_i[first_index])
  // Inside its quota a cluster is refused only when no record is free, which
  // needs a record lost after boot.
  `HW_ASSERT(
      PipeNeverRefusedInQuota_A,
      s2_leaves && s2_q.is_new && !grant |-> !found || owned_q[ClusterIndex'(s2_q.cluster)] >= quota_i[ClusterIndex'(s2_q.cluster)])
  `HW_ASSERT(PipeNewInOrder_A,
             s3_valid_q && s3_q.is_new |-> s3_q.tag == last_tag_q[s3_cluster] + 1'b1)
  `HW_ASSERT(
      PipeDuplicateStored_A,
      s3_valid_q && !s3_q.is_new |-> s3_q.tag == last_tag_q[s3_cluster] && answered_q[s3_cluster] && s3_q.answer == stored_q[s3_cluster])
  `HW_ASSERT(PipeUnusedTracks_A, unused_total_q + SumWidth'(s3_reserve_grant) == unused_sum(
             owned_q, quota_i))
  `HW_ASSERT(PipeCeiling_A,
             s3_writes && s3_q.answer.grant |-> owned_q[s3_cluster] < OwnedWidth'(RecordCeiling))
  `HW_ASSERT(PipeRelocateAlone_A, relocate_ack_o && found |-> !take_grant)
  `HW_ASSERT(PipeTakeCounted_A, take_valid_o == (take_request_o && (free_count_i != '0)))
  `HW_ASSERT(PipeBootAlone_A, boot_own_i |-> empty_o)
  `HW_ASSERT(PipeClusterKnown_A,
             s2_valid_q |-> (ClusterWidth + 1)'(s2_q.cluster) < (ClusterWidth + 1)'(Clusters))

endmodule
