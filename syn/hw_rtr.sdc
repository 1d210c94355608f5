# ============================================================================
# hw_rtr.sdc  Router constraints at 360 MHz
# ============================================================================

# Times in picoseconds, the unit of the ASAP7 libraries
# Outputs must hold 50 ps after the clock, the 20 ps that every input assumes
# plus 30 ps of clock skew, hence the negative minimum output delay.

set period        2777
set link_in_max   700
set link_in_min   20
set link_out_max  700
set link_out_min  -50

create_clock -name clk -period $period [get_ports clk_i]

# Link inputs come from the neighbour's flops across the tile edge
set link_inputs [get_ports {in_la_i* in_flit_i* out_credit_i* x_i* y_i*}]
set_input_delay -max $link_in_max -clock clk $link_inputs
set_input_delay -min $link_in_min -clock clk $link_inputs

# Link outputs are flops and go to the neighbour's flops
set_output_delay -max $link_out_max -clock clk [all_outputs]
set_output_delay -min $link_out_min -clock clk [all_outputs]

# The reset is asynchronous and not yet buffered before placement, so its
# timing is left to the reset tree and to the recovery checks after layout.
set_input_delay -max 0 -clock clk [get_ports rst_ni]
set_input_delay -min 0 -clock clk [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]
