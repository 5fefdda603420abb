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
# Filelists of the whole chip go first because they take longest. Only rtl/ is
# instrumented, so the testbench, the RAM models and the unit benches add no points.
# The C++ is compiled without optimization because the chip model takes far longer
# to compile than its tests take to run. Verilator stops on the testbench helpers that take
# arrays by reference and read the models' state (IMPURE), so that warning is off.
build_one() {
  local flist=$1 top=$2 out=$3 threads=$4 vlt=$5
  local name log
  name=$(build_name "$flist" "$top")
  log="$out/log/build-$name.log"
  if verilator --binary --timing --assert --coverage-line --coverage-user \
       -Wno-fatal -Wno-lint -Wno-style -Wno-IMPURE --x-assign unique --x-initial unique \
       -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 \
       --build-jobs "$threads" -f "$flist" "$vlt" --top-module "$top" \
       -Mdir "$out/obj/$name" >"$log" 2>&1 && [ -x "$out/obj/$name/V$top" ]; then
    echo "BUILT $name"
  else
    echo "FAIL build $name ($log)"
  fi
}
export -f build_one

build_jobs=$(( (jobs + 1) / 2 ))
chip_threads=$(( jobs > 4 ? jobs / 2 : 2 ))
{
  grep -E '^dv/tb[^/]*\.f ' "$out/builds.txt" | sed "s/\$/ $chip_threads/"
  grep -Ev '^dv/tb[^/]*\.f ' "$out/builds.txt" | sed 's/$/ 2/'
} | xargs -P "$build_jobs" -L 1 bash -c 'build_one "$1" "$2" "'"$out"'" "$3" "'"$here/cov.vlt"'"' _ \
  > "$out/build_results.txt"
sort "$out/build_results.txt"

# RUN
# A run passes on exit status 0, a "N passed, 0 failed" line and a coverage file.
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
  "$out/obj/$name/V$top" "+test=$test" "+seed=$seed" "+verilator+seed+$seed" \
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
