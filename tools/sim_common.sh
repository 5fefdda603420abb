# Shell functions of sim_tests.sh and mutants.sh, which source this file.

# Start-state options of one run, one a line. A run named in the two-state file (its log name,
# tb_small-preempt_random-2) starts the block in two states from a random state drawn from its
# seed, except the regs_* and reset_* tests, which always start from unknown values.
start_state_args() {
  local name=$1 test=$2 seed=$3 file=$4
  case $test in
    regs_*|reset_*) return 0 ;;
  esac
  if grep -qx "$name" <(sed 's/#.*//; s/[[:space:]]*$//' "$file"); then
    printf '%s\n' "--two-state=random:$seed" --two-state-module chr_rbe +two_state_start
  fi
}

# Options of one run, one a line, as sim_tests.sh writes them to NAME.args. FILELIST names the
# run, and LIST is the file list that the simulator reads. two_state_file names the two-state
# runs.
run_args() {
  local flist=$1 list=$2 top=$3 test=$4 seed=$5 errors=$6
  printf '%s\n' --stop-after-errors "$errors"
  start_state_args "$(basename "$flist" .f)-$test-$seed" "$test" "$seed" "$two_state_file"
  printf '%s\n' -f "$list" --top "$top" --seed "$seed" "+test=$test"
}

# Checksum of what decides a run's result besides its options: the simulator's version, the
# RTL under the given folder, and the testbench, models, scenes and headers of the working tree
sources_sum() {
  local rtl_root=$1 sim=${2:-poppy}
  {
    "$sim" --version 2>&1
    (cd "$rtl_root" && find rtl -type f | LC_ALL=C sort | xargs -r sha1sum)
    find dv include -type f \( -name '*.sv' -o -name '*.svh' -o -name '*.v' -o -name '*.vh' \
      -o -name '*.f' -o -name '*.h' -o -name '*.c' -o -name '*.scene' \) |
      LC_ALL=C sort | xargs -r sha1sum
  } | sha1sum | cut -d' ' -f1
}
