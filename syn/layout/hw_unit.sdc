# ============================================================================
# hw_unit.sdc  Constraints of one unit for layout, both clocks
# ============================================================================

# Times in picoseconds, the unit of the ASAP7 libraries

set clk_period      2777
set tck_period      20000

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
# Port budgets
# ============================================================================

# The unit as the budget table names it, and its build
foreach name {HW_LAYOUT_UNIT HW_BUILD HW_ROOT} {
  if {![info exists ::env($name)]} {
    error "hw_unit.sdc: $name is not set"
  }
}
set unit  $::env(HW_LAYOUT_UNIT)
set build $::env(HW_BUILD)
if {$build ni {small large}} {
  error "hw_unit.sdc: unknown build $build"
}

# Table rows, comments dropped
set rows {}
set channel [open $::env(HW_ROOT)/syn/layout/budgets.txt]
while {[gets $channel line] >= 0} {
  regsub {#.*$} $line {} line
  set words [regexp -all -inline {\S+} $line]
  if {[llength $words] > 0} {
    lappend rows $words
  }
}
close $channel

# Settings, wires and the units laid out once
set shared {}
foreach row $rows {
  switch -- [lindex $row 0] {
    cycle     { set cycle [lindex $row 1] }
    hold_sink { set hold_sink [lindex $row 1] }
    hold_skew { set hold_skew [lindex $row 1] }
    internal  { set internal_max [lindex $row 1] }
    shared    { set shared [lrange $row 1 end] }
    wire {
      lassign [lrange $row 1 3] class small large
      set wire(small,$class) $small
      set wire(large,$class) $large
    }
    boundary  -
    port      {}
    default   { error "hw_unit.sdc: unknown row [lindex $row 0] in the budget table" }
  }
}
if {$cycle != $clk_period} {
  error "hw_unit.sdc: budget cycle $cycle is not the clock period $clk_period"
}

# A sink's inputs may change hold_sink after its clock. A source holds its
# outputs for the skew beyond that, which a negative minimum output delay asks.
set input_min  $hold_sink
set output_min [expr {-($hold_sink + $hold_skew)}]
set wire_build $build
if {$unit in $shared} {
  set wire_build large
}

# Budgets of each boundary for this build. One end may take the rest.
foreach row $rows {
  if {[lindex $row 0] ne "boundary"} {
    continue
  }
  lassign [lrange $row 1 4] signal class source sink
  if {![info exists wire($wire_build,$class)]} {
    error "hw_unit.sdc: $signal has unknown wire class $class"
  }
  set length $wire($wire_build,$class)
  if {$source eq "rest"} {
    set source [expr {$cycle - $length - $sink}]
  } elseif {$sink eq "rest"} {
    set sink [expr {$cycle - $length - $source}]
  }
  if {$source + $length + $sink != $cycle || $source <= 0 || $sink <= 0} {
    error "hw_unit.sdc: budgets of $signal do not fill the cycle"
  }
  set budget($signal,source) $source
  set budget($signal,sink) $sink
}

# Port bits of the unit by name, each with its direction
set special {clk_i tck_i trst_ni tms_i tdi_i tdo_o tdo_oe_o test_mode_i}
foreach {direction ports} [list in [all_inputs] out [all_outputs]] {
  foreach port $ports {
    set name [get_full_name $port]
    regsub {\[[0-9]+\]$} $name {} base
    if {$base in $special} {
      continue
    }
    set bit_port($name) $port
    set bit_direction($name) $direction
    lappend bits_of($base) $name
  }
}

# Delay of each bit from the rows of the unit, the tightest where rows overlap
set has_default 0
foreach row $rows {
  if {[lindex $row 0] ne "port"} {
    continue
  }
  lassign [lrange $row 1 5] row_unit base range end signal
  if {$row_unit ne $unit && $row_unit ne "*"} {
    continue
  }
  if {$base eq "*"} {
    set has_default 1
    continue
  }
  if {![info exists bits_of($base)]} {
    if {$row_unit eq "*"} {
      continue
    }
    error "hw_unit.sdc: $unit has no port $base"
  }
  if {$range eq "-"} {
    set names $bits_of($base)
  } else {
    lassign [split $range :] high low
    set names {}
    for {set index $low} {$index <= $high} {incr index} {
      set name "$base\[$index\]"
      if {![info exists bit_port($name)]} {
        error "hw_unit.sdc: $unit has no port bit $name"
      }
      lappend names $name
    }
  }
  if {$end eq "internal"} {
    set delay $internal_max
  } elseif {[info exists budget($signal,$end)]} {
    set delay [expr {$cycle - $budget($signal,$end)}]
  } else {
    error "hw_unit.sdc: no $end budget for $signal"
  }
  foreach name $names {
    set wanted [expr {$end eq "source" ? "out" : ($end eq "sink" ? "in" : $bit_direction($name))}]
    if {$bit_direction($name) ne $wanted} {
      error "hw_unit.sdc: $name of $unit is not the $end of $signal"
    }
    if {![info exists max_delay($name)] || $delay > $max_delay($name)} {
      set max_delay($name) $delay
    }
  }
}

# Ports not in the table take the internal delays only where the unit allows it
foreach name [array names bit_port] {
  if {![info exists max_delay($name)]} {
    if {!$has_default} {
      error "hw_unit.sdc: port $name of $unit has no budget"
    }
    set max_delay($name) $internal_max
  }
}

# Port delays count from the clock at the unit's flops, as the budgets do,
# so that the unit's own clock tree delay is not charged to its outputs.
# One flop's clock pin stands for all of them. Before placement the clock
# is ideal and the pin is not needed.
set before_placement [expr {[info exists ::env(HW_RESETS_UNBUFFERED)] && $::env(HW_RESETS_UNBUFFERED)}]
set reference {}
if {!$before_placement} {
  set first {}
  foreach pin [all_registers -clock clk -edge_triggered -clock_pins] {
    set name [get_full_name $pin]
    if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]
        && ($first eq {} || [string compare $name $first] < 0)} {
      set first $name
      set reference [list -reference_pin $pin]
    }
  }
  if {$reference eq {}} {
    error "hw_unit.sdc: $unit has no flop on clk"
  }
}

