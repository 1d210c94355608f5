// ============================================================================
// hw_bira_cover.sv  Redundancy analyser cover points on its ports
// ============================================================================

module hw_bira_cover
  import hw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic busy_o,
    input logic pwr_ok_i,
    input logic fence_i,
    input logic result_valid_o,
    input logic result_ready_i
);

  // Analysis cut short by power or fence
  BiraPowerFallBusy_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) busy_o && !pwr_ok_i);

  BiraFenceBusy_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) busy_o && fence_i);

  // A result waits for the cache
  BiraResultHeld_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) result_valid_o && !result_ready_i);

endmodule

bind hw_bira hw_bira_cover u_bira_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .busy_o        (busy_o),
    .pwr_ok_i      (pwr_ok_i),
    .fence_i       (fence_i),
    .result_valid_o(result_valid_o),
    .result_ready_i(result_ready_i)
);
