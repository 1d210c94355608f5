// ============================================================================
// hw_sched_probe.sv  Scheduler SCAN hand-over sampled for the testbench
// ============================================================================

module hw_sched_probe
  import hw_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic      [NumVnets-1:0] tx_valid_i,
    input logic      [NumVnets-1:0] tx_ready_i,
    input pkt_flit_t [NumVnets-1:0] tx_flit_i,
    input logic                     take_valid_i,
    input logic      [         3:0] take_cluster_i
);

  always @(negedge clk_i) begin
    hw_harness_pkg::sched_scan_valid   = rst_ni && tx_valid_i[VNET_SCAN];
    hw_harness_pkg::sched_scan_ready   = tx_ready_i[VNET_SCAN];
    hw_harness_pkg::sched_scan_flit    = tx_flit_i[VNET_SCAN];
    hw_harness_pkg::sched_reset_n      = rst_ni;
    hw_harness_pkg::sched_take_valid   = rst_ni && take_valid_i;
    hw_harness_pkg::sched_take_cluster = take_cluster_i;
  end

endmodule

// Stream and take ports only, so the probe holds for any scheduler body
bind hw_sched hw_sched_probe u_probe (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .tx_valid_i    (tx_valid_o),
    .tx_ready_i    (tx_ready_i),
    .tx_flit_i     (tx_flit_o),
    .take_valid_i  (take_valid_o),
    .take_cluster_i(take_cluster_o)
);
