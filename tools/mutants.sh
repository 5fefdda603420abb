#!/usr/bin/env bash
# Runs the planted-fault mutants of dv/mutants/mutants.tsv, each on its own copy of rtl/.
# Usage: tools/mutants.sh [--ci] [--only ID[,ID...]] [--proofs FILE] [TABLE] [OUTDIR]
# --ci runs only the rows whose ci column is yes. JOBS sets the runs at once (default nproc).
# RTL_SOURCE names another RTL folder to copy instead of rtl/.
# A row whose note begins with "equivalent" is not simulated. It counts as proved only with a
# line "PROVED <id>" in the --proofs file of dv/mutants/equiv.sh, and fails otherwise.
# A row's runs start in the state that make test gives the same run (TWO_STATE names the file
# of two-state runs). MUTANTS_BASELINE names the folder of a sim_tests.sh run whose passed runs
# stand for the baselines of the same runs, when its sources.sum equals that of the snapshot.
set -u
cd "$(dirname "$0")/.."
. tools/sim_common.sh

ci_only=0
only=""
proofs=""
args=()
while [ $# -gt 0 ]; do
  case $1 in
    --ci) ci_only=1 ;;
    --only) only=$2; shift ;;
    --proofs) proofs=$2; shift ;;
    *) args+=("$1") ;;
  esac
  shift
done
table=${args[0]:-dv/mutants/mutants.tsv}
out=${args[1]:-build/mutants}
jobs=${JOBS:-$(nproc)}
limit=${MUTANT_TIMEOUT:-600}
sim=${SIM:-poppy}
two_state_file=${TWO_STATE:-dv/tests/tests.two_state}
[ -r "$two_state_file" ] || { echo "no two-state file $two_state_file"; echo "0 passed, 1 failed"; exit 1; }
mkdir -p "$out"
[ -f "$table" ] || { echo "no table $table"; echo "0 passed, 1 failed"; exit 1; }

