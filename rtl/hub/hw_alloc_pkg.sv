// ============================================================================
// hw_alloc_pkg.sv  Allocator sizes, stage contents and helpers
// ============================================================================

package hw_alloc_pkg;

  import hw_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned CountWidth = RecordWidth + 1;
  localparam int unsigned SumWidth = OwnedWidth + ClusterWidth;
  localparam int unsigned AnswerValueWidth = RecordWidth;
  localparam int unsigned RspDepth = 2;
  localparam int unsigned RegDataWidth = 32;
  localparam logic [TagWidth-1:0] ResetTag = 8'hFF;
  localparam logic [2:0] ValidMarker = 3'b111;

  // Marker bits, blown last
  localparam logic [FuseRecordWidth-1:0] MarkerMask = 32'h01C0_0000;

  // ==========================================================================
  // Stage contents
  // ==========================================================================

  // Stored answer per cluster
  typedef struct packed {
    logic                        grant;
    logic [AnswerValueWidth-1:0] value;
  } answer_t;

  // Allocate and commit stages
  typedef struct packed {
    logic [ClusterWidth-1:0] cluster;
    logic [CoordWidth-1:0]   x;
    logic [CoordWidth-1:0]   y;
    logic [TagWidth-1:0]     tag;
    repair_t                 repair;
    logic                    is_new;
    logic                    reserve;
    logic                    ceiling;
    logic                    cap_hit;
    answer_t                 answer;
  } stage_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Found by comparison against the constant grid, with no divide.
  function automatic endpoint_t cluster_endpoint(logic [ClusterWidth-1:0] cluster,
                                                 int unsigned mesh_x);
    endpoint_t endpoint;
    endpoint = '{x: '0, y: '0, port: EP_CLUSTER};
    for (int unsigned y = 0; y < MaxMeshDim; y++) begin
      for (int unsigned x = 0; x < MaxMeshDim; x++) begin
        if ((x < mesh_x) && (cluster == ClusterWidth'(y * mesh_x + x))) begin
          endpoint.x = CoordWidth'(x);
          endpoint.y = CoordWidth'(y);
        end
      end
    end
    return endpoint;
  endfunction

  // One-flit RSP head
  function automatic head_t rsp_head(endpoint_t dst, msg_type_e mtype, logic [TagWidth-1:0] tag,
                                     logic [FieldsWidth-1:0] fields);
    head_t head;
    head         = '0;
    head.dst     = dst;
    head.src     = '{x: '0, y: '0, port: EP_ALLOC};
    head.mtype   = mtype;
    head.len     = LengthWidth'(1);
    head.tag     = tag;
    head.la_port = PORT_LOCAL;
    head.fields  = fields;
    return head;
  endfunction

endpackage
