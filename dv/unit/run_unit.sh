#!/usr/bin/env bash
# usage: run_unit.sh UNIT SEED FILE...
# builds tb_UNIT from dv/unit/UNIT and the files given (relative to the repository) and runs
# it; the last line is the testbench's "N passed, N failed"
# UNIT_BUILD_ONLY=1 stops after the build, with a zero exit status only when it built
set -euo pipefail
if [ $# -lt 3 ]; then
  echo "usage: $0 UNIT SEED FILE..."
  echo "0 passed, 1 failed"
  exit 1
fi
unit=$1
seed=$2
shift 2
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-$root/build}/$unit
top=tb_$unit
mkdir -p "$build"

# absolute paths, because verilator looks up relative file names in -I folders first
files=()
for file in "$@"; do files+=("$root/$file"); done

if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique -j "${NPROC:-2}" -CFLAGS -O1 \
  -I"$root/rtl" -I"$root/dv/unit/$unit" --top-module "$top" -Mdir "$build/obj" \
  "${files[@]}" >"$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi
[ "${UNIT_BUILD_ONLY:-0}" = 1 ] && exit 0

status=0
"$build/obj/V$top" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +verilator+quiet >"$build/run.log" 2>&1 || status=$?
grep -v -E -e '^- ' -e '^[0-9]+ passed, [0-9]+ failed$' "$build/run.log" || true
result=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/run.log" | tail -n 1 || true)
if [ -z "$result" ]; then
  echo "testbench stopped early (exit $status)"
  echo "0 passed, 1 failed"
  exit 1
fi
echo "$result"
[ "$status" -eq 0 ] && [[ "$result" == *" 0 failed" ]]
