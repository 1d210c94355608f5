// ============================================================================
// hw_alloc_cover.sv  Allocator cover points on the request pipeline
// ============================================================================

module hw_alloc_cover
  import hw_pkg::*;
#(
    parameter int unsigned Clusters = 4
) (
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic                                         req_valid_i,
    input logic                                         req_ready_o,
    input pkt_flit_t                                    req_flit_i,
    input logic                                         answer_valid_o,
    input logic                                         answer_ready_i,
    input logic      [PayloadWidth-1:0]                 answer_o,
    input logic      [    Clusters-1:0][OwnedWidth-1:0] owned_o,
    input logic      [    Clusters-1:0][OwnedWidth-1:0] quota_i
);

  localparam int unsigned RetryWindow = 2;

  head_t answer_head;
  spare_refuse_fields_t refuse;
  logic pool_refusal;
  logic others_in_quota;

  assign answer_head = head_t'(answer_o);
  assign refuse = spare_refuse_fields_t'(answer_head.fields);
  assign pool_refusal = answer_valid_o && answer_ready_i &&
      (answer_head.mtype == MSG_SPARE_REFUSE) && (refuse.reason == REFUSE_POOL);

  always_comb begin
    others_in_quota = 1'b1;
    for (int c = 0; c < Clusters; c++) begin
      if ((ClusterWidth'(c) != refuse.cluster) && (owned_o[c] >= quota_i[c])) begin
        others_in_quota = 1'b0;
      end
    end
  end

  // Pool refusal while every other cluster still has quota left
  AllocPoolExhaustedQuotaLeft_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pool_refusal && others_in_quota);

  // ==========================================================================
  // Retry right behind its original
  // ==========================================================================

  head_t req_head;
  spare_req_fields_t req_fields;
  logic taken;
  logic [RetryWindow-1:0] recent_q;
  logic [ClusterWidth-1:0] last_cluster_q;
  logic [TagWidth-1:0] last_tag_q;

  assign req_head = head_t'(req_flit_i.payload);
  assign req_fields = spare_req_fields_t'(req_head.fields);
  assign taken = req_valid_i && req_ready_o && req_flit_i.head && (req_head.mtype == MSG_SPARE_REQ);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_q       <= '0;
      last_cluster_q <= '0;
      last_tag_q     <= '0;
    end else begin
      recent_q <= {recent_q[RetryWindow-2:0], taken};
      if (taken) begin
        last_cluster_q <= req_fields.cluster;
        last_tag_q     <= req_head.tag;
      end
    end
  end

  AllocRetryBehindOriginal_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      taken && (recent_q != '0) && (req_fields.cluster == last_cluster_q) &&
      (req_head.tag == last_tag_q));

endmodule

bind hw_alloc_pipe hw_alloc_cover #(
    .Clusters(Clusters)
) u_alloc_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_valid_i   (req_valid_i),
    .req_ready_o   (req_ready_o),
    .req_flit_i    (req_flit_i),
    .answer_valid_o(answer_valid_o),
    .answer_ready_i(answer_ready_i),
    .answer_o      (answer_o),
    .owned_o       (owned_o),
    .quota_i       (quota_i)
);
