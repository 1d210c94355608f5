// ============================================================================
// hw_sched_pace.sv  Idle slot length from the controller NI's SCAN rate
// ============================================================================

module hw_sched_pace
  import hw_pkg::*;
  import hw_sched_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // SCAN flit handed to the controller NI, and one sent by it into the mesh
    input  logic                   handed_i,
    input  logic                   sent_i,
    // Weight of the idle slot being chosen, and its length in streamer cycles
    input  logic [WeightWidth-1:0] weight_i,
    output logic [  SlotWidth-1:0] slot_o,
    // The NI holds no SCAN flit
    output logic                   empty_o
);

  `include "hw_assert.svh"

  localparam int unsigned FlitCountWidth = $clog2(SampleFlits);
  localparam int unsigned ProductWidth = WeightWidth + AverageWidth;
  localparam logic [SampleWidth-1:0] SampleMax = '1;
  localparam logic [AverageWidth-1:0] AverageReset = AverageWidth'(SampleFlits) << AverageFraction;
  localparam logic [ProductWidth-1:0] ProductHalf = ProductWidth'(1) << (AverageFraction - 1);

  // The streamer's output register puts a cycle between the end of the
  // count and the next head reaching the NI, so the count is one short
  localparam int unsigned SlotOverhead = SlotEntry + 1;

  logic [HeldWidth-1:0] held_q;
  logic holding;
  logic sending_q;
  logic sending;
  logic [SampleWidth-1:0] cycles_q;
  logic [SampleWidth-1:0] cycles_now;
  logic [FlitCountWidth-1:0] flits_q;
  logic sample_done;
  logic [AverageWidth-1:0] average_q;
  logic [ProductWidth-1:0] product;
  logic [ProductWidth-AverageFraction-1:0] cycles_per_slot;

  // ==========================================================================
  // SCAN flits held by the NI
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + HeldWidth'(handed_i) - HeldWidth'(sent_i);
    end
  end

  assign holding = (held_q != '0);
  assign empty_o = !holding;

  // Sending run, from the first flit sent until the NI holds none again
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sending_q <= 1'b0;
    end else if (sent_i) begin
      sending_q <= (held_q != HeldWidth'(1)) || handed_i;
    end else if (!holding) begin
      sending_q <= 1'b0;
    end
  end

  assign sending = holding && (sending_q || sent_i);

  // ==========================================================================
  // Cycles per 9 flits sent
  // ==========================================================================

  // Cycles count only within a sending run, and the cycle of the ninth flit
  // closes the sample. The cycles in which an empty NI fills with the next
  // packet are left out, because the slot length already takes them off.
  assign cycles_now = (cycles_q == SampleMax) ? SampleMax : cycles_q + SampleWidth'(sending);
  assign sample_done = sent_i && (flits_q == FlitCountWidth'(SampleFlits - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_q <= '0;
      flits_q  <= '0;
    end else if (sample_done) begin
      cycles_q <= '0;
      flits_q  <= '0;
    end else begin
      cycles_q <= cycles_now;
      flits_q  <= flits_q + FlitCountWidth'(sent_i);
    end
  end

  // Running average, a sixteenth of the way to each sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      average_q <= AverageReset;
    end else if (sample_done) begin
      average_q <= average_q - (average_q >> AverageShift) +
          (AverageWidth'(cycles_now) << (AverageFraction - AverageShift));
    end
  end

  // ==========================================================================
  // Slot length
  // ==========================================================================

  // Weight times the average, rounded to whole cycles, less the time the
  // next packet takes to enter the NI
  assign product = ProductWidth'(weight_i) * ProductWidth'(average_q) + ProductHalf;
  assign cycles_per_slot = product[ProductWidth-1:AverageFraction];
  assign slot_o = (cycles_per_slot > (ProductWidth - AverageFraction)'(SlotOverhead)) ?
      SlotWidth'(cycles_per_slot - (ProductWidth - AverageFraction)'(SlotOverhead)) :
      SlotWidth'(1);

  logic unused_product;
  assign unused_product = ^product[AverageFraction-1:0];

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT(PaceSentHeld_A, sent_i |-> holding)
  `HW_ASSERT(PaceRunHeld_A, sending_q |-> holding)
  `HW_ASSERT(PaceHeldBound_A, held_q <= HeldWidth'(HeldMax))
  `HW_ASSERT(PaceAverageFloor_A, average_q >= AverageReset)
  `HW_ASSERT(PaceWeightLegal_A, weight_i != '0)
  `HW_ASSERT(PaceSlotLegal_A, slot_o != '0)

endmodule
