#!/usr/bin/env bash
# ============================================================================
# synth_block.sh  Synthesize and time one block on ASAP7, slow corner
# ============================================================================
#
# Usage: tools/synth_block.sh TOP FILELIST SDC OUTDIR
# HW_ROOT must name the repository root; the file list refers to it.

set -euo pipefail

if [ $# -ne 4 ]; then
  echo "usage: $0 TOP FILELIST SDC OUTDIR" >&2
  exit 2
fi

top=$1
filelist=$2
sdc=$3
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

for lib in "${libs[@]}"; do
  [ -f "$lib" ] || { echo "missing library $lib" >&2; exit 1; }
done
command -v gatesyn >/dev/null || { echo "gatesyn not found" >&2; exit 1; }

mkdir -p "$outdir"
script=$outdir/$top.tcl

# Sources and include folders of a file list, nested lists followed
sources=()
includes=()
read_list() {
  local list=$1 word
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

# Cells left out as in the ASAP7 platform of the layout flow
{
  for lib in "${libs[@]}"; do
    echo "read_liberty $lib"
  done
  echo "set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}"
  echo "set_design_rules -same_polarity"
  echo "set_thread_count 2"
  printf 'read_rtl -top %s -define SYNTHESIS -ignore_assertions' "$top"
  for dir in "${includes[@]}"; do
    printf ' -include %s' "$dir"
  done
  printf ' %s' "${sources[@]}"
  echo
  echo "read_sdc $sdc"
  echo "synthesize"
  echo "report_results"
  echo "report_cell_usage"
  echo "report_checks -path_delay max -path_count 3 -format full"
  echo "report_checks -path_delay max -path_count 1 -from [all_registers -clock_pins] -to [all_registers -data_pins]"
  echo "report_checks -path_delay min -path_count 1"
  echo "report_worst_slack -max"
  echo "report_worst_slack -min"
  echo "write_netlist $outdir/$top.v"
} > "$script"

gatesyn "$script" 2>&1 | tee "$outdir/$top.log"

# A missed clock fails the step; so does a run that printed no slack
slack=$(awk '/^worst slack/ {print $3; exit}' "$outdir/$top.log")
if [ -z "$slack" ]; then
  echo "FAIL synthesis of $top: no slack reported" >&2
  exit 1
fi
if awk -v s="$slack" 'BEGIN {exit !(s < 0)}'; then
  echo "FAIL synthesis of $top: worst setup slack $slack ps" >&2
  exit 1
fi
echo "PASS synthesis of $top: worst setup slack $slack ps"
