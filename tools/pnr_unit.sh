#!/usr/bin/env bash
# ============================================================================
# pnr_unit.sh  Synthesize, place and route one unit on ASAP7
# ============================================================================
#
# Usage: tools/pnr_unit.sh UNIT BUILD OUTDIR
# UNIT is a unit module (hw_access, hw_rtr, ...), BUILD small or large.
# HW_ROOT must name the repository root.

set -euo pipefail

[ $# -eq 3 ] || { echo "usage: $0 UNIT BUILD OUTDIR" >&2; exit 2; }
unit=$1
build=$2
outdir=$3

: "${HW_ROOT:?HW_ROOT must be set}"
: "${FLOW_HOME:?FLOW_HOME must be set}"
command -v laypnr >/dev/null || { echo "laypnr not found" >&2; exit 1; }

case "$build" in
  small) params=(-GMeshX=2 -GMeshY=2 -GSrams=16 -GFuseRecords=32) ;;
  large) params=(-GMeshX=4 -GMeshY=4 -GSrams=64 -GFuseRecords=128) ;;
  *) echo "unknown build $build" >&2; exit 2 ;;
esac

# Module and parameters of each unit. hw_ni_hub is the NI of the hub's
# controller port, which holds the SCAN packet buffer.
module=$unit
case "$unit" in
  hw_access|hw_alloc) unit_params=("${params[@]}") ;;
  hw_sched|hw_pdma)   unit_params=("${params[@]:0:2}") ;;
  hw_lrc|hw_tile)     unit_params=("${params[2]}") ;;
  hw_ni_hub)          module=hw_ni; unit_params=(-GHubMode=1 -GEpPort=1) ;;
  *)                  unit_params=() ;;
esac

# The layout constraints read the unit's budgets by these names
export HW_LAYOUT_UNIT="$unit" HW_BUILD="$build"

mkdir -p "$outdir"
outdir=$(realpath "$outdir")
rm -f "$outdir/corners.rpt" "$outdir/route.json" "$outdir/equivalence.rpt"
start=$(date +%s)

# ============================================================================
# Synthesis
# ============================================================================

files=$outdir/files.f
{
  echo "-f \${HW_ROOT}/rtl/hw_top.f"
} > "$files"

rm -rf "$outdir/stages"
"$HW_ROOT/tools/synth_block.sh" "${unit_params[@]}" -s "$outdir/stages" "$module" "$files" \
  "$HW_ROOT/syn/layout/hw_unit.sdc" "$outdir/synth" > "$outdir/synth.log" 2>&1 || {
  tail -n 20 "$outdir/synth.log"
  echo "FAIL synthesis of $unit ($build)" >&2
  exit 1
}
grep -E '^(worst slack|PASS|run time)' "$outdir/synth.log" || true

# ============================================================================
# Layout
# ============================================================================

cores=${NUM_CORES:-$(nproc)}
flow=(
  make -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG="$HW_ROOT/syn/layout/config.mk"
  WORK_HOME="$outdir/flow"
  HW_UNIT="$module" HW_BUILD="$build" HW_NETLIST="$outdir/synth/$module.v"
  OPENROAD_EXE=/usr/local/bin/laypnr
  NUM_CORES="$cores"
)
"${flow[@]}" finish > "$outdir/flow.log" 2>&1 || {
  tail -n 40 "$outdir/flow.log"
  echo "FAIL layout of $unit ($build)" >&2
  exit 1
}

# Slack of both corners, routed nets, cells and area
"${flow[@]}" run RUN_SCRIPT="$HW_ROOT/syn/layout/corners.tcl" > "$outdir/corners.log" 2>&1 || {
  tail -n 20 "$outdir/corners.log"
  echo "FAIL corner report of $unit ($build)" >&2
  exit 1
}

# Reports where the checker reads them
base=$outdir/flow
design=${module}_${build}
cp "$base/reports/asap7/$design/base/6_corners.rpt" "$outdir/corners.rpt"
cp "$base/logs/asap7/$design/base/5_2_route.json" "$outdir/route.json"

# ============================================================================
# Equivalence of the routed netlist and the RTL
# ============================================================================

# The checker refuses inputs in its working folder, so they go one below
eqdir=$outdir/eqcheck
rm -rf "$eqdir"
mkdir -p "$eqdir/in"

# The inner stages of synthesis guide the search. Without them the large
# scheduler's admitted cost sum (16 costs added) stayed undecided after 1,200 s.
mv "$outdir/stages" "$eqdir/in/stages"
libdir=$FLOW_HOME/platforms/asap7/lib/NLDM
macro_libs=("$libdir/fakeram7_64x256.lib" "$libdir/fakeram7_128x64.lib")

# RAM macros stay cells of their library in the reference and are compared at
# their pins
gatesyn ref --top "$module" "${unit_params[@]}" --ignore-assertions \
  --lib "${macro_libs[0]}" --lib "${macro_libs[1]}" \
  -o "$eqdir/in/ref.v" --findings "$eqdir/in/ref.found" \
  -f "$HW_ROOT/rtl/hw_top.f" > "$eqdir/ref.log" 2>&1 || {
  tail -n 20 "$eqdir/ref.log"
  echo "FAIL reference of $unit ($build)" >&2
  exit 1
}
cp "$base/results/asap7/$design/base/6_final.v" "$eqdir/in/net.v"

libs="'$libdir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib'"
for kind in INVBUF_RVT_SS_nldm_220122 SIMPLE_RVT_SS_nldm_211120 AO_RVT_SS_nldm_211120 OA_RVT_SS_nldm_211120; do
  libs="$libs, '$libdir/asap7sc7p5t_$kind.lib.gz'"
done
for lib in "${macro_libs[@]}"; do
  libs="$libs, '$lib'"
done
clocks="'clk_i'"
grep -q 'input tck_i;' "$eqdir/in/net.v" && clocks="$clocks, 'tck_i'"

# Registers are free to be merged or moved by resizing; glitches on the two
# clocks are left to timing, since a crossing design cannot keep the rule.
cat > "$eqdir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$module'
verilog_design2_top: '$module'
liberty_files: [$libs]
mode: replace
golden_x: free
coarse_cells: true
clock: [$clocks]
control_rule: off
budget_wall_s: 1200
hints: ['in/stages']
JOB
# The checker reads a neutral line: proved only on exit 0 with the verdict
(cd "$eqdir" && eqcheck --config job.yaml > eqcheck.log 2>&1) && verdict=0 || verdict=$?
verdict_line=$(grep 'Verdict' "$eqdir/eqcheck.log" | tail -n 1 || true)
if [ "$verdict" -eq 0 ] && [[ "$verdict_line" == *"Verdict: EQUIVALENT"* ]]; then
  echo "equivalence proved" > "$outdir/equivalence.rpt"
else
  echo "equivalence not proved: ${verdict_line:-no verdict}, exit $verdict" > "$outdir/equivalence.rpt"
  cat "$outdir/equivalence.rpt"
  echo "FAIL equivalence of $unit ($build): exit $verdict" >&2
  exit 1
fi

echo "run time $(( $(date +%s) - start )) s"
