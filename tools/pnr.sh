#!/usr/bin/env bash
# Layout of one unit: gatesyn, the OpenROAD flow on laypnr at both corners, and eqcheck of the
# routed netlist against the RTL.
# Words: UNIT FILE_LIST OUT_DIR [NAME=VALUE..], the last parameters of the unit that lay it out
# at a reduced size. NUM_CORES sets the threads of every step (2 by default), PNR_EQ_RSS_GB the
# memory of the equivalence check in GB (no cap by default). PNR_FROM=eqcheck
# runs the equivalence check and the checks of the figures again on the layout of an earlier run.
# The run passes only if the routed netlist is proved equal to the RTL and tools/pnr_table.py
# --check finds no negative slack at either corner, no router DRC violation, no unrouted net
# and every figure it reads.
set -euo pipefail

unit=$1
file_list=$2
out=$(realpath -m "$3")
shift 3
parameters=("$@")
cores=${NUM_CORES:-2}
repo=$(pwd)
platform=$FLOW_HOME/platforms/asap7
results=$out/flow/results/asap7/$unit/base

from=${PNR_FROM:-synth}
case $from in
  synth)
    rm -rf "$out"
    mkdir -p "$out/synth" "$out/flow" "$out/eq/in"
    echo "$(basename "$file_list" .f | sed 's/^chr_//') ${parameters[*]}" > "$out/build.txt"
    ;;
  eqcheck)
    if [[ ! -f $results/6_final.v ]]; then
      echo "pnr: $unit: no routed netlist to check" >&2
      exit 1
    fi
    sed -i '/^eqcheck /d; /^check /d' "$out/times.txt"
    rm -rf "$out/eq/job.yaml" "$out/eq/report.json" "$out/eq"/eqcheck.work.* "$out/eqcheck.txt" \
      "$out/check.log" "$out/status.txt"
    ;;
  *)
    echo "pnr: PNR_FROM is synth or eqcheck" >&2
    exit 1
    ;;
esac

# Each step logs to OUT_DIR/STEP.log and adds its seconds to times.txt.
step() {
  local name=$1
  shift
  local start=$SECONDS
  echo "pnr: $unit: $name"
  if ! "$@" > "$out/$name.log" 2>&1; then
    echo "pnr: $unit: $name failed, see $out/$name.log" >&2
    echo "$name failed" > "$out/status.txt"
    exit 1
  fi
  echo "$name $((SECONDS - start))" >> "$out/times.txt"
}

# LIBRARIES
mapfile -t cell_libs < <(ls "$platform"/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*.lib* | grep -v FAKE)
mapfile -t macro_libs < <(ls "$platform"/lib/NLDM/fakeram7_*.lib "$platform"/lib/NLDM/fakeregfile_*.lib)

if [[ $from == synth ]]; then

# SYNTHESIS
step synth gatesyn tools/synth.tcl "$file_list" "$out/synth" "$cores" "$unit" syn/chr_unit.sdc \
  "$out/synth/stages" "${parameters[*]}"

# REFERENCE
ref_args=()
for parameter in "${parameters[@]}"; do
  ref_args+=(-G "$parameter")
done
for lib in "${cell_libs[@]}" "${macro_libs[@]}"; do
  ref_args+=(--lib "$lib")
done
step ref gatesyn ref --top "$unit" -f "$file_list" +define+CHR_USE_MACROS --ignore-assertions \
  --threads "$cores" "${ref_args[@]}" --findings "$out/eq/in/ref.found" -o "$out/eq/in/ref.v"

# LAYOUT
# The flow takes the netlist and the constraints as they are: with -o make does not run its own
# synthesis step over them. The floorplan hook has the port clock follow the latency of the
# tree from the tree on.
mkdir -p "$results"
cp -p "$out/synth/$unit.v" "$results/1_2_yosys.v"
cp -p syn/chr_unit.sdc "$results/1_2_yosys.sdc"
step flow make -C "$out/flow" -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$repo/syn/config.mk" UNIT="$unit" WORK_HOME="$out/flow" \
  OPENROAD_EXE="$(command -v laypnr)" SYNTH_NETLIST_FILES="$out/synth/$unit.v" NUM_CORES="$cores" \
  POST_FLOORPLAN_TCL="$repo/tools/pnr_align.tcl" \
  -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" finish

fi

# EQUIVALENCE
# eqcheck wants its inputs one folder below its working folder and no links on the way.
cp "$results/6_final.v" "$out/eq/in/net.v"
rm -rf "$out/eq/in/stages" "$out/eq/in/lib"
cp -r "$out/synth/stages" "$out/eq/in/stages"
mkdir -p "$out/eq/in/lib"
eq_libs=()
for lib in "${cell_libs[@]}" "${macro_libs[@]}"; do
  name=$(basename "$lib" .gz)
  if [[ $lib == *.gz ]]; then
    gunzip -c "$lib" > "$out/eq/in/lib/$name"
  else
    cp "$lib" "$out/eq/in/lib/$name"
  fi
  eq_libs+=("'in/lib/$name'")
done
# The reference of chr_rop is 188,156,859 in eqcheck's measure of a flat design, past its
# default limit of 2^27, so the limit is raised to 2^29.
# Both designs are compared from the reset on, as the block is always reset before use.
# Where the reference holds x (a read past the end of an array, an undriven net or a case that
# names no default), the netlist may give any value there. Such a pass is marked in the verdict.
golden_x=free
verdict=equivalent
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$out/eq/in/ref.found"; then
  golden_x=dont_care
  verdict="equivalent, x as don't care"
fi
cat > "$out/eq/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [$(IFS=,; echo "${eq_libs[*]}")]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk_i']
reset: {rst_ni: 0}
reset_cycles: 2
hints: ['in/stages']
threads: $cores
max_size: 536870912
budget_wall_s: 3600
report_json: 'report.json'
JOB
# PNR_EQ_RSS_GB caps the check's memory, and a check stopped at the cap gives no answer.
if [[ -n ${PNR_EQ_RSS_GB:-} ]]; then
  echo "budget_rss_gb: $PNR_EQ_RSS_GB" >> "$out/eq/job.yaml"
fi
# Exit 0 alone is a proof: 1 is a difference, 2 no answer, 3 to 5 a refused input or a crash.
eq_result() {
  local rc=0
  (cd "$out/eq" && eqcheck --config job.yaml) || rc=$?
  case $rc in
    0) echo "$verdict" > "$out/eqcheck.txt" ;;
    1) echo different > "$out/eqcheck.txt" ;;
    2) echo "no answer" > "$out/eqcheck.txt" ;;
    *) echo "refused ($rc)" > "$out/eqcheck.txt" ;;
  esac
  return $rc
}
step eqcheck eq_result

# CHECKS
# A figure that is missing or cannot be read fails here as well. check.log lists the faults.
step check python3 tools/pnr_table.py --check "$out"

echo "passed" > "$out/status.txt"
