#!/bin/sh
# builds and runs the chase unit testbench; the last line is "N passed, N failed"
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD:-$root/build}/chase
mkdir -p "$build"

# absolute paths, because verilator looks up relative file names in -I folders first
if ! verilator --binary --assert --timing -Wno-fatal -Wno-WIDTH -Wno-UNUSED \
  --x-initial unique --x-assign unique -j "${NPROC:-2}" -CFLAGS -O1 \
  -I"$root/rtl" -I"$root/dv/unit/chase" \
  --top-module tb_chase -Mdir "$build/obj" \
  "$root/rtl/mpf_chase.v" "$root/rtl/mpf_ram_1r1w.v" "$root/rtl/mpf_chase_pick.v" "$root/rtl/mpf_chase_engine.v" "$root/rtl/mpf_chase_event.v" \
  "$root/rtl/mpf_chase_alloc.v" "$root/rtl/mpf_chase_walk.v" "$root/rtl/mpf_chase_report.v" \
  "$root/rtl/mpf_req.v" "$root/rtl/mpf_req_filter.v" \
  "$root/rtl/sva/mpf_chase_checker.sv" "$root/rtl/sva/mpf_req_checker.sv" \
  "$root/dv/unit/chase/tb_chase.sv" >"$build/build.log" 2>&1; then
  tail -30 "$build/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

"$build/obj/Vtb_chase" +verilator+rand+reset+2 +verilator+seed+7 >"$build/run.log" 2>&1 || true
grep -v "^- " "$build/run.log" | grep -v "passed, .* failed" || true
summary=$(grep "passed, .* failed" "$build/run.log" || true)
if [ -z "$summary" ]; then
  echo "simulation stopped before the end (assertion or error above)"
  echo "0 passed, 1 failed"
  exit 1
fi
echo "$summary"
echo "$summary" | grep -q " 0 failed"
