# ============================================================================
# corners.tcl  Routed unit's slack per corner, cells and area
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Parasitics extracted once at the slow corner serve both corners
foreach corner $::env(CORNERS) {
  read_spef -corner $corner $::env(RESULTS_DIR)/6_final.spef
}

# Signal nets with two or more pins and no wire
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] == "NULL"} {
    incr unrouted
  }
}

set standard_cells 0
foreach inst [[ord::get_db_block] getInsts] {
  set type [[$inst getMaster] getType]
  if {$type eq "CORE"} {
    incr standard_cells
  }
}

set channel [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $channel "signal nets $signal_nets"
puts $channel "unrouted nets $unrouted"
puts $channel "core cells $standard_cells"
puts $channel [format "area um2 %.1f" [expr {[rsz::design_area] * 1e12}]]
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check delay} {setup max hold min} {
    set slack [expr {[sta::worst_slack_scene $scene $delay] * 1e12}]
    puts $channel [format "slack %s %s ps %.1f" $corner $check $slack]
  }

  # Reset release at the flops' reset pins, included in the slacks above
  set reset_pins [all_registers -async_pins]
  foreach {check delay} {recovery max removal min} {
    set ends [find_timing_paths -from [get_ports rst_ni] -to $reset_pins -path_delay $delay \
                -scenes $scene -group_path_count 1 -sort_by_slack]
    if {[llength $ends] > 0} {
      set slack [expr {[[lindex $ends 0] slack] * 1e12}]
      puts $channel [format "reset %s %s ps %.1f" $corner $check $slack]
    }
  }
}
close $channel
