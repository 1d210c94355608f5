// ============================================================================
// hw_harness_pkg.sv  Cluster model settings and sampled mesh links
// ============================================================================

package hw_harness_pkg;

  import hw_pkg::*;
  import hw_ref_pkg::*;

  // ==========================================================================
  // Cluster model settings
  // ==========================================================================

  typedef enum int unsigned {
    CL_OP_LATENCY,
    CL_OP_GEOMETRY,
    CL_OP_DEFECT,
    CL_OP_CLEAR_DEFECTS,
    CL_OP_SCAN_LENGTH,
    CL_OP_SCAN_READY,
    CL_OP_SCAN_HOLD,
    CL_OP_SCAN_FAULT,
    CL_OP_SCAN_CLEAR,
    CL_OP_SNAPSHOT,
    CL_OP_FORGET_PARTIAL,
    CL_OP_SCAN_PATTERN
  } cluster_op_e;

  typedef struct {
    cluster_op_e  kind;
    int unsigned  first;
    int unsigned  second;
    int unsigned  third;
    sram_defect_t defect;
  } cluster_op_t;

  // ==========================================================================
  // Router and tile ports, sampled at each falling edge
  // ==========================================================================

  // Written by the probes bound to every router and tile, by row, column and
  // port. A falling-edge sample holds the values that the next rising edge
  // takes, whichever order the simulator runs the processes of that edge in.
  link_flit_t rtr_in_flit[MaxMeshDim][MaxMeshDim][NumPorts];
  link_credit_t rtr_in_credit[MaxMeshDim][MaxMeshDim][NumPorts];
  link_flit_t rtr_out_flit[MaxMeshDim][MaxMeshDim][NumPorts];
  link_credit_t rtr_out_credit[MaxMeshDim][MaxMeshDim][NumPorts];
  logic tile_fence[MaxClusters];
  logic tile_loaded[MaxClusters];

  // SCAN stream from the scheduler to the controller NI
  logic sched_scan_valid;
  logic sched_scan_ready;
  pkt_flit_t sched_scan_flit;

  // Scheduler reset and its takes of DMA packets
  logic sched_reset_n;
  logic sched_take_valid;
  logic [3:0] sched_take_cluster;

  // DMA offer of the cluster taken, as the DMA's ports show it
  logic pdma_take_valid;
  logic [3:0] pdma_take_cluster;
  logic pdma_take_offered;
  pdma_pkt_t pdma_take_info;

endpackage
