// ============================================================================
// hw_sched_drr.sv  Deficit round robin over the packet classes
// ============================================================================

module hw_sched_drr
  import hw_pkg::*;
  import hw_sched_pkg::*;
#(
    parameter int unsigned Classes = 5,
    parameter int unsigned IndexWidth = $clog2(Classes)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Class state from flops
    input  logic [    Classes-1:0]                  eligible_i,
    input  logic [    Classes-1:0]                  held_i,
    input  logic [    Classes-1:0]                  backlog_i,
    input  logic [    Classes-1:0]                  idle_i,
    input  logic [    Classes-1:0][LengthWidth-1:0] length_i,
    input  logic [    Classes-1:0][WeightWidth-1:0] weight_i,
    // Packet and idle room
    input  logic [    Classes-1:0]                  room_i,
    input  logic                                    scan_free_i,
    input  logic                                    scan_empty_i,
    input  logic [    Classes-1:0]                  near_i,
    output logic                                    serve_o,
    output logic                                    idle_o,
    output logic                                    held_o,
    output logic [    Classes-1:0]                  class_o,
    output logic [ IndexWidth-1:0]                  index_o,
    output logic [WeightWidth-1:0]                  idle_weight_o
);

  `include "hw_assert.svh"

  // Position and quantum flag
  logic [Classes-1:0] current_q, current_d;
  logic visit_q, visit_d;
  logic arrived_idle_q, arrived_idle_d;
  logic [DeficitWidth-1:0] deficit_q[Classes];
  logic [DeficitWidth-1:0] deficit_d[Classes];
  logic [DeficitWidth-1:0] topped[Classes];
  logic [Classes-1:0][QuantumWidth-1:0] quantum;

  // Current class
  logic [Classes-1:0] fits;
  logic [Classes-1:0] serve_ok;
  logic [Classes-1:0] held_ok;
  logic [Classes-1:0] serve_take;
  logic [Classes-1:0] held_take;
  logic here_serve_ok;
  logic here_held_ok;
  logic here_room;
  logic here_near;
  logic here_idle;
  logic here_place;
  logic [LengthWidth-1:0] here_length;
  logic [WeightWidth-1:0] here_weight;
  logic [DeficitWidth-1:0] here_deficit;
  logic leave;

  // Next stop
  logic move;
  logic [Classes-1:0] stop;
  logic [Classes-1:0] above;
  logic [Classes-1:0] stop_above;
  logic [Classes-1:0] stop_below;
  logic [Classes-1:0] reach_above;
  logic [Classes-1:0] reach_below;
  logic [Classes-1:0] reach;
  logic [Classes-1:0] target;
  logic [Classes-1:0] below_target;
  logic [Classes-1:0] passed;
  logic found;

  // Each bit is its own OR tree, which keeps the search shallow for 17 classes.
  function automatic logic [Classes-1:0] prefix_or(logic [Classes-1:0] vector);
    logic [Classes-1:0] result;
    for (int unsigned i = 0; i < Classes; i++) begin
      result[i] = |(vector & ((Classes'(1) << i) | ((Classes'(1) << i) - 1'b1)));
    end
    return result;
  endfunction

  // Carried deficit is capped at 8 flits, one less than the longest packet.
  function automatic logic [DeficitWidth-1:0] add_quantum(logic [DeficitWidth-1:0] deficit,
                                                          logic [QuantumWidth-1:0] add);
    logic [DeficitWidth-1:0] kept;
    kept = (deficit > DeficitWidth'(DeficitCarry)) ? DeficitWidth'(DeficitCarry) : deficit;
    return DeficitWidth'(add) + kept;
  endfunction

  // ==========================================================================
  // Current class
  // ==========================================================================

  always_comb begin
    for (int unsigned k = 0; k < Classes; k++) begin
      quantum[k]  = quantum_of(weight_i[k]);
      topped[k]   = add_quantum(deficit_q[k], quantum[k]);
      fits[k]     = (deficit_q[k] >= DeficitWidth'(length_i[k]));
      serve_ok[k] = eligible_i[k] && fits[k] && !idle_i[k];
      held_ok[k]  = held_i[k] && !eligible_i[k] && !idle_i[k] &&
                    (deficit_q[k] >= DeficitWidth'(HeldSlotFlits));
    end
  end

  always_comb begin
    here_length  = '0;
    here_weight  = '0;
    here_deficit = '0;
    for (int unsigned k = 0; k < Classes; k++) begin
      here_length  = here_length | (current_q[k] ? length_i[k] : '0);
      here_weight  = here_weight | (current_q[k] ? weight_i[k] : '0);
      here_deficit = here_deficit | (current_q[k] ? deficit_q[k] : '0);
    end
  end

  assign here_serve_ok = ((current_q & serve_ok) != '0);
  assign here_held_ok  = ((current_q & held_ok) != '0);
  assign here_room     = ((current_q & room_i) != '0);
  assign here_near     = ((current_q & near_i) != '0);
  assign here_idle     = ((current_q & idle_i) != '0);

  // A class that was fenced when the position arrived places an idle run for
  // its share. One that becomes fenced during its visit is left and places its
  // run at the next arrival. A held class gives up one slot at a time, and
  // only once a packet of its own could no longer reach that slot, so that a
  // credit returning until then still fills it.
  assign here_place    = arrived_idle_q && here_idle;
  assign serve_o       = |serve_take;
  assign idle_o        = visit_q && here_place && scan_free_i;
  assign held_o        = |held_take;
  assign leave         = visit_q && !here_place && !here_serve_ok && !here_held_ok;
  assign move          = !visit_q || leave;

  // Each class decides its own charge, because a shared serve or held strobe
  // feeding every deficit update missed timing from the DMA's offer.
  always_comb begin
    for (int unsigned k = 0; k < Classes; k++) begin
      serve_take[k] = visit_q && current_q[k] && serve_ok[k] && room_i[k];
      held_take[k]  = visit_q && current_q[k] && !here_place && held_ok[k] && room_i[k] &&
                      scan_empty_i && near_i[k];
    end
  end

  assign class_o       = current_q;
  assign idle_weight_o = here_weight;

  always_comb begin
    index_o = '0;
    for (int unsigned k = 0; k < Classes; k++) begin
      if (current_q[k]) begin
        index_o = IndexWidth'(k);
      end
    end
  end

  // ==========================================================================
  // Next stop
  // ==========================================================================

  // The next stop is the next eligible, held or fenced class in index order,
  // wrapping, with the current class last. Classes passed on the way get their
  // quantum, or lose their deficit when they have nothing to send.
  assign stop         = eligible_i | held_i | idle_i;
  assign above        = prefix_or(current_q << 1);
  assign stop_above   = stop & above;
  assign stop_below   = stop & ~above;
  assign reach_above  = prefix_or(stop_above);
  assign reach_below  = prefix_or(stop_below);
  assign reach        = (stop_above != '0) ? reach_above : reach_below;
  assign target       = reach & ~(reach << 1);
  assign below_target = ~reach;
  assign found        = (stop != '0);
  assign passed       = (stop_above != '0) ? (above & below_target) : (above | below_target);

  always_comb begin
    current_d      = current_q;
    visit_d        = visit_q;
    arrived_idle_d = arrived_idle_q;
    deficit_d      = deficit_q;

    // Leave or idle
    if (leave) begin
      visit_d = 1'b0;
      for (int unsigned k = 0; k < Classes; k++) begin
        if (current_q[k] && !backlog_i[k]) begin
          deficit_d[k] = '0;
        end
      end
    end
    if (idle_o) begin
      visit_d = 1'b0;
      for (int unsigned k = 0; k < Classes; k++) begin
        if (current_q[k]) begin
          deficit_d[k] = '0;
        end
      end
    end

    // Arrive at next stop
    if (move && found) begin
      current_d      = target;
      visit_d        = 1'b1;
      arrived_idle_d = ((target & idle_i) != '0);
      for (int unsigned k = 0; k < Classes; k++) begin
        if (passed[k]) begin
          deficit_d[k] = backlog_i[k] ? topped[k] : '0;
        end
        if (target[k]) begin
          deficit_d[k] = idle_i[k] ? '0 : topped[k];
        end
      end
    end

    // Served packet or held slot
    for (int unsigned k = 0; k < Classes; k++) begin
      if (serve_take[k]) begin
        deficit_d[k] = deficit_q[k] - DeficitWidth'(length_i[k]);
      end
      if (held_take[k]) begin
        deficit_d[k] = deficit_q[k] - DeficitWidth'(HeldSlotFlits);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q      <= Classes'(1) << (Classes - 1);
      visit_q        <= 1'b0;
      arrived_idle_q <= 1'b0;
      for (int unsigned k = 0; k < Classes; k++) begin
        deficit_q[k] <= '0;
      end
    end else begin
      current_q      <= current_d;
      visit_q        <= visit_d;
      arrived_idle_q <= arrived_idle_d;
      deficit_q <= deficit_d;
    end
  end

  logic unused_here;
  assign unused_here = ^{here_length, here_deficit};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT(DrrOneCurrent_A, $onehot(current_q))
  `HW_ASSERT(DrrServeFits_A, serve_o |-> here_deficit >= DeficitWidth'(here_length))
  `HW_ASSERT(DrrServeEligible_A, serve_o |-> (class_o & eligible_i) != '0)
  `HW_ASSERT(DrrNotBoth_A, !(serve_o && idle_o))
  `HW_ASSERT(DrrOneChoice_A, $onehot0({serve_o, idle_o, held_o}))
  `HW_ASSERT(DrrHeldClass_A, held_o |-> (class_o & held_i & ~eligible_i & ~idle_i) != '0)
  `HW_ASSERT(DrrHeldCharge_A, held_o |-> here_deficit >= DeficitWidth'(HeldSlotFlits))
  `HW_ASSERT(DrrHeldWhenEmpty_A, held_o |-> scan_empty_i && scan_free_i)
  `HW_ASSERT(DrrHeldNear_A, held_o |-> (class_o & near_i) != '0)
  `HW_ASSERT(DrrHeldWaits_A,
             visit_q && !here_place && here_held_ok && !here_near |-> !held_o && !leave)
  `HW_ASSERT(DrrHeldKeepsTurn_A, held_o |=> visit_q && current_q == $past(current_q))
  `HW_ASSERT(DrrServeSame_A, serve_o == (visit_q && here_serve_ok && here_room))
  `HW_ASSERT(DrrHeldSame_A,
             held_o == (visit_q && !here_place && here_held_ok && here_room && scan_empty_i &&
                        here_near))
  `HW_ASSERT(DrrTakeOneClass_A, $onehot0(serve_take | held_take))
  `HW_ASSERT(DrrServeWithRoom_A, serve_o |-> (class_o & room_i) != '0)
  `HW_ASSERT(DrrIdleWhenFree_A, idle_o |-> scan_free_i)
  `HW_ASSERT(DrrIdleSinceArrival_A, idle_o |-> arrived_idle_q && (class_o & idle_i) != '0)
  `HW_ASSERT(DrrIdleRunWeight_A, idle_o |-> idle_weight_o != '0)
  `HW_ASSERT(DrrTargetIsStop_A, move && found |-> $onehot(target) && (target & stop) != '0)
  `HW_ASSERT(DrrPassedNotStop_A, move && found |-> (passed & stop) == '0)
  `HW_ASSERT(DrrLengthLegal_A, serve_o |-> here_length inside {[1 : MaxPacketFlits]})

  for (genvar k = 0; k < Classes; k++) begin : gen_assert
    `HW_ASSERT(DrrWeightLegal_A, weight_i[k] != '0)
    `HW_ASSERT(DrrDeficitBound_A, deficit_q[k] <= DeficitWidth'(DeficitMax))
    `HW_ASSERT(DrrToppedBound_A,
               topped[k] <= DeficitWidth'(quantum[k]) + DeficitWidth'(DeficitCarry))
  end

endmodule
