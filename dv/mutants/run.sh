#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy and run its test
# =============================================================================
#
# Usage: run.sh [ID ...]   (default: every row of mutants.tsv)
# A row is killed only when its test fails inside the simulation. A copy that
# does not build, or a run stopped by the wall-clock limit, counts as no kill.

set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
work=${OUT:-$root/build}/mutants
jobs=${JOBS:-$(nproc)}
mkdir -p "$work"
: >"$work/results.tsv"

run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && git ls-files -z | xargs -0 cp --parents -t "$copy")
  local text
  text=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//')
  if [[ $text != "$old" ]]; then
    echo -e "$id\tstale\tline no longer holds the old text" >>"$work/results.tsv"
    return
  fi
  python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
indent = lines[line - 1][: len(lines[line - 1]) - len(lines[line - 1].lstrip())]
lines[line - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  if ! (cd "$copy" && verilator --lint-only -Wno-fatal --top-module vd_ddrc -F rtl/vd_ddrc.f >build.log 2>&1); then
    echo -e "$id\tbuild-error\tno kill" >>"$work/results.tsv"
    return
  fi
  (cd "$copy" && timeout 900 make --no-print-directory test TEST="$test" SEED=1 OUT="$copy/build" >test.log 2>&1)
  local status=$?
  if ((status == 124)); then
    echo -e "$id\ttimeout\tno kill" >>"$work/results.tsv"
  elif tail -n 5 "$copy/test.log" | grep -q '^TEST PASSED'; then
    echo -e "$id\tsurvived\t$test" >>"$work/results.tsv"
  else
    echo -e "$id\tkilled\t$test" >>"$work/results.tsv"
  fi
  rm -rf "$copy/build"
}
export -f run_row
export work root

tail -n +2 "$table" | while IFS=$'\t' read -r id file line old new test; do
  if (($# == 0)) || [[ " $* " == *" $id "* ]]; then
    printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
  fi
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_row "$@"' _

sort "$work/results.tsv"
killed=$(grep -c $'\tkilled\t' "$work/results.tsv")
total=$(wc -l <"$work/results.tsv")
echo "$killed killed of $total"
