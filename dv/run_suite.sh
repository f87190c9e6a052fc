#!/usr/bin/env bash
# Runs the make targets given side by side, reads each one's closing "N passed, N failed" line and sums them.
# A target that exits non-zero without such a line counts as one failure.
# Usage: run_suite.sh TARGET... [-- TARGET...]. The targets after -- start once the make targets
# in SUITE_PREBUILD are built, which the targets before -- do not wait for.
set -u
build=${BUILD:-build}
mkdir -p "$build/suite"

start_target() {
  local log="$build/suite/$1.log"
  rm -f "$log" "$log.rc"
  (
    make --no-print-directory "$1" >"$log" 2>&1
    echo $? >"$log.rc"
  ) &
}

early=()
late=()
seen_late=0
for target in "$@"; do
  if [ "$target" = -- ]; then
    seen_late=1
  elif [ "$seen_late" -eq 1 ]; then
    late+=("$target")
  else
    early+=("$target")
  fi
done

# A prebuild that fails is not reported here, because the targets that need it fail with its log.
for target in "${early[@]}"; do start_target "$target"; done
if [ "${#late[@]}" -gt 0 ]; then
  if [ -n "${SUITE_PREBUILD:-}" ]; then
    # shellcheck disable=SC2086
    make --no-print-directory -j"${NPROC:-2}" $SUITE_PREBUILD >"$build/suite/prebuild.log" 2>&1 || true
  fi
  for target in "${late[@]}"; do start_target "$target"; done
fi
wait
set -- "${early[@]}" "${late[@]}"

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
