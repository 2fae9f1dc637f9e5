#!/usr/bin/env bash
# =============================================================================
# coverage.sh : benches in Verilator, with RTL line and branch coverage
# =============================================================================
#
# Usage: coverage.sh LIST [LIST ...]        coverage over every line of the lists
#        coverage.sh --test TEST SEED BUILD  one test, in the same build
# Environment: OUT, JOBS (builds), RUN_JOBS (runs), COV_TIMEOUT (seconds a
# run), COV_OPT (C++ optimization), VL_OPT (Verilator optimization),
# COVERAGE (0 for builds without coverage, in a folder of their own)
#
# List lines are "test seed build [xfail]", as for run_regression.sh. Each
# bench is built once per build option and each line runs as its own process
# of that binary. A failed build or run fails the whole, and its figures are
# then marked incomplete. Known issues run too, but their data is not merged.

set -u -o pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
script=$root/dv/coverage.sh
coverage=${COVERAGE:-1}
if ((coverage)); then
  out=$(realpath -m "${OUT:-$root/build}/coverage")
else
  out=$(realpath -m "${OUT:-$root/build}/verilator")
fi
jobs=${JOBS:-$(nproc)}
run_jobs=${RUN_JOBS:-$jobs}
limit=${COV_TIMEOUT:-1800}
opt=${COV_OPT:--O1}
VL_OPT=${VL_OPT:-}
export COVERAGE=$coverage OUT=${OUT:-$root/build}

# =============================================================================
# Bench of a list line
# =============================================================================
bench_of() {
  local test=$1 build=$2
  if [[ $test == unit_* ]]; then
    echo "${test#unit_}_$build"
  else
    echo "top_$build"
  fi
}

