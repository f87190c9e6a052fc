#!/bin/sh
# builds and runs the observation buffer unit testbench; the last line is "N passed, N failed"
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD:-$root/build}/ob
mkdir -p "$build"

if ! verilator --binary --assert --timing -Wno-fatal -Wno-WIDTH -Wno-UNUSED \
  --x-initial unique --x-assign unique -j "${NPROC:-2}" -CFLAGS -O1 \
  -I"$root/rtl" --top-module tb_ob -Mdir "$build/obj" \
  "$root/rtl/mpf_link_ob.v" "$root/rtl/sva/mpf_link_ob_checker.sv" \
  "$root/dv/unit/ob/tb_ob.sv" >"$build/build.log" 2>&1; then
  tail -30 "$build/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

"$build/obj/Vtb_ob" +verilator+rand+reset+2 +verilator+seed+11 >"$build/run.log" 2>&1 || true
grep -v "^- " "$build/run.log" | grep -v "passed, .* failed" || true
summary=$(grep "passed, .* failed" "$build/run.log" || true)
if [ -z "$summary" ]; then
  echo "simulation stopped before the end (assertion or error above)"
  echo "0 passed, 1 failed"
  exit 1
fi
echo "$summary"
case "$summary" in
  *", 0 failed") ;;
  *) exit 1 ;;
esac
