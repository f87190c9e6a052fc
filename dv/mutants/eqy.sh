#!/usr/bin/env bash
# Proves a surviving mutant equivalent to the design: eqy.sh ID FILE LINE OLD NEW
set -euo pipefail
id=$1 file=$2 line=$3 old=$4 new=$5
root=$(git rev-parse --show-toplevel)
work=${MUTANT_WORK:-$root/build/mutants}/eqy_$id
rm -rf "$work"
mkdir -p "$work"
cp "$root/$file" "$work/"
python3 "$root/dv/mutants/apply.py" "$work/$(basename "$file")" "$line" "$old" "$new"
sed -e "s#@root@#$root#g" -e "s#@work@#$work#g" "$root/dv/mutants/eqy/$id.eqy" >"$work/$id.eqy"
cd "$work"
eqy -j "${EQY_JOBS:-4}" -f "$id.eqy"
grep -q "PASS" "$id/status" 2>/dev/null || grep -q "Successfully proved designs equivalent" "$id/logfile.txt"