# =============================================================================
# Build one bench
# =============================================================================
build_bench() {
  local key=$1
  local bench=${key%_*} build=${key##*_}
  local dir=$out/build/$key
  local top defines=() files=()

  if [[ $bench == top ]]; then
    top=tb_top
    if [[ $build == min ]]; then
      files+=(-F "$root/rtl/vd_ddrc_min.f")
    else
      files+=(-F "$root/rtl/vd_ddrc.f")
    fi
    files+=(-F "$root/dv/tb/tb.f")
  else
    top=tb_$bench
    [[ $build == min ]] && defines+=(+define+VD_BUILD_MIN)
    files+=(-F "$root/dv/unit/$bench/tb.f")
  fi

  # One build of a bench at a time, and none while its binary is current
  mkdir -p "$out/build"
  exec 9>"$out/build/$key.lock"
  flock 9
  if [[ -x $dir/obj/vtb ]] && grep -q '^pass' "$dir/status" 2>/dev/null \
    && [[ -z $(find "$root/rtl" "$root/dv" -newer "$dir/obj/vtb" \
      \( -name '*.sv' -o -name '*.svh' -o -name '*.f' \) | head -n 1) ]]; then
    return 0
  fi

  # Verilator and its make skip the files that are already current, so a
  # build cut short goes on where it stopped
  mkdir -p "$dir"
  rm -f "$dir/status"
  local start=$SECONDS

  # Verilate. The testbench keeps its large tasks out of line
  # (no_inline_task), so that no process becomes one huge C++ function.
  # Those tasks use module state, which Verilator flags as IMPURE although
  # it simulates them correctly.
  local cov=()
  ((coverage)) && cov=(--coverage-line --coverage-user)
  if ! verilator --cc --exe --main --timing --assert $VL_OPT "${cov[@]}" \
    --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style -Wno-IMPURE \
    --top-module "$top" -Mdir "$dir/obj" -o vtb \
    "${defines[@]}" "${files[@]}" >"$dir/build.log" 2>&1; then
    echo "fail verilate $((SECONDS - start))" >"$dir/status"
    return 1
  fi

  # Compile, sharing the job slots of the calling make
  if ! make -C "$dir/obj" -f "V$top.mk" \
    OPT_FAST="$opt" OPT_SLOW=-O0 OPT_GLOBAL="$opt" >>"$dir/build.log" 2>&1; then
    echo "fail compile $((SECONDS - start))" >"$dir/status"
    return 1
  fi

  echo "pass build $((SECONDS - start))" >"$dir/status"
}

# =============================================================================
# Run one list line
# =============================================================================
run_line() {
  local test=$1 seed=$2 build=$3 flag=$4
  local key dir bin rc verdict args=()
  key=$(bench_of "$test" "$build")
  dir=$out/run/${test}_${build}_${seed}
  bin=$out/build/$key/obj/vtb

  rm -rf "$dir"
  mkdir -p "$dir"
  [[ $key == top_* ]] && args+=("+TEST=$test")
  local start=$SECONDS
  (cd "$dir" && timeout "$limit" "$bin" "${args[@]}" "+SEED=$seed" "+verilator+seed+$seed" \
    "+verilator+coverage+file+$dir/coverage.dat" >sim.log 2>&1 </dev/null)
  rc=$?

  # Pass only on a clean exit whose last verdict is a pass
  verdict=$(grep -E '^TEST (PASSED|FAILED)' "$dir/sim.log" | tail -n 1)
  if ((rc == 0)) && [[ $verdict == "TEST PASSED" ]] && ! grep -q '%Error' "$dir/sim.log"; then
    result=pass
  elif ((rc == 124)); then
    result=timeout
  else
    result=fail
  fi
  echo "$test $seed $build $flag $result $((SECONDS - start)) $rc" >"$dir/result"
}

case "${1:-}" in
  --build)
    build_bench "$2"
    exit
    ;;
  --run)
    run_line "$2" "$3" "$4" "$5"
    exit 0
    ;;
  --test)
    # Build on first use and again whenever a source is newer than the binary
    key=$(bench_of "$2" "$4")
    bin=$out/build/$key/obj/vtb
    if [[ ! -x $bin ]] || [[ -n $(find "$root/rtl" "$root/dv" -newer "$bin" \
      \( -name '*.sv' -o -name '*.svh' -o -name '*.f' \) | head -n 1) ]]; then
      echo "building $key in $out/build/$key"
      MAKEFLAGS=-j$jobs build_bench "$key" || { cat "$out/build/$key/status"; exit 1; }
      cat "$out/build/$key/status"
    fi
    run_line "$2" "$3" "$4" -
    name=${2}_${4}_${3}
    tail -n 5 "$out/run/$name/sim.log"
    read -r _ _ _ _ result secs rc <"$out/run/$name/result"
    echo "$2 seed $3 $4: $result (${secs}s, exit $rc), log $out/run/$name/sim.log"
    [[ $result == pass ]]
    exit
    ;;
esac

