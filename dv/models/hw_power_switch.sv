// ============================================================================
// hw_power_switch.sv  Cluster power switch with power-good ramp
// ============================================================================

`timescale 1ns / 1ps

module hw_power_switch #(
    // Time from switching on to power good, in picoseconds
    parameter longint RampPs = 7_300
) (
    input  logic on_i,
    output logic pwr_ok_o
);

  int unsigned switch_count;
  int unsigned ramps_done;

  initial begin
    pwr_ok_o     = on_i;
    switch_count = 0;
    ramps_done   = 0;
  end

  // Power good rises only when the ramp ends with the switch still on and
  // not switched since
  task automatic ramp(int unsigned ticket);
    fork
      begin
        #(real'(RampPs) / 1000.0);
        if (on_i && ticket == switch_count) begin
          pwr_ok_o = 1'b1;
          ramps_done++;
        end
      end
    join_none
  endtask

  // Power good falls with the switch
  always @(on_i) begin
    switch_count++;
    if (!on_i) pwr_ok_o = 1'b0;
    else ramp(switch_count);
  end

endmodule
