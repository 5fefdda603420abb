#!/usr/bin/env bash
# Runs tests of the testbench on synthesized netlists with the ASAP7 cell models and the RAM
# macros' models, in Poppy without timing.
# Usage: tools/gate_sim.sh "NETLIST..." OUTDIR TEST[,TEST...] [SEED]
# With GATE_RTL set to a file list of the block (rtl/chr_large.f), the netlists are units from
# synthesis of one unit, and the rest of the block runs as RTL from that list. A file of the
# list whose module a netlist defines is left out. GATE_TB names the testbench's file list
# (dv/gate/tb_gate_small.f for the small build's netlist).
set -u
cd "$(dirname "$0")/.."

read -r -a netlists <<<"${1:-}"
out=${2:-build/gate}
tests=${3:-}
seed=${4:-3}
rtl_list=${GATE_RTL:-}
tb_list=${GATE_TB:-dv/gate/tb_gate.f}
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
threads=${SIM_THREADS:-1}
mkdir -p "$out"

# A missing input fails the run.
[ -n "$tests" ] || { echo "gate: no tests named"; exit 1; }
[ ${#netlists[@]} -gt 0 ] || { echo "gate: no netlist named"; exit 1; }
for netlist in "${netlists[@]}"; do
  [ -f "$netlist" ] || { echo "gate: no netlist $netlist (written by synthesis)"; exit 1; }
done
[ -f "$tb_list" ] || { echo "gate: no testbench file list $tb_list"; exit 1; }
[ -n "${FLOW_HOME:-}" ] && [ -d "$cells" ] || { echo "gate: no ASAP7 cell models in '$cells'"; exit 1; }
models=("$cells"/asap7sc7p5t_*_RVT_*.v "$cells/empty.v")
for model in "${models[@]}"; do
  [ -f "$model" ] || { echo "gate: no cell model $model"; exit 1; }
done

# RTL OF THE REST
rest=()
if [ -n "$rtl_list" ]; then
  [ -f "$rtl_list" ] || { echo "gate: no file list $rtl_list"; exit 1; }
  defined=$(grep -ho '^module [A-Za-z0-9_$]*' "${netlists[@]}" | cut -d' ' -f2 | sort -u)
  rest_list="$out/rest.f"
  echo "+define+CHR_USE_MACROS" >"$rest_list"
  while IFS= read -r line; do
    case $line in
      +define+*) echo "$line" >>"$rest_list" ;;
      +*|"") ;;
      rtl/chr_pkg.sv) ;;  # the testbench's list has it
      *)
        module=$(basename "$line" .sv)
        if grep -qx "$module" <<<"$defined"; then
          echo "gate: $line left out, its module comes from a netlist"
        else
          echo "$line" >>"$rest_list"
        fi ;;
    esac
  done <"$rtl_list"
  rest=(-f "$rest_list")
fi

log="$out/gate.log"
usage="$out/gate.usage"
for netlist in "${netlists[@]}"; do
  echo "gate: netlist $netlist ($(grep -c '' "$netlist") lines)"
done
echo "gate: tests $tests, seed $seed, testbench $tb_list, log $log"

# Resident memory of a process and all its descendants, in kB
tree_rss() {
  local pids=$1 next all=$1
  while next=$(pgrep -d, -P "$pids") && [ -n "$next" ]; do
    all="$all,$next"
    pids=$next
  done
  ps -o rss= -p "$all" | awk '{ sum += $1 } END { print sum + 0 }'
}

start=$(date +%s)
rm -f "$usage"
/usr/bin/time -o "$usage" -f '%U %S %M' \
  poppy sim --threads "$threads" --build-threads "$threads" --stop-after-errors 100 -nospecify \
  -f "$tb_list" "${rest[@]}" "${netlists[@]}" "${models[@]}" --top tb_top --seed "$seed" \
  "+test=$tests" >"$log" 2>&1 &
runner=$!

# time(1) gives the largest single process only, and the simulator builds in a second process
# beside the first, so the sum over the tree is sampled every second.
peak_file="$out/gate.peak"
echo 0 >"$peak_file"
(
  peak=0
  while sleep 1; do
    rss=$(tree_rss "$runner")
    if [ "$rss" -gt "$peak" ]; then
      peak=$rss
      echo "$peak" >"$peak_file"
    fi
  done
) &
sampler=$!
wait "$runner"
status=$?
kill "$sampler" 2>/dev/null
wait "$sampler" 2>/dev/null
seconds=$(($(date +%s) - start))
peak_tree=$(cat "$peak_file")

# Every named test must report its own PASS line.
failed=0
IFS=, read -r -a names <<<"$tests"
for name in "${names[@]}"; do
  line=$(grep -E "\] (PASS|FAIL) $name \(" "$log" | tail -1)
  if [[ $line == *" PASS $name "* ]]; then
    echo "PASS $name ${line#*PASS $name }"
  else
    echo "FAIL $name ${line:-(no result in the log)}"
    failed=1
  fi
done
if [ $status -ne 0 ] || ! grep -Eq '^[1-9][0-9]* passed, 0 failed' "$log"; then
  echo "gate: the simulator exited $status; see $log"
  failed=1
fi
# CPU seconds and peak memory of the simulator, from time(1)
if read -r user system peak_kb < <(tail -1 "$usage" 2>/dev/null) && [[ $peak_kb =~ ^[0-9]+$ ]]; then
  [ "$peak_kb" -gt "$peak_tree" ] && peak_tree=$peak_kb
  echo "gate: ${seconds} s, $user s user and $system s system CPU, peak $((peak_kb / 1024)) MB" \
       "in one process and at least $((peak_tree / 1024)) MB over all of them"
else
  echo "gate: ${seconds} s, no CPU or memory figure in $usage"
  failed=1
fi
exit $failed
