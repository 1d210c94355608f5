# ============================================================================
# hw_tile_unit.sdc  Constraints of one tile unit alone at 360 MHz
# ============================================================================

# Times in picoseconds, the unit of the ASAP7 libraries
# Outputs must hold 50 ps after the clock, the 20 ps that every input assumes
# plus 30 ps of clock skew, hence the negative minimum output delay.

set period  2777
set in_max  500
set in_min  20
set out_max 500
set out_min -50

create_clock -name clk -period $period [get_ports clk_i]

# Every port meets flops of a neighbour unit in the tile
set_input_delay -max $in_max -clock clk [all_inputs]
set_input_delay -min $in_min -clock clk [all_inputs]
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

# The reset is asynchronous and not yet buffered before placement, so its
# timing is left to the reset tree and to the recovery checks after layout.
set_input_delay -max 0 -clock clk [get_ports rst_ni]
set_input_delay -min 0 -clock clk [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]
