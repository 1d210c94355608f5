# ============================================================================
# hw_top.sdc  Top-level constraints, fabric clock and TCK
# ============================================================================

# Times in picoseconds, the unit of the ASAP7 libraries
# Outputs must hold 50 ps after the clock, the 20 ps that every input assumes
# plus 30 ps of clock skew, hence the negative minimum output delay.

set clk_period      2777
set tck_period      20000

set fabric_in_max   700
set fabric_in_min   20
set fabric_out_max  700
set fabric_out_min  -50

set jtag_in_max     2000
set jtag_in_min     200
set jtag_out_max    2000
set jtag_out_min    200

set async_in_max    700
set async_in_min    50

# ============================================================================
# Clocks
# ============================================================================

create_clock -name clk -period $clk_period [get_ports clk_i]
create_clock -name tck -period $tck_period [get_ports tck_i]

# ============================================================================
# Fabric clock ports
# ============================================================================

set fabric_inputs [get_ports {
  psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*
  axi_rsp_i* fuse_rsp_i*
  scan_rsp_i* sram_rdata_i* repair_data_i*
}]
set fabric_outputs [get_ports {
  prdata_o* pready_o pslverr_o irq_o
  axi_req_o* fuse_req_o*
  scan_req_o* sram_req_o* repair_req_o*
}]

set_input_delay  -max $fabric_in_max  -clock clk $fabric_inputs
set_input_delay  -min $fabric_in_min  -clock clk $fabric_inputs
set_output_delay -max $fabric_out_max -clock clk $fabric_outputs
set_output_delay -min $fabric_out_min -clock clk $fabric_outputs

# ============================================================================
# JTAG ports
# ============================================================================

# The probe drives TMS and TDI on the falling edge and samples TDO, which the
# TAP drives on the falling edge, at the next rising edge.
set_input_delay  -max $jtag_in_max  -clock tck -clock_fall [get_ports {tms_i tdi_i}]
set_input_delay  -min $jtag_in_min  -clock tck -clock_fall [get_ports {tms_i tdi_i}]
set_output_delay -max $jtag_out_max -clock tck [get_ports {tdo_o tdo_oe_o}]
set_output_delay -min $jtag_out_min -clock tck [get_ports {tdo_o tdo_oe_o}]

# ============================================================================
# Resets, test mode and power status
# ============================================================================

set fabric_async [get_ports {rst_ni test_mode_i pwr_ok_i*}]

set_input_delay -max $async_in_max -clock clk $fabric_async
set_input_delay -min $async_in_min -clock clk $fabric_async
set_input_delay -max $async_in_max -clock tck [get_ports trst_ni]
set_input_delay -min $async_in_min -clock tck [get_ports trst_ni]

# Asynchronous resets, each released through a reset synchronizer
set_false_path -from [get_ports {rst_ni trst_ni}]

# Cluster power status is asynchronous and passes a two-flop synchronizer
set_false_path -from [get_ports pwr_ok_i*]

# Scan test mode is static in operation and only selects the reset bypass
set_false_path -from [get_ports test_mode_i]

# Reset nets are buffered at placement. Until then only data pins are timed,
# and the layout flow, which leaves this variable unset, times recovery.
if {[info exists ::env(HW_RESETS_UNBUFFERED)] && $::env(HW_RESETS_UNBUFFERED)} {
  # Unbuffered reset trees give no meaningful recovery time before placement
  set_false_path -to [all_registers -async_pins]
}

# ============================================================================
# TAP crossing
# ============================================================================

# The four-phase handshake holds the request fields and the answer data
# stable from before their level is raised until after it is seen, two
# synchronizer stages later. Both only need to settle within one fabric clock.
set request_fields [get_cells -hierarchical *u_cdc_tck*req_data_q*]
set answer_data    [get_cells -hierarchical *u_cdc_clk*ack_data_q*]

# Request fields are stable while the request level crosses, so one fabric clock bounds them
set_max_delay $clk_period -ignore_clock_latency -from $request_fields -to [get_clocks clk]
# Request fields never change near the sampling edge, so hold is not checked
set_false_path -hold -from $request_fields -to [get_clocks clk]
# Answer data is stable while the answer level crosses, so one fabric clock bounds it
set_max_delay $clk_period -ignore_clock_latency -from $answer_data -to [get_clocks tck]
# Answer data never changes near the sampling edge, so hold is not checked
set_false_path -hold -from $answer_data -to [get_clocks tck]

# Request level enters the fabric clock through a two-flop synchronizer
set_false_path -from [get_clocks tck] -to [get_cells -hierarchical *u_req_sync*meta_q*]
# Answer level enters TCK through a two-flop synchronizer
set_false_path -from [get_clocks clk] -to [get_cells -hierarchical *u_ack_sync*meta_q*]
# Fabric reset level enters the TAP status through a two-flop synchronizer
set_false_path -from [get_clocks clk] -to [get_cells -hierarchical *u_abort_sync*meta_q*]
# Fabric reset asserts TCK registers asynchronously and is released by a TCK reset synchronizer
set_false_path -from [get_clocks clk] -to [all_registers -clock tck -async_pins]
