// ============================================================================
// tb_alloc_answers.sv  Answer properties at the allocator's mailbox ports
// ============================================================================

module tb_alloc_answers
  import hw_pkg::*;
#(
    parameter int unsigned MeshX       = 2,
    parameter int unsigned Clusters    = 4,
    parameter int unsigned FuseRecords = 32
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      req_valid_i,
    input logic      req_ready_i,
    input pkt_flit_t req_flit_i,
    input logic      rsp_valid_i,
    input logic      rsp_ready_i,
    input pkt_flit_t rsp_flit_i
);

  localparam int unsigned Tags = 1 << TagWidth;
  localparam logic [TagWidth-1:0] HalfTags = TagWidth'(Tags / 2);

  typedef struct packed {
    logic                   grant;
    logic [RecordWidth-1:0] value;
  } decision_t;

  // Per cluster and tag: copies of the request taken, answers taken, the
  // first answer and the copies taken before it
  int unsigned                            copies      [   Clusters] [Tags];
  int unsigned                            answers     [   Clusters] [Tags];
  int unsigned                            early_copies[   Clusters] [Tags];
  decision_t                              first       [   Clusters] [Tags];
  logic                                   given       [FuseRecords];

  // ==========================================================================
  // Ports
  // ==========================================================================

  head_t                                  req_head;
  head_t                                  rsp_head;
  spare_grant_fields_t                    rsp_fields;
  logic                [ClusterWidth-1:0] req_cluster;
  logic                [ClusterWidth-1:0] rsp_cluster;
  logic                                   request;
  logic                                   answer;
  logic                                   boot_record;
  decision_t                              decision;

  assign req_head = head_t'(req_flit_i.payload);
  assign rsp_head = head_t'(rsp_flit_i.payload);
  assign rsp_fields = spare_grant_fields_t'(rsp_head.fields);
  assign req_cluster = cluster_of(req_head.src.x, req_head.src.y, MeshX);
  assign rsp_cluster = cluster_of(rsp_head.dst.x, rsp_head.dst.y, MeshX);

  // Malformed requests are counted too, as the allocator drops them
  assign request = req_valid_i && req_ready_i && req_flit_i.head && req_flit_i.tail
      && (req_head.mtype == MSG_SPARE_REQ) && (32'(req_cluster) < Clusters);
  assign answer = rsp_valid_i && rsp_ready_i
      && ((rsp_head.mtype == MSG_SPARE_GRANT) || (rsp_head.mtype == MSG_SPARE_REFUSE))
      && (32'(rsp_cluster) < Clusters);
  assign boot_record = rsp_valid_i && rsp_ready_i && (rsp_head.mtype == MSG_BOOT_RECORD);
  assign decision = '{grant: rsp_head.mtype == MSG_SPARE_GRANT, value: rsp_fields.record};

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================

  // A tag half the range ahead of a request is a request of an earlier
  // round of the sequence numbers, so its counts are dropped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < Clusters; c++) begin
        for (int unsigned t = 0; t < Tags; t++) begin
          copies[c][t] <= 0;
          answers[c][t] <= 0;
          early_copies[c][t] <= 0;
          first[c][t] <= '0;
        end
      end
      for (int unsigned r = 0; r < FuseRecords; r++) begin
        given[r] <= 1'b0;
      end
    end else begin
      if (request) begin
        copies[req_cluster][req_head.tag] <= copies[req_cluster][req_head.tag] + 1;
        copies[req_cluster][req_head.tag^HalfTags] <= 0;
        answers[req_cluster][req_head.tag^HalfTags] <= 0;
      end
      if (answer) begin
        answers[rsp_cluster][rsp_head.tag] <= answers[rsp_cluster][rsp_head.tag] + 1;
        if (answers[rsp_cluster][rsp_head.tag] == 0) begin
          first[rsp_cluster][rsp_head.tag] <= decision;
          early_copies[rsp_cluster][rsp_head.tag] <= copies[rsp_cluster][rsp_head.tag];
          if (decision.grant && (32'(decision.value) < FuseRecords)) begin
            given[decision.value] <= 1'b1;
          end
        end
      end
      if (boot_record && (32'(rsp_fields.record) < FuseRecords)) begin
        given[rsp_fields.record] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic repeat_answer;
  logic owed;
  logic same;
  logic fresh;
  logic crossed;

  always_comb begin
    repeat_answer = answer && (answers[rsp_cluster][rsp_head.tag] != 0);
    owed          = answers[rsp_cluster][rsp_head.tag] < copies[rsp_cluster][rsp_head.tag];
    same          = first[rsp_cluster][rsp_head.tag] == decision;
    crossed       = answers[rsp_cluster][rsp_head.tag] < early_copies[rsp_cluster][rsp_head.tag];
    fresh         = (32'(decision.value) < FuseRecords) && !given[decision.value];
  end

  // One answer per copy taken, every repeat the same as the first answer,
  // and a first grant only of a record no grant or boot record has named
  AnswerForCopy_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) answer |-> owed)
  else $error("answer %0d.%02h taken with no copy of its request owed", rsp_cluster, rsp_head.tag);
  RepeatSame_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) repeat_answer |-> same)
  else $error("repeat %0d.%02h differs from the first answer", rsp_cluster, rsp_head.tag);
  GrantFresh_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer && !repeat_answer && decision.grant |-> fresh)
  else
    $error("grant %0d.%02h of record %0d named before", rsp_cluster, rsp_head.tag, decision.value);

  // A grant, a refusal, a repeat for a copy taken after the answer, and a
  // repeated grant for a copy that crossed it
  Granted_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      answer && !repeat_answer && decision.grant);
  Refused_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      answer && !repeat_answer && !decision.grant);
  RetryAnswered_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) repeat_answer && !crossed);
  RetryCrossed_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      repeat_answer && decision.grant && crossed);

endmodule
