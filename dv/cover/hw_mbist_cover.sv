// ============================================================================
// hw_mbist_cover.sv  MBIST cover points on its ports
// ============================================================================

module hw_mbist_cover
  import hw_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      abort_i,
    input logic      pwr_ok_i,
    input sram_req_t sram_req_o,
    input logic      bira_fail_valid_o
);

  // A failing word goes to the analyser
  MbistFailCaptured_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bira_fail_valid_o);

  // A run is aborted while it drives the SRAM test bus
  MbistAbortMidRun_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_i && sram_req_o.test_en);

  // Power falls in mid-run
  MbistPowerFallMidRun_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !pwr_ok_i && sram_req_o.req);

endmodule

bind hw_mbist hw_mbist_cover u_mbist_cover (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .abort_i          (abort_i),
    .pwr_ok_i         (pwr_ok_i),
    .sram_req_o       (sram_req_o),
    .bira_fail_valid_o(bira_fail_valid_o)
);
