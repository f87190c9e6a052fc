#!/usr/bin/env bash
# Builds and runs the mpf_xlat unit testbench with assertions on.
set -euo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD:-$root/build}/xlat
seed=${SEED:-1}
mkdir -p "$build"
cd "$root"
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O1 -j 0 \
  --x-initial unique --x-assign unique \
  -Irtl --Mdir "$build/obj" --top-module tb_xlat -o tb_xlat \
  rtl/mpf_xlat_queue.v rtl/mpf_xlat_utlb.v rtl/mpf_xlat_missq.v rtl/mpf_xlat_arb.v \
  rtl/mpf_xlat_check.v rtl/mpf_xlat.v \
  rtl/sva/mpf_xlat_checker.sv dv/unit/xlat/tb_xlat.sv >"$build/build.log" 2>&1 || {
  tail -n 30 "$build/build.log"
  echo "0 passed, 1 failed"
  exit 1
}
status=0
"$build/obj/tb_xlat" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +verilator+quiet >"$build/run.log" 2>&1 || status=$?
grep -v -e '^- ' -e 'passed, [0-9]* failed$' "$build/run.log" || true
result=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/run.log" | tail -n 1)
if [ -z "$result" ]; then
  echo "testbench stopped early (exit $status)"
  echo "0 passed, 1 failed"
  exit 1
fi
echo "$result"
[ "$status" -eq 0 ] && [[ "$result" == *" 0 failed" ]]
