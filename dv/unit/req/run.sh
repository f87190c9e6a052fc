#!/usr/bin/env bash
# Builds and runs the mpf_req unit testbench with assertions on.
set -euo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD:-$root/build}/req
seed=${SEED:-1}
mkdir -p "$build"
cd "$root"
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O1 -j 2 \
  --x-initial unique --x-assign unique \
  -Irtl -Idv/unit/req --Mdir "$build/obj" --top-module tb_req -o tb_req \
  rtl/mpf_req_filter.v rtl/mpf_req.v rtl/sva/mpf_req_checker.sv dv/unit/req/tb_req.sv \
  >"$build/build.log" 2>&1 || {
  tail -n 30 "$build/build.log"
  echo "0 passed, 1 failed"
  exit 1
}
status=0
"$build/obj/tb_req" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" \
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
