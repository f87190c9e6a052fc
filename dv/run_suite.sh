#!/usr/bin/env bash
# Runs the make targets given side by side, reads each one's closing "N passed, N failed" line and sums them.
# A target that exits non-zero without such a line counts as one failure.
set -u
build=${BUILD:-build}
mkdir -p "$build/suite"

# every target at once, each with its own log and exit status
for target in "$@"; do
  log="$build/suite/$target.log"
  rm -f "$log" "$log.rc"
  (
    make --no-print-directory "$target" >"$log" 2>&1
    echo $? >"$log.rc"
  ) &
done
wait

total_pass=0
total_fail=0
status=0
for target in "$@"; do
  log="$build/suite/$target.log"
  rc=$(cat "$log.rc" 2>/dev/null)
  [ -n "$rc" ] || rc=1
  line=$(grep -E '^([A-Za-z-]+: )?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "$target: no result line (exit $rc), counted as one failure; see $log"
    tail -n 20 "$log"
    total_fail=$((total_fail + 1))
    status=1
    continue
  fi
  pass=$(sed -E 's/^([A-Za-z-]+: )?([0-9]+) passed, ([0-9]+) failed.*/\2/' <<<"$line")
  fail=$(sed -E 's/^([A-Za-z-]+: )?([0-9]+) passed, ([0-9]+) failed.*/\3/' <<<"$line")
  grep -E '^(PASS|FAIL|RESULT|MEASURE)' "$log" || true
  echo "$target: $pass passed, $fail failed"
  total_pass=$((total_pass + pass))
  total_fail=$((total_fail + fail))
  if [ "$rc" -ne 0 ] && [ "$fail" -eq 0 ]; then
    echo "$target: exit $rc with no failed test, counted as one failure"
    total_fail=$((total_fail + 1))
  fi
  [ "$fail" -ne 0 ] && status=1
  [ "$rc" -ne 0 ] && status=1
done
echo "$total_pass passed, $total_fail failed"
exit $status
