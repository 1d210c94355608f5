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

# Cells left out as in the ASAP7 platform of the layout flow
{
  for lib in "${libs[@]}"; do
    echo "read_liberty $lib"
  done
  echo "set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}"
  echo "set_design_rules -same_polarity"
  echo "set_thread_count 2"
  echo "read_rtl -top $top -define SYNTHESIS -ignore_assertions -include $HW_ROOT/rtl/include \\"
  # File list words: include folders are given above, every other word is a source
  grep -v '^[[:space:]]*$' "$filelist" | grep -v '^+incdir' | grep -v '^//' \
    | sed "s|\${HW_ROOT}|$HW_ROOT|g; s|\$HW_ROOT|$HW_ROOT|g" | tr '\n' ' '
  echo
  echo "read_sdc $sdc"
  echo "synthesize"
  echo "report_results"
  echo "report_cell_usage"
  echo "report_checks -path_delay max -path_count 3 -format full"
  echo "report_checks -path_delay min -path_count 1"
  echo "report_worst_slack -max"
  echo "report_worst_slack -min"
  echo "write_netlist $outdir/$top.v"
} > "$script"

gatesyn "$script" 2>&1 | tee "$outdir/$top.log"
