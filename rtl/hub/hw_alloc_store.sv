// ============================================================================
// hw_alloc_store.sv  Record shadow, record states and record counts
// ============================================================================

module hw_alloc_store
  import hw_pkg::*;
  import hw_reg_pkg::*;
#(
    parameter  int unsigned FuseRecords = 32,
    localparam int unsigned IndexWidth  = $clog2(FuseRecords),
    localparam int unsigned CountWidth  = RecordWidth + 1
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Boot read writes
    input  logic                            boot_write_i,
    input  logic          [ IndexWidth-1:0] boot_index_i,
    input  fuse_record_t                    boot_record_i,
    input  record_state_e                   boot_state_i,
    // Grant or relocation take
    input  logic                            take_valid_i,
    input  logic          [FuseRecords-1:0] take_onehot_i,
    input  logic                            take_relocate_i,
    // Take request, pre find-first
    input  logic                            take_request_i,
    input  logic                            relocate_request_i,
    input  fuse_record_t                    relocate_record_i,
    // Commit stage grant write
    input  logic                            grant_write_i,
    input  logic          [ IndexWidth-1:0] grant_index_i,
    input  fuse_record_t                    grant_record_i,
    // Programming finished
    input  logic                            finish_valid_i,
    input  logic          [ IndexWidth-1:0] finish_index_i,
    input  logic                            finish_ok_i,
    input  fuse_record_t                    finish_record_i,
    // Shadow contents
    output fuse_record_t  [FuseRecords-1:0] shadow_o,
    output record_state_e [FuseRecords-1:0] state_o,
    output logic          [FuseRecords-1:0] free_o,
    output logic          [FuseRecords-1:0] owned_o,
    output logic          [FuseRecords-1:0] waiting_o,
    output logic          [ CountWidth-1:0] free_count_o,
    output logic          [ CountWidth-1:0] lost_count_o,
    output logic          [ CountWidth-1:0] waiting_count_o,
    output logic                            fuse_done_o
);

  `include "hw_assert.svh"

  fuse_record_t  [FuseRecords-1:0] shadow_q;
  record_state_e [FuseRecords-1:0] state_q;
  logic [CountWidth-1:0] free_count_q, free_count_d;
  logic [CountWidth-1:0] lost_count_q, lost_count_d;
  logic [CountWidth-1:0] waiting_count_q, waiting_count_d;
  logic relocated;
  logic finish_lost;
  logic reloc_valid_q;
  logic [FuseRecords-1:0] reloc_onehot_q;
  fuse_record_t reloc_record_q;

  // A relocation takes its record like a grant and writes the shadow in the
  // next cycle, which keeps the find-first off the shadow's write enables.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reloc_valid_q  <= 1'b0;
      reloc_onehot_q <= '0;
      reloc_record_q <= '0;
    end else begin
      reloc_valid_q <= take_valid_i && take_relocate_i;
      if (take_valid_i && take_relocate_i) begin
        reloc_onehot_q <= take_onehot_i;
        reloc_record_q <= relocate_record_i;
      end
    end
  end

  // ==========================================================================
  // Records
  // ==========================================================================

  // After reset every record is blank, and so free, until the boot read
  // replaces it. The five writers never meet on one record: the boot read runs
  // alone, a take needs a free record, the commit stage and the relocation
  // write only the record that their take took, and programming ends only on a
  // waiting record.
  for (genvar r = 0; r < FuseRecords; r++) begin : gen_record
    logic boot_here;
    logic take_here;
    logic grant_here;
    logic finish_here;
    logic reloc_here;

    assign boot_here   = boot_write_i && (boot_index_i == IndexWidth'(r));
    assign take_here   = take_valid_i && take_onehot_i[r];
    assign grant_here  = grant_write_i && (grant_index_i == IndexWidth'(r));
    assign finish_here = finish_valid_i && (finish_index_i == IndexWidth'(r));
    assign reloc_here  = reloc_valid_q && reloc_onehot_q[r];

    // The shadow leaves out the take, whose find-first is the long path into a
    // record, because a take never writes data.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        shadow_q[r] <= '0;
      end else begin
        if (boot_here) begin
          shadow_q[r] <= boot_record_i;
        end else if (reloc_here) begin
          shadow_q[r] <= reloc_record_q;
        end else if (grant_here) begin
          shadow_q[r] <= grant_record_i;
        end else if (finish_here && !finish_ok_i) begin
          shadow_q[r] <= finish_record_i;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[r] <= RECORD_FREE;
      end else begin
        if (boot_here) begin
          state_q[r] <= boot_state_i;
        end else if (take_here) begin
          state_q[r] <= RECORD_OWNED;
        end else if (reloc_here || grant_here) begin
          state_q[r] <= RECORD_PENDING;
        end else if (finish_here) begin
          state_q[r] <= finish_ok_i ? RECORD_OWNED : RECORD_LOST;
        end
      end
    end

    assign free_o[r]    = (state_q[r] == RECORD_FREE);
    assign owned_o[r]   = (state_q[r] == RECORD_OWNED);
    assign waiting_o[r] = (state_q[r] == RECORD_PENDING);
  end

  assign shadow_o = shadow_q;
  assign state_o  = state_q;

  // ==========================================================================
  // Counts
  // ==========================================================================

  // Counts follow the requests gated by the free count, which equals the take
  // and keeps the find-first off the counters.
  logic any_free;
  logic take_counted;

  assign any_free     = (free_count_q != '0);
  assign take_counted = take_request_i && any_free;
  assign relocated    = relocate_request_i && any_free;
  assign finish_lost  = finish_valid_i && !finish_ok_i;

  always_comb begin
    free_count_d    = free_count_q;
    lost_count_d    = lost_count_q;
    waiting_count_d = waiting_count_q;
    if (boot_write_i && (boot_state_i != RECORD_FREE)) begin
      free_count_d = free_count_d - 1'b1;
    end
    if (boot_write_i && (boot_state_i == RECORD_LOST)) begin
      lost_count_d = lost_count_d + 1'b1;
    end
    if (take_counted) begin
      free_count_d = free_count_d - 1'b1;
    end
    if (finish_lost) begin
      lost_count_d = lost_count_d + 1'b1;
    end
    waiting_count_d = waiting_count_d + CountWidth'(grant_write_i) + CountWidth'(relocated)
        - CountWidth'(finish_valid_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q    <= CountWidth'(FuseRecords);
      lost_count_q    <= '0;
      waiting_count_q <= '0;
    end else begin
      free_count_q    <= free_count_d;
      lost_count_q    <= lost_count_d;
      waiting_count_q <= waiting_count_d;
    end
  end

  assign free_count_o    = free_count_q;
  assign lost_count_o    = lost_count_q;
  assign waiting_count_o = waiting_count_q;

  // Last waiting record done
  assign fuse_done_o     = finish_valid_i && (waiting_count_d == '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT(StoreTakeOneRecord_A, take_valid_i |-> $onehot(take_onehot_i))
  `HW_ASSERT(StoreTakeCounted_A, take_counted == take_valid_i)
  `HW_ASSERT(StoreRelocateCounted_A, relocated == (take_valid_i && take_relocate_i))
  `HW_ASSERT(StoreTakeFree_A, take_valid_i |-> (take_onehot_i & ~free_o) == '0)
  `HW_ASSERT(StoreGrantTaken_A, grant_write_i |-> state_q[grant_index_i] == RECORD_OWNED)
  `HW_ASSERT(StoreFinishWaiting_A, finish_valid_i |-> state_q[finish_index_i] == RECORD_PENDING)
  `HW_ASSERT(StoreBootAlone_A, boot_write_i |-> !take_valid_i && !grant_write_i && !finish_valid_i)
  `HW_ASSERT(StoreFreeCount_A, free_count_q == CountWidth'($countones(free_o)))
  `HW_ASSERT(StoreWaitingCount_A, waiting_count_q == CountWidth'($countones(waiting_o)
             ) + CountWidth'(reloc_valid_q))
  `HW_ASSERT(StoreRelocTaken_A, reloc_valid_q |-> (reloc_onehot_q & ~owned_o) == '0)
  `HW_ASSERT(StoreTakeNoWriter_A,
             take_valid_i |-> (take_onehot_i & (reloc_valid_q ? reloc_onehot_q : '0)) == '0)
  `HW_ASSERT(StoreLostCount_A, lost_count_q == CountWidth'($countones
             (~(free_o | owned_o | waiting_o))))

endmodule
