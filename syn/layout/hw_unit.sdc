# ============================================================================
# hw_unit.sdc  Constraints of one unit for layout, both clocks
# ============================================================================

# Times in picoseconds, the unit of the ASAP7 libraries

set clk_period      2780
set tck_period      20000

set fabric_in_max   700
set fabric_in_min   50
set fabric_out_max  700
set fabric_out_min  50

set jtag_in_max     2000
set jtag_in_min     200
set jtag_out_max    2000
set jtag_out_min    200

# ============================================================================
# Clocks
# ============================================================================

create_clock -name clk -period $clk_period [get_ports clk_i]

set tck_ports [get_ports -quiet tck_i]
set has_tck [expr {[llength $tck_ports] > 0}]
if {$has_tck} {
  create_clock -name tck -period $tck_period $tck_ports
}

# ============================================================================
# Fabric ports
# ============================================================================

# Every other port of a unit meets a neighbour unit's flops inside the block,
# so each gets a quarter of the period at either end.
set special {clk_i tck_i rst_ni trst_ni tms_i tdi_i tdo_o tdo_oe_o}
set jtag_inputs  [get_ports -quiet {tms_i tdi_i}]
set jtag_outputs [get_ports -quiet {tdo_o tdo_oe_o}]

set fabric_inputs {}
foreach port [all_inputs] {
  if {[lsearch -exact $special [get_full_name $port]] < 0} {
    lappend fabric_inputs $port
  }
}
set fabric_outputs {}
foreach port [all_outputs] {
  if {[lsearch -exact $special [get_full_name $port]] < 0} {
    lappend fabric_outputs $port
  }
}

set_input_delay  -max $fabric_in_max  -clock clk $fabric_inputs
set_input_delay  -min $fabric_in_min  -clock clk $fabric_inputs
set_output_delay -max $fabric_out_max -clock clk $fabric_outputs
set_output_delay -min $fabric_out_min -clock clk $fabric_outputs

# ============================================================================
# Resets
# ============================================================================

# Asynchronous resets, each released through a reset synchronizer in hw_top
set_input_delay -max $fabric_in_max -clock clk [get_ports rst_ni]
set_input_delay -min $fabric_in_min -clock clk [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]

# ============================================================================
# JTAG and the TAP crossing
# ============================================================================

if {$has_tck} {
  # The probe drives TMS and TDI on the falling edge and samples TDO at the next rising edge
  set_input_delay  -max $jtag_in_max  -clock tck -clock_fall $jtag_inputs
  set_input_delay  -min $jtag_in_min  -clock tck -clock_fall $jtag_inputs
  set_output_delay -max $jtag_out_max -clock tck $jtag_outputs
  set_output_delay -min $jtag_out_min -clock tck $jtag_outputs
  set_input_delay  -max $jtag_in_max  -clock tck [get_ports trst_ni]
  set_input_delay  -min $jtag_in_min  -clock tck [get_ports trst_ni]
  set_false_path -from [get_ports trst_ni]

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
  # Fabric reset asserts TCK registers asynchronously and is released by a TCK reset synchronizer
  set_false_path -from [get_clocks clk] -to [all_registers -clock tck -async_pins]
}
