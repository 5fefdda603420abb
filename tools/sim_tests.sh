#!/usr/bin/env bash
# Runs the simulations of a test list in parallel and prints one summary line.
# List lines: FILELIST TOP TEST SEED [xfail] ; '#' starts a comment.
set -u
list=$1
out=${2:-build/sim}
jobs=${JOBS:-$(nproc)}
mkdir -p "$out"

run_one() {
  local flist=$1 top=$2 test=$3 seed=$4 mark=$5 out=$6
  local name log status
  name="$(basename "$flist" .f)-$test-$seed"
  log="$out/$name.log"
  poppy sim -f "$flist" --top "$top" --seed "$seed" "+test=$test" >"$log" 2>&1
  status=$?
  if [ $status -eq 0 ] && grep -Eq '^[1-9][0-9]* passed, 0 failed' "$log"; then
    result=PASS
  else
    result=FAIL
  fi
  if [ "$mark" = xfail ]; then
    [ $result = PASS ] && result=XPASS || result=XFAIL
  fi
  printf '%s %s %s\n' "$result" "$name" "$log"
}
export -f run_one

grep -Ev '^\s*(#|$)' "$list" |
  xargs -P "$jobs" -L 1 bash -c 'run_one "$1" "$2" "$3" "$4" "${5:-}" "'"$out"'"' _ |
  sort -k2 | tee "$out/results.txt"

passed=$(grep -c '^PASS' "$out/results.txt")
failed=$(grep -c '^FAIL' "$out/results.txt")
known=$(grep -c '^XFAIL' "$out/results.txt")
xpass=$(grep -c '^XPASS' "$out/results.txt")
[ "$known" -gt 0 ] && echo "known failures (listed in doc/known_issues.rst): $known"
[ "$xpass" -gt 0 ] && echo "listed as known failures but passed: $xpass"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
