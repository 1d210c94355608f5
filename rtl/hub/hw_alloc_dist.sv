// ============================================================================
// hw_alloc_dist.sv  Boot distribution of owned records and markers
// ============================================================================

module hw_alloc_dist
  import hw_pkg::*;
  import hw_alloc_pkg::*;
#(
    parameter  int unsigned MeshX        = 2,
    parameter  int unsigned FuseRecords  = 32,
    parameter  int unsigned Clusters     = 4,
    localparam int unsigned ClusterIndex = (Clusters > 1) ? $clog2(Clusters) : 1
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            start_i,
    input  logic         [ FuseRecords-1:0]                 owned_i,
    input  fuse_record_t [ FuseRecords-1:0]                 shadow_i,
    input  logic         [    Clusters-1:0][OwnedWidth-1:0] owned_count_i,
    // To the outbound RSP queue
    output logic                                            out_valid_o,
    input  logic                                            out_ready_i,
    output logic         [PayloadWidth-1:0]                 out_o,
    output logic                                            done_o
);

  `include "hw_assert.svh"

  typedef enum logic [1:0] {
    DIST_WAIT    = 2'd0,
    DIST_RECORDS = 2'd1,
    DIST_MARKERS = 2'd2,
    DIST_DONE    = 2'd3
  } dist_state_e;

  dist_state_e state_q;
  logic [FuseRecords-1:0] unsent_q;
  logic [ClusterIndex-1:0] cluster_q;
  logic found;
  logic [FuseRecords-1:0] first;
  logic [$clog2(FuseRecords)-1:0] first_index;
  fuse_record_t record;
  spare_grant_fields_t record_fields;
  boot_end_fields_t end_fields;
  head_t record_head;
  head_t end_head;
  logic last_cluster;

  // ==========================================================================
  // Messages
  // ==========================================================================

  hw_alloc_find #(
      .Width(FuseRecords)
  ) u_find (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .vector_i(unsent_q),
      .found_o (found),
      .onehot_o(first),
      .index_o (first_index)
  );

  // Lowest unsent record
  always_comb begin
    record = '0;
    for (int unsigned r = 0; r < FuseRecords; r++) begin
      record = record | (shadow_i[r] & {FuseRecordWidth{first[r]}});
    end
  end

  always_comb begin
    record_fields = '0;
    record_fields.record = RecordWidth'(first_index);
    record_fields.cluster = record.owner;
    record_fields.repair = record.repair;
    record_head = rsp_head(cluster_endpoint(record.owner, MeshX), MSG_BOOT_RECORD, '0,
                           FieldsWidth'(record_fields));
  end

  always_comb begin
    end_fields = '0;
    end_fields.count = RecordWidth'(owned_count_i[cluster_q]);
    end_fields.cluster = ClusterWidth'(cluster_q);
    end_head = rsp_head(cluster_endpoint(ClusterWidth'(cluster_q), MeshX), MSG_BOOT_END, '0,
                        FieldsWidth'(end_fields));
  end

  assign out_valid_o = ((state_q == DIST_RECORDS) && found) || (state_q == DIST_MARKERS);
  assign out_o = PayloadWidth'((state_q == DIST_MARKERS) ? end_head : record_head);
  assign done_o = (state_q == DIST_DONE);
  assign last_cluster = (cluster_q == ClusterIndex'(Clusters - 1));

  // ==========================================================================
  // Sequence
  // ==========================================================================

  // Owned records, then markers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= DIST_WAIT;
      unsent_q  <= '0;
      cluster_q <= '0;
    end else begin
      unique case (state_q)
        DIST_WAIT: begin
          if (start_i) begin
            unsent_q <= owned_i;
            state_q  <= DIST_RECORDS;
          end
        end
        DIST_RECORDS: begin
          if (!found) begin
            state_q <= DIST_MARKERS;
          end else if (out_ready_i) begin
            unsent_q <= unsent_q & ~first;
          end
        end
        DIST_MARKERS: begin
          if (out_ready_i) begin
            if (last_cluster) begin
              state_q <= DIST_DONE;
            end else begin
              cluster_q <= cluster_q + 1'b1;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT_HANDSHAKE(DistHandshake_A, out_valid_o, out_ready_i, out_o)
  `HW_ASSERT(DistOwnedOnly_A, (unsent_q & ~owned_i) == '0)
  `HW_ASSERT(
      DistOwnerKnown_A,
      state_q == DIST_RECORDS && found |-> (ClusterWidth + 1)'(record.owner) < (ClusterWidth + 1)'(Clusters))

endmodule
