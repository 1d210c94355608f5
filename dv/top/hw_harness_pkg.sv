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
    CL_OP_FORGET_PARTIAL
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

`ifdef HW_TILE_BLOCK

  // ==========================================================================
  // Probe store of the tile block
  // ==========================================================================

  // With HW_TILE_BLOCK the tile is a model of its own, with its own copy of
  // this package, so the probes inside the tile pass their samples through a
  // C store (hw_probe_store.c). The harness reads them 1 ps after the falling
  // edge, once every tile has run that edge.
  localparam int unsigned ProbeSlots = 128;
  localparam int unsigned ProbeBits = 512;

  typedef logic [ProbeBits-1:0] probe_value_t;

  typedef enum int unsigned {
    PROBE_RTR_IN_FLIT,
    PROBE_RTR_IN_CREDIT,
    PROBE_RTR_OUT_FLIT,
    PROBE_RTR_OUT_CREDIT,
    PROBE_TILE,
    PROBE_LRC,
    PROBE_HOLD
  } probe_kind_e;

  import "DPI-C" function void hw_probe_put(
    input int           slot,
    input probe_value_t value
  );
  import "DPI-C" function void hw_probe_get(
    input  int           slot,
    output probe_value_t value
  );

  // One slot a router or cluster for each kind
  function automatic int probe_slot(probe_kind_e kind, int unsigned index);
    return int'(kind) * MaxClusters + int'(index);
  endfunction

  // Mailbox streams of a cache and its command handshake
  typedef struct packed {
    logic      req_valid;
    logic      req_ready;
    pkt_flit_t req_flit;
    logic      rsp_valid;
    logic      rsp_ready;
    pkt_flit_t rsp_flit;
    logic      cmd_taken;
  } lrc_sample_t;

  lrc_sample_t lrc_sample[MaxClusters];

`endif

endpackage
