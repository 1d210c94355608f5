#!/usr/bin/env bash
# ============================================================================
# synth_block.sh  Synthesize and time one block on ASAP7, slow corner
# ============================================================================
#
# Usage: tools/synth_block.sh [-GNAME=VALUE]... [-u UNIT]... [-s STAGES] TOP FILELIST SDC OUTDIR
# HW_ROOT must name the repository root; the file list refers to it. STAGES
# is a folder for the inner stages that guide the equivalence checker.
# SYNTH_SEED, when set and not 0, is the synthesis seed.

set -euo pipefail

usage() {
  echo "usage: $0 [-GNAME=VALUE]... [-u UNIT]... [-s STAGES] TOP FILELIST SDC OUTDIR" >&2
  exit 2
}

params=()
units=()
stages=
while [ $# -gt 0 ]; do
  case "$1" in
    -G?*=*) params+=("${1#-G}"); shift ;;
    -u) [ $# -ge 2 ] || usage; units+=("$2"); shift 2 ;;
    -s) [ $# -ge 2 ] || usage; stages=$(realpath -m "$2"); shift 2 ;;
    -*) usage ;;
    *) break ;;
  esac
done
[ $# -eq 4 ] || usage

top=$1
filelist=$2
sdc=$(realpath "$3")
outdir=$4

: "${HW_ROOT:?HW_ROOT must be set}"
: "${FLOW_HOME:?FLOW_HOME must be set}"

libdir=$FLOW_HOME/platforms/asap7/lib/NLDM
corner=RVT_SS
libs=(
  "$libdir/asap7sc7p5t_SEQ_${corner}_nldm_220123.lib"
  "$libdir/asap7sc7p5t_INVBUF_${corner}_nldm_220122.lib.gz"
  "$libdir/asap7sc7p5t_SIMPLE_${corner}_nldm_211120.lib.gz"
  "$libdir/asap7sc7p5t_AO_${corner}_nldm_211120.lib.gz"
  "$libdir/asap7sc7p5t_OA_${corner}_nldm_211120.lib.gz"
)

[ -f "$sdc" ] || { echo "missing constraints $sdc" >&2; exit 1; }
command -v gatesyn >/dev/null || { echo "gatesyn not found" >&2; exit 1; }

mkdir -p "$outdir"
outdir=$(realpath "$outdir")
script=$outdir/$top.tcl
log=$outdir/$top.log
start=$(date +%s)

# ============================================================================
# Sources
# ============================================================================

# Sources and include folders of a file list, nested lists followed
sources=()
includes=()
read_list() {
  local list=$1 word rest
  [ -f "$list" ] || { echo "missing file list $list" >&2; exit 1; }
  while read -r word rest; do
    word=${word//\$\{HW_ROOT\}/$HW_ROOT}
    rest=${rest//\$\{HW_ROOT\}/$HW_ROOT}
    case "$word" in
      ""|//*|\#*) ;;
      -f|-F) read_list "$rest" ;;
      +incdir+*) includes+=("${word#+incdir+}") ;;
      *) sources+=("$word") ;;
    esac
  done < "$list"
}
read_list "$filelist"
[ ${#sources[@]} -gt 0 ] || { echo "no sources in $filelist" >&2; exit 1; }

# Macros named in the sources, read after the cells since the first library
# sets the time unit
macros=$(grep -ohE '\bfake(ram|regfile)[0-9]*_[0-9]+x[0-9]+\b' "${sources[@]}" | sort -u || true)
for macro in $macros; do
  libs+=("$libdir/$macro.lib")
done

for lib in "${libs[@]}"; do
  [ -f "$lib" ] || { echo "missing library $lib" >&2; exit 1; }
done

# Units are kept by name patterns, with ? for the last letter. A pattern that
# fits no module only warns where an exact name would stop the run, so units
# that are not yet instantiated do no harm.
kept=()
for unit in "${units[@]}"; do
  kept+=("${unit%?}?")
done

# ============================================================================
# Synthesis script
# ============================================================================

# Cells left out as in the ASAP7 platform of the layout flow
{
  for lib in "${libs[@]}"; do
    echo "read_liberty $lib"
  done
  echo "set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}"
  echo "set_design_rules -same_polarity"
  echo "set_thread_count 2"
  if [ ${#kept[@]} -gt 0 ]; then
    echo "set_keep_hierarchy {${kept[*]}}"
  fi
  printf 'read_rtl -top %s -define SYNTHESIS -ignore_assertions' "$top"
  for param in "${params[@]}"; do
    printf ' -parameter %s' "$param"
  done
  for dir in "${includes[@]}"; do
    printf ' -include %s' "$dir"
  done
  printf ' %s' "${sources[@]}"
  echo
  echo "read_sdc $sdc"

  echo "set top $top"
  echo "set outdir $outdir"
  echo "set units {${units[*]}}"

  # Module of each kept unit instance, named before the netlist is flat
  cat <<'EOF'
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
EOF

  # A seed other than 0 meets the gates in another order, for a second draw
  # of the same sources
  seed_option=
  if [ "${SYNTH_SEED:-0}" != 0 ]; then
    seed_option=" -seed $SYNTH_SEED"
  fi
  echo "synthesize${seed_option}${stages:+ -stages $stages}"
  echo "report_results"
  echo "report_cell_usage > $outdir/cell_usage.rpt"
  echo "report_checks -path_delay max -path_count 3 -format full"
  echo "report_checks -path_delay max -path_count 1 -from [all_registers -clock_pins] -to [all_registers -data_pins]"

  # Cells and worst slack per unit and clock. A cell or pin belongs to the
  # innermost kept unit instance that its name begins with, else to the top.
  cat <<'EOF'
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
EOF
  echo "report_worst_slack -max"
  echo "write_netlist $outdir/$top.v"
} > "$script"

# Data pins only before placement, since the reset nets are not yet buffered
export HW_RESETS_UNBUFFERED=1
gatesyn "$script" 2>&1 | tee "$log"

# ============================================================================
# Results
# ============================================================================

fail=0
if grep -q 'FLOW-042' "$log"; then
  echo "FAIL synthesis of $top: a clock was relaxed (FLOW-042)" >&2
  fail=1
fi

# A missed clock fails the step; so does a run that printed no slack
slack=$(awk '/^worst slack/ {print $3; exit}' "$log")
if [ -z "$slack" ]; then
  echo "FAIL synthesis of $top: no slack reported" >&2
  exit 1
fi

if [ ${#units[@]} -gt 0 ]; then
  echo
  cat "$outdir/units.txt"
fi

echo "run time $(( $(date +%s) - start )) s"

if awk -v s="$slack" 'BEGIN {exit !(s < 0)}'; then
  echo "FAIL synthesis of $top: worst setup slack $slack ps" >&2
  exit 1
fi
[ $fail -eq 0 ] || exit 1
echo "PASS synthesis of $top: worst setup slack $slack ps"
