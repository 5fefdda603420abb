#!/usr/bin/env bash
# Runs tests of the testbench on a synthesized netlist of the block with the ASAP7 cell models
# and the RAM macros' models, in Poppy without timing.
# Usage: tools/gate_sim.sh NETLIST OUTDIR TEST[,TEST...] [SEED]
set -u
cd "$(dirname "$0")/.."

netlist=${1:-}
out=${2:-build/gate}
tests=${3:-}
seed=${4:-3}
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
threads=${SIM_THREADS:-1}
mkdir -p "$out"

# A missing input fails the run.
[ -n "$tests" ] || { echo "gate: no tests named"; exit 1; }
[ -f "$netlist" ] || { echo "gate: no netlist $netlist (written by make synth)"; exit 1; }
[ -n "${FLOW_HOME:-}" ] && [ -d "$cells" ] || { echo "gate: no ASAP7 cell models in '$cells'"; exit 1; }
models=("$cells"/asap7sc7p5t_*_RVT_*.v "$cells/empty.v")
for model in "${models[@]}"; do
  [ -f "$model" ] || { echo "gate: no cell model $model"; exit 1; }
done

log="$out/gate.log"
echo "gate: $netlist ($(grep -c '' "$netlist") lines), tests $tests, seed $seed, log $log"
start=$(date +%s)
poppy sim --threads "$threads" --build-threads "$threads" --stop-after-errors 100 -nospecify \
  -f dv/gate/tb_gate.f "$netlist" "${models[@]}" --top tb_top --seed "$seed" "+test=$tests" \
  >"$log" 2>&1
status=$?
seconds=$(($(date +%s) - start))

# Every named test must report its own PASS line.
failed=0
IFS=, read -r -a names <<<"$tests"
for name in "${names[@]}"; do
  line=$(grep -E "\] (PASS|FAIL) $name \(" "$log" | tail -1)
  if [[ $line == *" PASS $name "* ]]; then
    echo "PASS $name: ${line#*PASS $name }"
  else
    echo "FAIL $name: ${line:-no result in the log}"
    failed=1
  fi
done
if [ $status -ne 0 ] || ! grep -Eq '^[1-9][0-9]* passed, 0 failed' "$log"; then
  echo "gate: the simulator exited $status; see $log"
  failed=1
fi
echo "gate: ${seconds} s"
exit $failed
