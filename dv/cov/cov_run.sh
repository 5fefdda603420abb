#!/usr/bin/env bash
set -u
list=$1
out=$2
jobs=${JOBS:-$(nproc)}
here=$(dirname "$0")

# COV_KEEP=1 keeps the coverage files and logs of runs that passed before and runs the rest
if [ "${COV_KEEP:-0}" = 1 ]; then
  rm -rf "$out/annotated"
else
  rm -rf "$out/dat" "$out/log" "$out/annotated"
fi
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
# One model a build serves all its tests, which pick theirs by +test. Only rtl/ is instrumented
# (cov.vlt). Chip models are built one at a time, because a compile peaks at about 6.3 GB.
# The C++ is compiled at COV_OPT (-O1), since without optimization the model ran 5.5 times
# slower. The testbench's test dispatcher is one coroutine of about 50 MB of C++, so every file
# over 8 MB is compiled without optimization. Clang 14 ran out of memory at 18.8 GB on that
# file, so the compile stays with GCC.
build_one() {
  local flist=$1 top=$2 out=$3 threads=$4 vlt=$5
  local name log start dir
  name=$(build_name "$flist" "$top")
  log="$out/log/build-$name.log"
  dir="$out/obj/$name"
  start=$(date +%s)
  # COV_REUSE=1 keeps a model that was built before, to run more tests on it
  if [ "${COV_REUSE:-0}" = 1 ] && [ -x "$dir/V$top" ]; then
    echo "BUILT $name (reused)"
    return
  fi
  rm -f "$dir/V$top" "$out/log/build-$name.time"
  # CPU seconds and peak memory of each step go to build-NAME.time
  local -a timer=() timer_cc=()
  if [ -x /usr/bin/time ]; then
    timer=(/usr/bin/time -a -o "$out/log/build-$name.time" -f "verilator %U %S %M")
    timer_cc=(/usr/bin/time -a -o "$out/log/build-$name.time" -f "compile %U %S %M")
  fi
  if ! "${timer[@]}" verilator -f "$(dirname "$vlt")/cov_verilator.f" \
       --output-groups "${COV_OUTPUT_GROUPS:-40}" ${COV_VFLAGS:-} -f "$flist" "$vlt" --top-module "$top" \
       -Mdir "$dir" >"$log" 2>&1; then
    echo "FAIL build $name ($log)"
    return
  fi
  # Settings on make's command line would override the per-file ones, so both go in a file.
  {
    echo "OPT_FAST = ${COV_OPT:--O1}"
    echo "OPT_SLOW = -O0"
    echo "OPT_GLOBAL = ${COV_OPT:--O1}"
    # The precompiled header must have been built at the same level. A unit bench's own
    # module is compiled without optimization too, because its runs take seconds.
    {
      find "$dir" -maxdepth 1 -name "V${top}_*.cpp" -size +8M -printf '%f\n'
      [ "$top" = tb_top ] || find "$dir" -maxdepth 1 -name "V${top}_${top}*.cpp" -printf '%f\n'
    } | sort -u |
      sed -E "s/(.*)\.cpp$/\1.o: OPT_FAST = -O0\n\1.o: VK_PCH_I_FAST = \$(VK_PCH_I_SLOW)\n\1.o: V${top}__pch.h.slow.gch/"
  } >"$dir/cov_opt.mk"
  if "${timer_cc[@]}" make -C "$dir" -f "V$top.mk" -f cov_opt.mk -j "$threads" >>"$log" 2>&1 &&
     [ -x "$dir/V$top" ]; then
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
  if [ "${COV_KEEP:-0}" = 1 ] && [ -s "$dat" ] && grep -Eq '^[1-9][0-9]* passed, 0 failed' "$log"; then
    echo "PASS $id (kept)"
    return
  fi
  rm -f "$dat" "$out/log/$id.time"
  if [ ! -x "$out/obj/$name/V$top" ]; then
    echo "FAIL $id (no build)"
    return
  fi
  local -a timer=()
  [ -x /usr/bin/time ] && timer=(/usr/bin/time -o "$out/log/$id.time" -f "run %U %S %M")
  "${timer[@]}" timeout --kill-after=10 "${COV_TIMEOUT:-3600}" "$out/obj/$name/V$top" "+test=$test" \
    "+seed=$seed" "+verilator+seed+$seed" "+verilator+coverage+file+$dat" >"$log" 2>&1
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
# Only the runs of this list
dats=()
while read -r flist top test seed; do
  dat="$out/dat/$(build_name "$flist" "$top")-$test-$seed.dat"
  [ -s "$dat" ] && dats+=("$dat")
done <"$out/runs.txt"
printf '%s\n' "${dats[@]}" >"$out/dats.txt"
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
  --tests "${COV_TESTS:-$list}" --runs "$out/dats.txt" --min "${COV_MIN:-90}" --out "$out" \
  "$out/merged.dat" || status=1
[ -s "$out/summary.txt" ] || { echo "coverage: no report"; status=1; }

built=$(grep -c '^BUILT' "$out/build_results.txt")
build_failed=$(grep -c '^FAIL' "$out/build_results.txt")
passed=$(grep -c '^PASS' "$out/run_results.txt")
failed=$(grep -c '^FAIL' "$out/run_results.txt")
echo "coverage: $built builds, $build_failed failed, $passed runs passed, $failed failed"

# CPU seconds of this call's builds and runs, from their .time files
cpu() {
  cat "$@" 2>/dev/null | awk '{total += $2 + $3} END {printf "%.0f", total}'
}
build_times=()
while read -r flist top; do
  build_times+=("$out/log/build-$(build_name "$flist" "$top").time")
done <"$out/builds.txt"
run_times=()
while read -r flist top test seed; do
  run_times+=("$out/log/$(build_name "$flist" "$top")-$test-$seed.time")
done <"$out/runs.txt"
echo "coverage: CPU $(cpu "${build_times[@]}") s in builds, $(cpu "${run_times[@]}") s in runs"
[ "$build_failed" -eq 0 ] && [ "$failed" -eq 0 ] || status=1
exit $status
