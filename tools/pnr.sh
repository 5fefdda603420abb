#!/usr/bin/env bash
# Layout of one unit: gatesyn, the OpenROAD flow on laypnr at both corners, and eqcheck of the
# routed netlist against the RTL.
# Words: UNIT FILE_LIST OUT_DIR [NAME=VALUE..], the last parameters of the unit that lay it out
# at a reduced size. NUM_CORES sets the threads of every step (2 by default), PNR_EQ_RSS_GB the
# memory of the equivalence check in GB (no cap by default). PNR_FROM=eqcheck
# runs the equivalence check and the checks of the figures again on the layout of an earlier run.
# PNR_PARTS names modules of the unit that are checked each on its own (below).
# The run passes only if the routed netlist is proved equal to the RTL and tools/pnr_table.py
# --check finds no negative slack at either corner, no router DRC violation, no unrouted net
# and every figure it reads.
set -euo pipefail

unit=$1
file_list=$2
out=$(realpath -m "$3")
shift 3
parameters=("$@")
read -r -a parts <<< "${PNR_PARTS:-}"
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
    # The commit whose RTL is laid out, marked where rtl/ or syn/ differ from it
    rtl=$(git rev-parse --short=7 HEAD)
    git diff --quiet HEAD -- rtl syn || rtl="$rtl+changes"
    echo "$rtl" > "$out/rtl.txt"
    ;;
  eqcheck)
    if [[ ! -f $results/6_final.v ]]; then
      echo "pnr: $unit: no routed netlist to check" >&2
      exit 1
    fi
    sed -i '/^eqcheck /d; /^check /d' "$out/times.txt"
    rm -rf "$out/eq"/job*.yaml "$out/eq"/report*.json "$out/eq"/eqcheck.work.* "$out/eqcheck.txt" \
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

# Options naming every part but the one given as a black box
other_boxes() {
  local part
  for part in "${parts[@]}"; do
    [[ $part == "$1" ]] || echo "--blackbox $part"
  done
}

# LIBRARIES
mapfile -t cell_libs < <(ls "$platform"/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*.lib* | grep -v FAKE)
mapfile -t macro_libs < <(ls "$platform"/lib/NLDM/fakeram7_*.lib "$platform"/lib/NLDM/fakeregfile_*.lib)

if [[ $from == synth ]]; then

# SYNTHESIS
# Parts stay modules with the ports of the RTL.
step synth gatesyn tools/synth.tcl "$file_list" "$out/synth" "$cores" "$unit" syn/chr_unit.sdc \
  "$out/synth/stages" "${parameters[*]}" "${parts[*]}"

# REFERENCES
# The unit's reference holds its parts as black boxes, and each part has a reference of its own
# with the other parts as black boxes, so that a part can lie inside another. Parts take the
# RTL's default parameters, as the unit's parameters do not reach them here.
ref_args=()
for lib in "${cell_libs[@]}" "${macro_libs[@]}"; do
  ref_args+=(--lib "$lib")
