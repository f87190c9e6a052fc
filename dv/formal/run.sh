#!/usr/bin/env bash
# Usage: run.sh BUILD_DIR TIMEOUT NAME:SBY_FILE:TASK:DEPTH
# Prints one PASS or FAIL line. Depth 0 marks an unbounded proof.
set -u
build=$1
limit=$2
IFS=: read -r name file task depth <<<"$3"

kind=unbounded
[ "$depth" != 0 ] && kind="bounded, depth $depth"
args=()
[ "$task" != - ] && args=("$task")
log="$build/$name.log"

(cd "$(dirname "$0")" && timeout "$limit" sby -f "$file.sby" -d "$build/$name" "${args[@]}") >"$log" 2>&1
rc=$?

# sby prints DONE with the status of the whole run last
status=$(grep -o 'DONE ([A-Z]*' "$log" | tail -n 1 | cut -c7-)
if [ "$rc" -eq 0 ] && [ "$status" = PASS ]; then
  echo "PASS $name ($kind)"
elif [ "$rc" -eq 124 ]; then
  echo "FAIL $name ($kind, timed out after $limit s)"
else
  echo "FAIL $name ($kind, ${status:-no result}, exit $rc)"
fi
