#!/usr/bin/env bash
set -u
list=$1
out=$2
jobs=${JOBS:-$(nproc)}
here=$(dirname "$0")

rm -rf "$out/dat" "$out/log" "$out/annotated"
mkdir -p "$out/obj" "$out/dat" "$out/log"

# RUNS AND BUILDS
# Every list line without xfail is a run. A build is one (filelist, top) pair.
grep -Ev '^\s*(#|$)' "$list" | awk '$5 != "xfail" {print $1, $2, $3, $4}' > "$out/runs.txt"
awk '{print $1, $2}' "$out/runs.txt" | sort -u > "$out/builds.txt"
if [ ! -s "$out/runs.txt" ]; then
  echo "coverage: no runs in $list"
  exit 1
fi

build_name() {
  local path=${1%.f}
  echo "${path//\//_}-$2"
}
export -f build_name

# BUILD
# One model a build serves all its tests, which pick theirs by +test. Only rtl/ is instrumented,
# so the testbench, the RAM models and the unit benches add no points. Chip models are built
# one at a time with COV_BUILD_JOBS compile jobs, because the chip's front end alone takes about
# 5 GB. Its C++ is about 500 MB, most of it one function per instance of the sRGB encode table,
# so it is split and compiled in about 40 groups without optimization. By default Verilator
# joins it into one file per compile job, and two such files took 4 to 5 GB each in the
# compiler. Verilator stops on the testbench helpers that take arrays by reference and read the
# models' state (IMPURE), so that warning is off.
build_one() {
  local flist=$1 top=$2 out=$3 threads=$4 vlt=$5
  local name log start
  name=$(build_name "$flist" "$top")
  log="$out/log/build-$name.log"
  start=$(date +%s)
  # COV_REUSE=1 keeps a model that was built before, to run more tests on it
  if [ "${COV_REUSE:-0}" = 1 ] && [ -x "$out/obj/$name/V$top" ]; then
    echo "BUILT $name (reused)"
    return
  fi
  if verilator --binary --timing --assert --coverage-line --coverage-user \
       -Wno-fatal -Wno-lint -Wno-style -Wno-IMPURE -Wno-UNOPTFLAT --x-assign unique \
       --x-initial unique -fno-inline -fno-dfg --output-split 20000 --output-split-cfuncs 2000 \
       --output-groups "${COV_OUTPUT_GROUPS:-40}" \
       -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 \
       --build-jobs "$threads" -f "$flist" "$vlt" --top-module "$top" \
       -Mdir "$out/obj/$name" >"$log" 2>&1 && [ -x "$out/obj/$name/V$top" ]; then
    echo "BUILT $name $(($(date +%s) - start))s"
  else
    echo "FAIL build $name ($log)"
  fi
}
export -f build_one

chip_jobs=${COV_BUILD_JOBS:-2}
{
  grep -E '^dv/tb[^/]*\.f ' "$out/builds.txt" |
    xargs -r -P 1 -L 1 bash -c 'build_one "$1" "$2" "'"$out"'" "'"$chip_jobs"'" "'"$here/cov.vlt"'"' _
  grep -Ev '^dv/tb[^/]*\.f ' "$out/builds.txt" |
    xargs -r -P "$jobs" -L 1 bash -c 'build_one "$1" "$2" "'"$out"'" 1 "'"$here/cov.vlt"'"' _
} >"$out/build_results.txt"
sort "$out/build_results.txt"

# RUN
# A run passes on exit status 0, a "N passed, 0 failed" line and a coverage file. A run over
# COV_TIMEOUT seconds is stopped and fails.
run_one() {
  local flist=$1 top=$2 test=$3 seed=$4 out=$5
  local name id log dat
  name=$(build_name "$flist" "$top")
  id="$name-$test-$seed"
  log="$out/log/$id.log"
  dat="$out/dat/$id.dat"
  if [ ! -x "$out/obj/$name/V$top" ]; then
    echo "FAIL $id (no build)"
    return
  fi
  timeout --kill-after=10 "${COV_TIMEOUT:-3600}" "$out/obj/$name/V$top" "+test=$test" "+seed=$seed" "+verilator+seed+$seed" \
    "+verilator+coverage+file+$dat" >"$log" 2>&1
  if [ $? -eq 0 ] && grep -Eq '^[1-9][0-9]* passed, 0 failed' "$log" && [ -s "$dat" ]; then
    echo "PASS $id"
  else
    echo "FAIL $id ($log)"
  fi
}
export -f run_one

xargs -P "$jobs" -L 1 bash -c 'run_one "$1" "$2" "$3" "$4" "'"$out"'"' _ < "$out/runs.txt" |
  sort -k2 > "$out/run_results.txt"
cat "$out/run_results.txt"

# MERGE AND REPORT
status=0
shopt -s nullglob
dats=("$out"/dat/*.dat)
if [ ${#dats[@]} -eq 0 ]; then
  echo "coverage: no coverage data"
  exit 1
fi
verilator_coverage --write "$out/merged.dat" "${dats[@]}" >"$out/log/merge.log" 2>&1 || {
  echo "coverage: merge failed ($out/log/merge.log)"
  exit 1
}
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" \
  >"$out/log/annotate.log" 2>&1 || { echo "coverage: annotation failed"; status=1; }
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" \
  >>"$out/log/annotate.log" 2>&1 || { echo "coverage: lcov export failed"; status=1; }

python3 "$here/cov_report.py" --exclusions "$here/exclusions.txt" --plan doc/test_plan.rst \
  --tests "$list" --runs "$out/dat" --min "${COV_MIN:-90}" --out "$out" "$out/merged.dat" ||
  status=1
[ -s "$out/summary.txt" ] || { echo "coverage: no report"; status=1; }

built=$(grep -c '^BUILT' "$out/build_results.txt")
build_failed=$(grep -c '^FAIL' "$out/build_results.txt")
passed=$(grep -c '^PASS' "$out/run_results.txt")
failed=$(grep -c '^FAIL' "$out/run_results.txt")
echo "coverage: $built builds, $build_failed failed, $passed runs passed, $failed failed"
[ "$build_failed" -eq 0 ] && [ "$failed" -eq 0 ] || status=1
exit $status