done
write_refs() {
  local unit_args=() part
  for parameter in "${parameters[@]}"; do
    unit_args+=(-G "$parameter")
  done
  gatesyn ref --top "$unit" -f "$file_list" +define+CHR_USE_MACROS --ignore-assertions \
    --threads "$cores" "${ref_args[@]}" "${unit_args[@]}" $(other_boxes "") \
    --findings "$out/eq/in/ref.found" -o "$out/eq/in/ref.v" || return 1
  for part in "${parts[@]}"; do
    gatesyn ref --top "$part" -f "$file_list" +define+CHR_USE_MACROS --ignore-assertions \
      --threads "$cores" "${ref_args[@]}" $(other_boxes "$part") \
      --findings "$out/eq/in/ref_$part.found" -o "$out/eq/in/ref_$part.v" || return 1
  done
}
step ref write_refs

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
# Without parts the routed netlist is checked whole against the reference. With parts, the
# synthesized netlist, which keeps them with the ports of the RTL, is checked part by part: each
# part's module against the part's reference (job_PART.yaml) and the rest of the unit against
# the unit's reference (job.yaml), with the other parts' modules taken out as black boxes. The
# routed netlist is then checked whole against the synthesized one, gates against gates
# (job_routed.yaml). The router's repair adds ports to a kept module, so its own modules cannot
# be compared with the RTL's.
cp "$results/6_final.v" "$out/eq/in/net.v"
# Writes the synthesized netlist less the modules named, to be compared as black boxes
drop_modules() {
  python3 - "$out/synth/$unit.v" "$@" <<'DROP'
import re
import sys

source, target, parts = sys.argv[1], sys.argv[2], set(sys.argv[3:])
text = open(source).read()
kept, dropped = [], set()
for module in re.split(r"(?m)^(?=module\s)", text):
    name = re.match(r"module\s+(\S+?)\s*[(;#]", module)
    if name and name[1] in parts:
        dropped.add(name[1])
        continue
    kept.append(module)
if dropped != parts:
    sys.exit(f"pnr: no module {', '.join(sorted(parts - dropped))} in the synthesized netlist")
open(target, "w").write("".join(kept))
DROP
}
if (( ${#parts[@]} > 0 )); then
  cp "$out/synth/$unit.v" "$out/eq/in/synth.v"
  drop_modules "$out/eq/in/synth_rest.v" "${parts[@]}" || exit 1
  for part in "${parts[@]}"; do
    drop_modules "$out/eq/in/synth_$part.v" "$unit" $(other_boxes "$part" | sed 's/^--blackbox //') \
      || exit 1
  done
fi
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
# Both designs are compared from the reset on, as the block is always reset before use. A part
# without the reset port is compared from any start, and one without a clock as logic alone.
# Where the reference holds x (a read past the end of an array, an undriven net or a case that
# names no default), the netlist may give any value there. Such a pass is marked in the verdict.
x_care=free
# Words: JOB TOP GOLDEN CANDIDATE, and a reference's name (ref or ref_PART) or nothing for two
# netlists
write_job() {
  local job=$1 top=$2 golden=$3 candidate=$4 ref=${5:-} golden_x=free
  {
    if [[ -n $ref ]]; then
      if grep -qE '^(x|undriven|full_case|parallel_case) ' "$out/eq/in/$ref.found"; then
        golden_x=dont_care
        x_care=dont_care
      fi
      echo "input_paths:"
      echo "  - ['in/$golden', 'in/$ref.v.boxes']"
      echo "  - ['in/$candidate', 'in/$ref.v.boxes']"
    else
      echo "input_paths: ['in/$golden', 'in/$candidate']"
    fi
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    echo "liberty_files: [$(IFS=,; echo "${eq_libs[*]}")]"
    echo "mode: replace"
    echo "golden_x: $golden_x"
    if [[ -n $ref ]]; then
      echo "coarse_cells: true"
      echo "hints: ['in/stages']"
    fi
    if grep -qE '^\s*input\b.*\bclk_i\b' "$out/eq/in/$golden"; then
      echo "clock: ['clk_i']"
    fi
    if grep -qE '^\s*input\b.*\brst_ni\b' "$out/eq/in/$golden"; then
      echo "reset: {rst_ni: 0}"
      echo "reset_cycles: 2"
    fi
    echo "threads: $cores"
    echo "max_size: 536870912"
    echo "budget_wall_s: 3600"
    echo "report_json: 'report${job#job}.json'"
    # PNR_EQ_RSS_GB caps the check's memory, and a check stopped at the cap gives no answer.
    if [[ -n ${PNR_EQ_RSS_GB:-} ]]; then
      echo "budget_rss_gb: $PNR_EQ_RSS_GB"
    fi
  } > "$out/eq/$job.yaml"
}
# The parts go last, in the order given.
jobs=(job)
if (( ${#parts[@]} > 0 )); then
  jobs=(job_routed job)
  write_job job_routed "$unit" synth.v net.v
  write_job job "$unit" ref.v synth_rest.v ref
  for part in "${parts[@]}"; do
    jobs+=("job_$part")
    write_job "job_$part" "$part" "ref_$part.v" "synth_$part.v" "ref_$part"
  done
else
  write_job job "$unit" ref.v net.v ref
fi

# Exit 0 alone is a proof: 1 is a difference, 2 no answer, 3 to 5 a refused input or a crash.
# With parts the first job that fails is named in the verdict.
eq_result() {
  local rc=0 job where=""
  for job in "${jobs[@]}"; do
    (cd "$out/eq" && eqcheck --config "$job.yaml") || rc=$?
    if (( rc != 0 )); then
      (( ${#parts[@]} > 0 )) && where=" ($job)"
      case $rc in
        1) echo "different$where" > "$out/eqcheck.txt" ;;
        2) echo "no answer$where" > "$out/eqcheck.txt" ;;
        *) echo "refused ($rc)$where" > "$out/eqcheck.txt" ;;
      esac
      return $rc
    fi
  done
  local verdict=equivalent
  (( ${#parts[@]} > 0 )) && verdict="equivalent by parts"
  [[ $x_care == dont_care ]] && verdict="$verdict, x as don't care"
  echo "$verdict" > "$out/eqcheck.txt"
}
step eqcheck eq_result

# CHECKS
# A figure that is missing or cannot be read fails here as well. check.log lists the faults.
step check python3 tools/pnr_table.py --check "$out"

echo "passed" > "$out/status.txt"
