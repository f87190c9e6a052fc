#!/usr/bin/env bash
# Applies each mutant of the table to a copy of the repository and runs its test.
# Usage: run.sh TABLE [ID ...]. A mutant is killed only when its RTL and its unit testbench build
# and its test then fails. A unit testbench that does not build around RTL that lints is a failure.
set -u
table=$1
shift
root=$(git rev-parse --show-toplevel)
work=${MUTANT_WORK:-$root/build/mutants}
jobs=${MUTANT_JOBS:-$(nproc)}
# compile jobs of each row, so that the rows side by side use the cores once
row_jobs=${MUTANT_ROW_JOBS:-$(( $(nproc) / jobs > 0 ? $(nproc) / jobs : 1 ))}
mkdir -p "$work"

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 target=$6
  local copy="$work/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && git ls-files -z | xargs -0 cp --parents -t "$copy")
  if ! python3 "$root/dv/mutants/apply.py" "$copy/$file" "$line" "$old" "$new"; then
    echo -e "$id\tline-gone"
    return
  fi
  if ! (cd "$copy" && verilator --lint-only -Wno-fatal -Wno-lint -Wno-style -f rtl/mpf_sim.f --top-module mpf_top &&
    slang -f rtl/mpf_sim.f --top mpf_top) >"$copy/build.log" 2>&1; then
    echo -e "$id\tno-build"
    return
  fi
  if ! make -C "$copy" --no-print-directory NPROC="$row_jobs" "${target/#test-unit-/build-unit-}" \
    >"$copy/test-build.log" 2>&1; then
    echo -e "$id\ttest-build-failed"
    return
  fi
  if timeout "${MUTANT_TIMEOUT:-900}" make -C "$copy" --no-print-directory NPROC="$row_jobs" "$target" \
    >"$copy/test.log" 2>&1; then
    echo -e "$id\tsurvived"
  else
    rc=$?
    if [ "$rc" -eq 124 ]; then
      echo -e "$id\ttimeout"
    else
      echo -e "$id\tkilled"
    fi
  fi
}
export -f run_one
export root work row_jobs

tail -n +2 "$table" | while IFS=$'\t' read -r id unit file line kind operator old new target status; do
  if [ "$#" -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$id"; then
    continue
  fi
  case "$status" in removed* | waived* | equivalent*) continue ;; esac
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$target"
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _ | sort >"$work/results.tsv"

cat "$work/results.tsv"
waived=$(tail -n +2 "$table" | awk -F'\t' '$10 ~ /^waived/' | wc -l)
# survivors listed in doc/known_issues.rst are reported but kept out of the verdict
known=$(tail -n +2 "$table" | awk -F'\t' '$10 ~ /^known/ {print $1}')
killed=$(grep -c $'\tkilled$' "$work/results.tsv")
gone=$(grep -cE $'\t(line-gone|no-build)$' "$work/results.tsv")
other=0
while IFS=$'\t' read -r id result; do
  case "$result" in
    killed | line-gone | no-build) ;;
    *)
      if printf '%s\n' $known | grep -qx "$id"; then
        echo "$id: $result, known survivor (doc/known_issues.rst)"
      else
        other=$((other + 1))
      fi
      ;;
  esac
done <"$work/results.tsv"
if [ "$gone" -gt 0 ]; then
  echo "mutants: $gone rows whose line is gone or that do not build; they leave the table"
fi
echo "mutants: $killed killed, $other not killed, $waived waived"
if [ "$waived" -gt 2 ]; then
  echo "mutants: more than two waived rows"
  other=$((other + 1))
fi
echo "$killed passed, $other failed"
[ "$other" -eq 0 ]
