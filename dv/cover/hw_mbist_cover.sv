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

  logic pwr_ok_q;
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pwr_ok_q  <= 1'b0;
      running_q <= 1'b0;
    end else begin
      pwr_ok_q  <= pwr_ok_i;
      running_q <= sram_req_o.test_en;
    end
  end

  // A failing word goes to the analyser
  MbistFailCaptured_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bira_fail_valid_o);

  // A run is aborted while it drives the SRAM test bus
  MbistAbortMidRun_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_i && sram_req_o.test_en);

  // Power falls in mid-run
  MbistPowerFallMidRun_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pwr_ok_q && !pwr_ok_i && running_q);

endmodule

bind hw_mbist hw_mbist_cover u_mbist_cover (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .abort_i          (abort_i),
    .pwr_ok_i         (pwr_ok_i),
    .sram_req_o       (sram_req_o),
    .bira_fail_valid_o(bira_fail_valid_o)
);
