read_liberty /opt/orfs/flow/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
read_liberty /opt/orfs/flow/platforms/asap7/lib/NLDM/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
read_liberty /opt/orfs/flow/platforms/asap7/lib/NLDM/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
read_liberty /opt/orfs/flow/platforms/asap7/lib/NLDM/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
read_liberty /opt/orfs/flow/platforms/asap7/lib/NLDM/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
read_liberty /opt/orfs/flow/platforms/asap7/lib/NLDM/fakeram7_128x64.lib
read_liberty /opt/orfs/flow/platforms/asap7/lib/NLDM/fakeram7_64x256.lib
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_design_rules -same_polarity
set_thread_count 2
read_rtl -top hw_top -define SYNTHESIS -ignore_assertions -include /work/main/rtl/include /work/main/rtl/pkg/hw_pkg.sv /work/main/rtl/pkg/hw_reg_pkg.sv /work/main/rtl/common/hw_sync.sv /work/main/rtl/common/hw_rst_sync.sv /work/main/rtl/common/hw_clk_gate.sv /work/main/rtl/common/hw_ram_1p.sv /work/main/rtl/common/hw_fifo.sv /work/main/rtl/common/hw_rr_arb.sv /work/main/rtl/common/hw_credit_cnt.sv /work/main/rtl/common/hw_reg_answer.sv /work/main/rtl/common/hw_secded_enc.sv /work/main/rtl/common/hw_secded_dec.sv /work/main/rtl/rtr/hw_rtr_route.sv /work/main/rtl/rtr/hw_rtr_input.sv /work/main/rtl/rtr/hw_rtr_output.sv /work/main/rtl/rtr/hw_rtr.sv /work/main/rtl/ni/hw_ni_pkg.sv /work/main/rtl/ni/hw_ni_inbound.sv /work/main/rtl/ni/hw_ni_scan_buf.sv /work/main/rtl/ni/hw_ni_outbound.sv /work/main/rtl/ni/hw_ni_sink.sv /work/main/rtl/ni/hw_ni_dispatch.sv /work/main/rtl/ni/hw_ni_regs.sv /work/main/rtl/ni/hw_ni_msg.sv /work/main/rtl/ni/hw_ni.sv /work/main/rtl/tile/hw_scanhost_pkg.sv /work/main/rtl/tile/hw_scanhost_issue.sv /work/main/rtl/tile/hw_scanhost_cmp.sv /work/main/rtl/tile/hw_scanhost.sv /work/main/rtl/tile/hw_mbist_pkg.sv /work/main/rtl/tile/hw_mbist_seq.sv /work/main/rtl/tile/hw_mbist_cmp.sv /work/main/rtl/tile/hw_mbist.sv /work/main/rtl/tile/hw_bira_pkg.sv /work/main/rtl/tile/hw_bira_list.sv /work/main/rtl/tile/hw_bira_search.sv /work/main/rtl/tile/hw_bira.sv /work/main/rtl/tile/hw_lrc_pkg.sv /work/main/rtl/tile/hw_lrc_table.sv /work/main/rtl/tile/hw_lrc_mailbox.sv /work/main/rtl/tile/hw_lrc_chain.sv /work/main/rtl/tile/hw_lrc_regs.sv /work/main/rtl/tile/hw_lrc.sv /work/main/rtl/hub/hw_access_pkg.sv /work/main/rtl/hub/hw_access_tap.sv /work/main/rtl/hub/hw_access_cdc_tck.sv /work/main/rtl/hub/hw_access_cdc_clk.sv /work/main/rtl/hub/hw_access_apb.sv /work/main/rtl/hub/hw_access_regs.sv /work/main/rtl/hub/hw_access.sv /work/main/rtl/hub/hw_sched_pkg.sv /work/main/rtl/hub/hw_sched_host.sv /work/main/rtl/hub/hw_sched_fence.sv /work/main/rtl/hub/hw_sched_cluster.sv /work/main/rtl/hub/hw_sched_age.sv /work/main/rtl/hub/hw_sched_job.sv /work/main/rtl/hub/hw_sched_jq.sv /work/main/rtl/hub/hw_sched_drr.sv /work/main/rtl/hub/hw_sched_pace.sv /work/main/rtl/hub/hw_sched_stream.sv /work/main/rtl/hub/hw_sched_sink.sv /work/main/rtl/hub/hw_sched_cq.sv /work/main/rtl/hub/hw_sched_regs.sv /work/main/rtl/hub/hw_sched.sv /work/main/rtl/hub/hw_pdma_pkg.sv /work/main/rtl/hub/hw_pdma_regs.sv /work/main/rtl/hub/hw_pdma_ring.sv /work/main/rtl/hub/hw_pdma_read.sv /work/main/rtl/hub/hw_pdma_slots.sv /work/main/rtl/hub/hw_pdma_stage.sv /work/main/rtl/hub/hw_pdma_log.sv /work/main/rtl/hub/hw_pdma_write.sv /work/main/rtl/hub/hw_pdma.sv /work/main/rtl/hub/hw_alloc_pkg.sv /work/main/rtl/hub/hw_alloc_find.sv /work/main/rtl/hub/hw_alloc_store.sv /work/main/rtl/hub/hw_alloc_fuse_port.sv /work/main/rtl/hub/hw_alloc_fuse.sv /work/main/rtl/hub/hw_alloc_dist.sv /work/main/rtl/hub/hw_alloc_pipe.sv /work/main/rtl/hub/hw_alloc_settings.sv /work/main/rtl/hub/hw_alloc_regs.sv /work/main/rtl/hub/hw_alloc.sv /work/main/rtl/top/hw_tile.sv /work/main/rtl/top/hw_hub.sv /work/main/rtl/top/hw_top.sv
read_sdc /work/main/syn/hw_top.sdc
set top hw_top
set outdir /work/main/build_gate/gate/synth
set units {}
array set module_of {}
array set instances {}
foreach cell [get_cells -hierarchical -filter {is_hierarchical == true} *] {
  set module [get_property $cell ref_name]
  regsub {(__[0-9a-f]+)?(\$v?[0-9]+)?$} $module {} module
  if {[lsearch -exact $units $module] >= 0} {
    set module_of([get_full_name $cell]) $module
    incr instances($module)
  }
}
synthesize
report_results
report_cell_usage > /work/main/build_gate/gate/synth/cell_usage.rpt
report_checks -path_delay max -path_count 3 -format full
report_checks -path_delay max -path_count 1 -from [all_registers -clock_pins] -to [all_registers -data_pins]
proc unit_of {name} {
  global module_of top
  while {![info exists module_of($name)]} {
    set cut [string last / $name]
    if {$cut < 0} {
      return $top
    }
    set name [string range $name 0 [expr {$cut - 1}]]
  }
  return $module_of($name)
}