# One command per direction and delay
array set group {}
foreach name [array names max_delay] {
  lappend group($bit_direction($name),$max_delay($name)) $bit_port($name)
}
foreach key [lsort [array names group]] {
  lassign [split $key ,] direction delay
  if {$direction eq "in"} {
    set_input_delay  -max $delay       -clock clk {*}$reference $group($key)
    set_input_delay  -min $input_min   -clock clk {*}$reference $group($key)
  } else {
    set_output_delay -max $delay       -clock clk {*}$reference $group($key)
    set_output_delay -min $output_min  -clock clk {*}$reference $group($key)
  }
  puts "hw_unit.sdc: $unit ($build) [llength $group($key)] $direction bits at $delay ps"
}

# A path from an input straight to an output only passes its source's hold on
# to the next sink, and the skew between those two is already in the budget.
# Any delay of its own is enough, so its hold check is cut.
set clk_inputs  {}
set clk_outputs {}
foreach name [array names max_delay] {
  if {$bit_direction($name) eq "in"} {
    lappend clk_inputs $bit_port($name)
  } else {
    lappend clk_outputs $bit_port($name)
  }
}
if {[llength $clk_inputs] > 0 && [llength $clk_outputs] > 0} {
  set_false_path -hold -from $clk_inputs -to $clk_outputs
}

# ============================================================================
# Reset release and test mode
# ============================================================================

# The reset release keeps the input delay of its budget and is timed as
# recovery and removal at the flops. Before placement the reset net is not
# yet buffered, so there only data pins are timed.
if {$before_placement} {
  # Unbuffered reset gives no meaningful recovery time before placement
  set_false_path -from [get_ports rst_ni]
}

set test_mode [get_ports -quiet test_mode_i]
if {[llength $test_mode] > 0} {
  set_input_delay -max $internal_max -clock clk $test_mode
  set_input_delay -min $input_min -clock clk $test_mode
  # Scan test mode is static in operation and only selects the reset bypass
  set_false_path -from $test_mode
}

# ============================================================================
# JTAG and the TAP crossing
# ============================================================================

set jtag_inputs  [get_ports -quiet {tms_i tdi_i}]
set jtag_outputs [get_ports -quiet {tdo_o tdo_oe_o}]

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
  # Fabric reset level enters the TAP status through a two-flop synchronizer
  set_false_path -from [get_clocks clk] -to [get_cells -hierarchical *u_abort_sync*meta_q*]
  # Fabric reset asserts TCK registers asynchronously and is released by a TCK reset synchronizer
  set_false_path -from [get_clocks clk] -to [all_registers -clock tck -async_pins]
}
