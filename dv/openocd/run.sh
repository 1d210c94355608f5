#!/bin/sh
# ============================================================================
# run.sh  Build the TAP testbench and drive it from OpenOCD
# ============================================================================

here=$(cd "$(dirname "$0")" && pwd)
HW_ROOT=${HW_ROOT:-$(cd "$here/../.." && pwd)}
export HW_ROOT
build=${BUILD_DIR:-$HW_ROOT/build/openocd}
openocd=${OPENOCD:-openocd}

fail() {
  echo "FAIL openocd: $1"
  exit 1
}

mkdir -p "$build" || fail "no build folder"
command -v verilator >/dev/null 2>&1 || fail "verilator not found"
command -v "$openocd" >/dev/null 2>&1 || fail "openocd not found"
[ -f "$HW_ROOT/rtl/hw_top.f" ] || fail "rtl/hw_top.f missing"

# Simulation with the server compiled in
verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style \
  --output-split 3000 --output-split-cfuncs 300 -j "$(nproc)" \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
  -f "$HW_ROOT/rtl/hw_top.f" -f "$HW_ROOT/dv/models/macros.f" \
  "$here/tb_openocd.sv" "$here/hw_bitbang.c" \
  --top-module tb_openocd -Mdir "$build/obj" >"$build/build.log" 2>&1 ||
  fail "simulation build failed, see $build/build.log"

# Server up, then the client; each is bounded in time
attempt=0
while [ $attempt -lt 3 ]; do
  attempt=$((attempt + 1))
  port=$((20000 + ($$ * 7 + attempt * 101) % 30000))
  rm -f "$build/sim.log" "$build/openocd.log"
  "$build/obj/Vtb_openocd" +PORT=$port >"$build/sim.log" 2>&1 &
  sim_pid=$!

  waited=0
  while [ $waited -lt 100 ]; do
    grep -q "listening on" "$build/sim.log" 2>/dev/null && break
    kill -0 $sim_pid 2>/dev/null || break
    sleep 0.2
    waited=$((waited + 1))
  done
  if grep -q "listening on" "$build/sim.log"; then
    break
  fi
  kill $sim_pid 2>/dev/null
  wait $sim_pid 2>/dev/null
  sim_pid=""
done
[ -n "$sim_pid" ] || fail "simulation never listened, see $build/sim.log"

HW_BITBANG_PORT=$port timeout 120 "$openocd" -f "$here/hw_tap.cfg" >"$build/openocd.log" 2>&1
client_status=$?

# The server ends on its own once the client has gone
waited=0
while kill -0 $sim_pid 2>/dev/null && [ $waited -lt 150 ]; do
  sleep 0.2
  waited=$((waited + 1))
done
if kill -0 $sim_pid 2>/dev/null; then
  kill $sim_pid
  wait $sim_pid 2>/dev/null
  fail "simulation did not end, see $build/sim.log"
fi
wait $sim_pid
sim_status=$?

# Results
[ $client_status -eq 0 ] || fail "openocd exited with $client_status, see $build/openocd.log"
[ $sim_status -eq 0 ] || fail "simulation exited with $sim_status, see $build/sim.log"
grep -q "session ended" "$build/sim.log" || fail "simulation ended early, see $build/sim.log"
grep -q "HW_IDCODE 0x14850001" "$build/openocd.log" || fail "IDCODE not read"
for code in 0 1 2 3 4 5 6 7 8 9 a b c d e f; do
  case $code in
    1) expected=32 ;;
    8) expected=44 ;;
    *) expected=1 ;;
  esac
  grep -q "HW_IR code=0x$code length=$expected expected=$expected" "$build/openocd.log" ||
    fail "instruction 0x$code does not select a $expected-bit register"
done
grep -q "HW_RESULT PASS" "$build/openocd.log" || fail "OpenOCD checks failed"
echo "PASS openocd"
