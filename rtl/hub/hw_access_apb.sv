// ============================================================================
// hw_access_apb.sv  APB4 slave front end
// ============================================================================

module hw_access_apb
  import hw_pkg::*;
  import hw_access_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         psel_i,
    input  logic                         penable_i,
    input  logic                         pwrite_i,
    input  logic      [RegAddrWidth-1:0] paddr_i,
    input  logic      [RegDataWidth-1:0] pwdata_i,
    input  logic      [             3:0] pstrb_i,
    output logic      [RegDataWidth-1:0] prdata_o,
    output logic                         pready_o,
    output logic                         pslverr_o,
    output logic                         host_valid_o,
    input  logic                         host_ready_i,
    output host_req_t                    host_req_o,
    input  logic                         host_rsp_valid_i,
    input  host_rsp_t                    host_rsp_i
);

  `include "hw_assert.svh"

  logic start;
  logic strobe_error;
  logic [$bits(host_req_t)+3:0] transfer;

  logic busy_q, busy_d;
  logic valid_q, valid_d;
  host_req_t req_q, req_d;
  logic ready_q, ready_d;
  logic error_q, error_d;
  logic [RegDataWidth-1:0] rdata_q, rdata_d;

  // ==========================================================================
  // Transfer start
  // ==========================================================================

  // Normally the setup phase. A transfer whose access phase outlived a fabric
  // reset is also taken so that the master is not left waiting.
  assign start        = psel_i && !busy_q && !ready_q;
  assign strobe_error = pwrite_i && (pstrb_i != 4'hF);

  always_comb begin
    busy_d  = busy_q;
    valid_d = valid_q;
    req_d   = req_q;
    ready_d = 1'b0;
    error_d = error_q;
    rdata_d = rdata_q;

    if (start && strobe_error) begin
      ready_d = 1'b1;
      error_d = 1'b1;
      rdata_d = '0;
    end else if (start) begin
      busy_d      = 1'b1;
      valid_d     = 1'b1;
      req_d.write = pwrite_i;
      req_d.addr  = {paddr_i[RegAddrWidth-1:2], 2'b00};
      req_d.wdata = pwdata_i;
    end

    if (valid_q && host_ready_i) begin
      valid_d = 1'b0;
    end

    if (host_rsp_valid_i) begin
      busy_d  = 1'b0;
      ready_d = 1'b1;
      error_d = (host_rsp_i.status != FABRIC_OK);
      rdata_d = host_rsp_i.rdata;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      valid_q <= 1'b0;
      req_q   <= '0;
      ready_q <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      busy_q  <= busy_d;
      valid_q <= valid_d;
      req_q   <= req_d;
      ready_q <= ready_d;
      error_q <= error_d;
      rdata_q <= rdata_d;
    end
  end

  assign host_valid_o = valid_q;
  assign host_req_o   = req_q;
  assign prdata_o     = rdata_q;
  assign pready_o     = ready_q;
  assign pslverr_o    = ready_q && error_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT(ApbEnableNeedsSelect_A, penable_i |-> psel_i)
  `HW_ASSERT(ApbSetupThenAccess_A, psel_i && !penable_i |=> psel_i && penable_i)
  assign transfer = {pwrite_i, paddr_i, pwdata_i, pstrb_i};

  `HW_ASSERT(ApbAccessHeld_A, psel_i && penable_i && !pready_o |=> psel_i && penable_i)
  `HW_ASSERT(ApbAccessStable_A, psel_i && penable_i && !pready_o |=> $stable(transfer))
  `HW_ASSERT(ApbReadyInAccess_A, pready_o |-> psel_i && penable_i)
  `HW_ASSERT(ApbOneTransfer_A, host_rsp_valid_i |-> busy_q && (!valid_q || host_ready_i))
  `HW_ASSERT_HANDSHAKE(ApbHostHandshake_A, host_valid_o, host_ready_i, host_req_o)
  `HW_ASSERT_KNOWN(ApbReadyKnown_A, pready_o)

endmodule