# FILE LISTS ON THE COPY
# Copies a file list and the lists it pulls in with -f, so that rtl/ paths name the copy.
# Lists under rtl/ are read from the snapshot, so that a change to rtl/ during the run
# cannot name files that the copy lacks.
copy_list() {
  local list=$1 dir=$2 dest line source
  source=$list
  case $list in
    rtl/*) source="$out/snapshot/$list" ;;
  esac
  dest="$dir/lists/$list"
  [ -f "$dest" ] && return 0
  mkdir -p "$(dirname "$dest")"
  : >"$dest"
  while IFS= read -r line || [ -n "$line" ]; do
    case $line in
      -f\ *)
        copy_list "${line#-f }" "$dir" || return 1
        printf -- '-f %s\n' "$dir/lists/${line#-f }" >>"$dest" ;;
      +incdir+rtl*) printf '+incdir+%s\n' "$dir/${line#+incdir+}" >>"$dest" ;;
      rtl/*) printf '%s\n' "$dir/$line" >>"$dest" ;;
      *) printf '%s\n' "$line" >>"$dest" ;;
    esac
  done <"$source"
}

# One simulation, then its class from the exit code and the log. A baseline ends at its 100th
# error, as in make test. A mutant ends at its first, because any error kills it.
simulate() {
  local flist=$1 list=$2 top=$3 test=$4 seed=$5 errors=$6 log=$7 status
  local -a args
  mapfile -t args < <(run_args "$flist" "$list" "$top" "$test" "$seed" "$errors")
  timeout --kill-after=10 "$limit" "$sim" sim --threads 1 --build-threads 1 "${args[@]}" \
    >"$log" 2>&1
  status=$?
  if [ $status -eq 124 ] || [ $status -eq 137 ]; then
    echo timeout
  elif [ $status -eq 0 ] && grep -Eq '^[1-9][0-9]* passed, 0 failed' "$log"; then
    echo pass
  elif grep -Eq '^[0-9]+ passed, [0-9]+ failed|^(ERROR|FATAL): |^ +Time: |^seed [0-9]+, ' "$log"; then
    echo fail
  else
    echo build
  fi
}

run_mutant() {
  local id=$1 file=$2 line=$3 flist=$4 top=$5 test=$6 seed=$7 old=$8 new=$9
  local dir="$out/$id" result actual start=$SECONDS
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$out/snapshot/rtl" "$dir/rtl"

  # Apply the fault to the copy
  actual=$(sed -n "${line}p" "$dir/$file" 2>/dev/null)
  if [ "$actual" != "$old" ]; then
    result="LINE-GONE"
  else
    NEW_TEXT=$new awk -v n="$line" 'NR == n { print ENVIRON["NEW_TEXT"]; next } { print }' \
      "$out/snapshot/$file" >"$dir/$file"
    copy_list "$flist" "$dir"
    case $(simulate "$flist" "$dir/lists/$flist" "$top" "$test" "$seed" 1 "$dir/sim.log") in
      fail) result=KILLED ;;
      pass) result=SURVIVED ;;
      timeout) result=TIMEOUT ;;
      *) result=BUILD-ERROR ;;
    esac
  fi
  rm -rf "$dir/rtl"
  printf '%s %s %s:%s %s %ss\n' "$result" "$id" "$file" "$line" "$test" $((SECONDS - start))
}

# A passed run of make test with the same options and sources stands for the baseline.
baseline() {
  local flist=$1 top=$2 test=$3 seed=$4 name
  name="$(basename "$flist" .f)-$test-$seed"
  if [ -n "$reuse" ] && grep -q "^PASS $name " "$reuse/results.txt" 2>/dev/null &&
     [ "$(cat "$reuse/$name.args" 2>/dev/null)" = \
       "$(run_args "$flist" "$flist" "$top" "$test" "$seed" 100 | paste -sd' ')" ]; then
    printf 'pass %s:%s:%s:%s %s\n' "$flist" "$top" "$test" "$seed" "$reuse/$name.log"
    return 0
  fi
  printf '%s %s:%s:%s:%s\n' "$(simulate "$flist" "$out/snapshot/lists/$flist" "$top" "$test" \
    "$seed" 100 "$out/baseline/$name.log")" "$flist" "$top" "$test" "$seed"
}
export -f copy_list run_args start_state_args simulate run_mutant baseline

# SNAPSHOT
# Baselines and mutants all start from one copy of the RTL, taken here.
rm -rf "$out/snapshot"
mkdir -p "$out/snapshot"
cp -r "${RTL_SOURCE:-rtl}" "$out/snapshot/rtl"

reuse=""
if [ -n "${MUTANTS_BASELINE:-}" ]; then
  if [ "$(cat "$MUTANTS_BASELINE/sources.sum" 2>/dev/null)" = \
       "$(sources_sum "$out/snapshot" "$sim")" ]; then
    reuse=$MUTANTS_BASELINE
  else
    echo "baselines run here: the sources of $MUTANTS_BASELINE differ or are not recorded"
  fi
fi
export out limit sim two_state_file reuse

# ROWS TO RUN
rows="$out/rows.tsv"
awk -F'\t' -v ci="$ci_only" -v only=",$only," '
  /^#/ || $1 == "id" || NF < 15 { next }
  ci == 1 && $7 != "yes" { next }
  only != ",," && index(only, "," $1 ",") == 0 { next }
  { print }' "$table" >"$rows"

if [ "$(awk -F'\t' '!/^#/ && $1 != "id" && $8 != "-" && $8 != "" { n++ } END { print n + 0 }' "$table")" -gt 2 ]; then
  echo "more than two waived rows in $table"
  echo "0 passed, 1 failed"
  exit 1
fi

# BASELINE
# Every test must pass on the unchanged RTL, or its failures would count as kills.
mkdir -p "$out/baseline"
for flist in $(awk -F'\t' '{ print $10 }' "$rows" | sort -u); do
  copy_list "$flist" "$out/snapshot"
done
awk -F'\t' '$9 !~ /^equivalent/ { print $10, $11, $12, $13 }' "$rows" | sort -u |
  xargs -P "$jobs" -L 1 bash -c 'baseline "$@"' _ >"$out/baseline.txt"
echo "baselines: $(wc -l <"$out/baseline.txt"), of which $(awk 'NF > 2' "$out/baseline.txt" |
  wc -l) taken from ${reuse:-no earlier run}"

# MUTANTS
: >"$out/results.txt"
while IFS=$'\t' read -r id unit file line kind op ci waiver note flist top test seed old new; do
  if [ "${note#equivalent}" != "$note" ]; then
    if [ -n "$proofs" ] && grep -q "^PROVED $id " "$proofs" 2>/dev/null; then
      printf 'EQUIVALENT %s %s:%s proof\n' "$id" "$file" "$line" >>"$out/results.txt"
    else
      printf 'UNPROVED %s %s:%s proof\n' "$id" "$file" "$line" >>"$out/results.txt"
    fi
  elif grep -q "^pass $flist:$top:$test:$seed\( \|$\)" "$out/baseline.txt"; then
    printf '%s\0' "$id" "$file" "$line" "$flist" "$top" "$test" "$seed" "$old" "$new"
  else
    printf 'BASELINE-FAILS %s %s:%s %s\n' "$id" "$file" "$line" "$test" >>"$out/results.txt"
  fi
done <"$rows" |
  xargs -0 -r -P "$jobs" -n 9 bash -c 'run_mutant "$@"' _ >>"$out/results.txt"

# SUMMARY
# A row that is neither killed nor proved fails, unless it survived with a waiver. Timeouts,
# build errors, lines gone, failing baselines and missing proofs count apart from survivors.
sort -k2 -o "$out/results.txt" "$out/results.txt"
rows_run=0
killed=0
proved=0
waived=0
survived=0
undecided=0
while read -r result id rest; do
  reason=$(awk -F'\t' -v id="$id" '$1 == id { print $8 }' "$rows")
  note=""
  rows_run=$((rows_run + 1))
  if [ "$result" = KILLED ]; then
    killed=$((killed + 1))
  elif [ "$result" = EQUIVALENT ]; then
    proved=$((proved + 1))
  elif [ "$result" = SURVIVED ] && [ -n "$reason" ] && [ "$reason" != "-" ]; then
    waived=$((waived + 1))
    note=" (waived: $reason)"
  elif [ "$result" = SURVIVED ]; then
    survived=$((survived + 1))
  else
    undecided=$((undecided + 1))
  fi
  printf '%s %s %s%s\n' "$result" "$id" "$rest" "$note"
done <"$out/results.txt"
printf 'rows %s: killed %s, proved equivalent %s, waived %s, survived %s, not run or undecided %s\n' \
  "$rows_run" "$killed" "$proved" "$waived" "$survived" "$undecided" | tee "$out/counts.txt"
echo "$((killed + proved)) killed or proved, $waived waived, $((survived + undecided)) failed"
[ "$survived" -eq 0 ] && [ "$undecided" -eq 0 ] && [ "$rows_run" -gt 0 ]
