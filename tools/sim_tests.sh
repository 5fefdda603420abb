#!/usr/bin/env bash
# Runs the simulations of a test list in parallel and prints one summary line.
# List lines: FILELIST TOP TEST SEED [xfail] ; '#' starts a comment.
# Runs named in the list's .weights file start first, heaviest first, then the rest in list
# order, so that the longest runs do not start last. Weight lines: RUN SECONDS, where RUN is
# the name of the run's log (tb_small-preempt_random-2). The seconds of a previous run in the
# same folder take precedence. Runs named in the list's .two_state file, one a line, start the
# block in two states from a random state drawn from the run's seed. The other runs and every
# regs_* and reset_* test start from unknown values.
# Each run's options go to NAME.args and a checksum of the sources to sources.sum, so that
# mutants.sh can take a passed run as the baseline of the same run.
set -u
. "$(dirname "$0")/sim_common.sh"
list=$1
out=${2:-build/sim}
jobs=${JOBS:-$(nproc)}
weights=${WEIGHTS:-${list%.list}.weights}
mkdir -p "$out"

# One thread a run: with every core busy, more threads cost more CPU than they save in time.
# SIM_THREADS gives a long run alone more.
threads=${SIM_THREADS:-1}

# Two-state runs; SIM_TWO_STATE=0 runs the whole list in four states
two_state_file=${list%.list}.two_state
[ "${SIM_TWO_STATE:-1}" = 0 ] && two_state_file=/dev/null
[ -r "$two_state_file" ] || two_state_file=/dev/null
export two_state_file

run_one() {
  local flist=$1 top=$2 test=$3 seed=$4 mark=$5 out=$6 threads=$7
  local name log status start
  local -a args timer
  name="$(basename "$flist" .f)-$test-$seed"
  log="$out/$name.log"
  mapfile -t args < <(run_args "$flist" "$flist" "$top" "$test" "$seed" 100)
  printf '%s\n' "${args[*]}" >"$out/$name.args"
  # CPU seconds (user and system) of the run go to NAME.cpu beside its log
  timer=()
  [ -x /usr/bin/time ] && timer=(/usr/bin/time -f '%U %S' -o "$out/$name.cpu")
  start=$(date +%s)
  "${timer[@]}" poppy sim --threads "$threads" --build-threads "$threads" "${args[@]}" \
    >"$log" 2>&1
  status=$?
  if [ $status -eq 0 ] && grep -Eq '^[1-9][0-9]* passed, 0 failed' "$log"; then
    result=PASS
  else
    result=FAIL
  fi
  if [ "$mark" = xfail ]; then
    [ $result = PASS ] && result=XPASS || result=XFAIL
  fi
  printf '%s %s %s %ss\n' "$result" "$name" "$log" "$(($(date +%s) - start))"
}
export -f run_one run_args start_state_args

rm -f "$out/results.txt" "$out/summary.txt"
sources_sum . >"$out/sources.sum"

# Weight first, then list position
order_runs() {
  awk -v weights="$weights" -v times="$out/times.txt" '
    BEGIN {
      while ((getline line < weights) > 0) {
        sub(/#.*/, "", line)
        if (split(line, field) >= 2) weight[field[1]] = field[2]
      }
      while ((getline line < times) > 0) {
        if (split(line, field) >= 2) weight[field[1]] = field[2]
      }
    }
    /^[ \t]*(#|$)/ { next }
    {
      name = $1
      sub(/.*\//, "", name)
      sub(/\.f$/, "", name)
      name = name "-" $3 "-" $4
      printf "%d %d %s\n", (name in weight) ? weight[name] : 0, NR, $0
    }' "$list" | sort -k1,1nr -k2,2n | cut -d' ' -f3-
}

order_runs |
  xargs -r -P "$jobs" -L 1 bash -c 'run_one "$1" "$2" "$3" "$4" "${5:-}" "'"$out"'" "'"$threads"'"' _ |
  sort -k2 | tee "$out/results.txt"

# Seconds per run, heaviest first, in the form of the weights file
awk '{ sub(/s$/, "", $4); print $2, $4 }' "$out/results.txt" | sort -k2,2nr >"$out/times.txt"

passed=$(grep -c '^PASS' "$out/results.txt")
failed=$(grep -c '^FAIL' "$out/results.txt")
known=$(grep -c '^XFAIL' "$out/results.txt")
xpass=$(grep -c '^XPASS' "$out/results.txt")
# Summary, also kept in summary.txt
{
  [ "$known" -gt 0 ] && echo "known failures (listed in doc/known_issues.rst): $known"
  [ "$xpass" -gt 0 ] && echo "listed as known failures but passed: $xpass"
  echo "$passed passed, $failed failed"
} | tee "$out/summary.txt"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