(($# > 0)) || { echo "usage: coverage.sh LIST [LIST ...]" >&2; exit 2; }

# =============================================================================
# Job lists
# =============================================================================
# Builds and runs go through make, so the C++ compiles of all benches share
# one pool of job slots. Runs have a pool of their own. Builds are kept from
# one call to the next, and every run starts afresh.
rm -rf "$out/run" "$out/annotated"
rm -f "$out"/*.txt "$out"/*.log "$out"/*.dat "$out"/*.info "$out"/*.mk
mkdir -p "$out"
cat "$@" | grep -v '^\s*#' | grep -v '^\s*$' \
  | awk '{ print $1, $2, $3, ($4 == "" ? "-" : $4) }' >"$out/lines.txt"

while read -r test seed build flag; do
  bench_of "$test" "$build"
done <"$out/lines.txt" | sort -u | sort -s -t_ -k1,1 -r >"$out/benches.txt"

{
  echo ".PHONY: all"
  echo "all:"
  while read -r key; do
    echo "all: build-$key"
    echo ".PHONY: build-$key"
    echo "build-$key:"
    echo "	+@bash $script --build $key"
  done <"$out/benches.txt"
} >"$out/builds.mk"

{
  echo ".PHONY: all"
  echo "all:"
  while read -r test seed build flag; do
    key=$(bench_of "$test" "$build")
    name=${test}_${build}_${seed}
    echo "all: $out/run/$name/result"
    echo "$out/run/$name/result: $out/build/$key/obj/vtb"
    echo "	@bash $script --run $test $seed $build $flag"
  done <"$out/lines.txt"
} >"$out/runs.mk"

# =============================================================================
# Builds and runs
# =============================================================================
start=$SECONDS
echo "coverage: $(wc -l <"$out/lines.txt") runs, $jobs build jobs, $run_jobs run jobs, output in $out"
env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -k -j "$jobs" -f "$out/builds.mk" all >"$out/builds.log" 2>&1
build_secs=$((SECONDS - start))
env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -k -j "$run_jobs" -f "$out/runs.mk" all >"$out/runs.log" 2>&1
run_secs=$((SECONDS - start - build_secs))

problems=0
while read -r key; do
  state=none step=build secs=0
  [[ -f $out/build/$key/status ]] && read -r state step secs <"$out/build/$key/status"
  if [[ $state == pass ]]; then
    echo "BUILT  $key (${secs}s)"
  else
    echo "FAIL   $key: $step failed, log $out/build/$key/build.log"
    problems=$((problems + 1))
  fi
done <"$out/benches.txt"

data=()
while read -r test seed build flag; do
  name=${test}_${build}_${seed}
  if [[ ! -f $out/run/$name/result ]]; then
    echo "FAIL   $test seed $seed $build: not run, its bench did not build"
    problems=$((problems + 1))
    continue
  fi
  read -r _ _ _ _ result secs rc <"$out/run/$name/result"
  log=$out/run/$name/sim.log
  if [[ $flag == xfail ]]; then
    if [[ $result == pass ]]; then
      echo "XPASS  $test seed $seed $build (${secs}s): listed as a known issue but passed"
      problems=$((problems + 1))
    else
      echo "XFAIL  $test seed $seed $build (${secs}s): known issue, data not merged"
    fi
  elif [[ $result == pass ]]; then
    echo "PASS   $test seed $seed $build (${secs}s)"
    data+=("$out/run/$name/coverage.dat")
  else
    echo "FAIL   $test seed $seed $build (${secs}s, $result, exit $rc), log $log"
    problems=$((problems + 1))
  fi
done <"$out/lines.txt"

# =============================================================================
# Merge and report
# =============================================================================
((${#data[@]} > 0)) || { echo "coverage: no passing run to merge"; exit 1; }
verilator_coverage --write "$out/merged.dat" "${data[@]}" >"$out/merge.log" 2>&1 \
  || { echo "coverage: merge failed, log $out/merge.log"; exit 1; }
verilator_coverage --write-info "$out/coverage.info" "$out/merged.dat" >>"$out/merge.log" 2>&1
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" \
  >>"$out/merge.log" 2>&1
cat "$out"/build/*/obj/*__ver.d | tr ' ' '\n' | grep -E '\.svh?$' | sort -u >"$out/sources.txt"

echo
if ((problems > 0)); then
  echo "INCOMPLETE: $problems builds or runs failed, so the figures below cover the passing runs only"
fi
python3 "$root/dv/coverage_report.py" --root "$root" --data "$out/merged.dat" \
  --waivers "$root/dv/coverage_waivers.txt" --sources "$out/sources.txt" \
  --uncovered "$out/uncovered.txt" | tee "$out/report.txt"
report=$?

echo
echo "uncovered lines and arms: $out/uncovered.txt"
echo "run time: builds ${build_secs}s, runs ${run_secs}s, $((SECONDS - start))s in all"
((problems == 0 && report == 0))