array set owned {}
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  incr owned([string range $name 0 [expr {[string last / $name] - 1}]])
}
array set cells {}
set total 0
foreach owner [array names owned] {
  incr cells([unit_of $owner]) $owned($owner)
  incr total $owned($owner)
}

set clock_names {}
foreach clock [all_clocks] {
  set clock_name [get_full_name $clock]
  lappend clock_names $clock_name
  puts "worst path of clock $clock_name"
  report_checks -path_delay max -path_count 1 -to $clock
  set file $outdir/endpoints_$clock_name.txt
  report_checks -path_delay max -path_count 100000000 -format end -to $clock > $file
  set channel [open $file]
  while {[gets $channel line] >= 0} {
    if {[regexp {^Endpoint (\S+), slack (\S+),} $line -> point slack]} {
      set key [unit_of $point],$clock_name
      if {![info exists worst($key)] || $slack < $worst($key)} {
        set worst($key) $slack
        set worst_point($key) $point
      }
    }
  }
  close $channel
}

set instances($top) 1
set channel [open $outdir/units.txt w]
set line [format "%-14s %9s %10s" Unit Instances Cells]
foreach clock_name $clock_names {
  append line [format " %12s" "Slack $clock_name"]
}
puts $channel $line
foreach unit [concat $units [list $top]] {
  if {![info exists instances($unit)]} {
    set line [format "%-14s %9s %10s" $unit absent -]
    foreach clock_name $clock_names {
      append line [format " %12s" -]
    }
    puts $channel $line
    continue
  }
  set count [expr {[info exists cells($unit)] ? $cells($unit) : 0}]
  set line [format "%-14s %9d %10d" $unit $instances($unit) $count]
  foreach clock_name $clock_names {
    set key $unit,$clock_name
    if {[info exists worst($key)]} {
      append line [format " %12.1f" $worst($key)]
    } else {
      append line [format " %12s" -]
    }
  }
  puts $channel $line
}
puts $channel [format "%-14s %9s %10d" Total "" $total]
close $channel

# Worst path of each unit and clock, in one search
set ends {}
foreach key [array names worst_point] {
  set point $worst_point($key)
  if {[string first / $point] < 0} {
    lappend ends [get_ports $point]
  } else {
    lappend ends [get_pins $point]
  }
}
set count [llength $ends]
report_checks -path_delay max -path_count $count -to $ends > $outdir/unit_paths.rpt
report_worst_slack -max
write_netlist /work/main/build_gate/gate/synth/hw_top.v
