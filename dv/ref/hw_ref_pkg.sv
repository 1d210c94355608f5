// ============================================================================
// hw_ref_pkg.sv  Transaction-level reference model
// ============================================================================

package hw_ref_pkg;

  import hw_pkg::*;
  import hw_reg_pkg::*;

  `include "hw_ref_scan.svh"
  `include "hw_ref_march.svh"
  `include "hw_ref_hub.svh"
  `include "hw_ref_path.svh"
  `include "hw_ref_bira.svh"
  `include "hw_ref_alloc.svh"
  `include "hw_ref_repair.svh"
  `include "hw_ref_job.svh"
  `include "hw_ref_pdma.svh"
  `include "hw_ref_slot.svh"
  `include "hw_ref_allowance.svh"

endpackage
