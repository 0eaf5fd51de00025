#!/usr/bin/env bash
# Block layout on ASAP7
set -euo pipefail

design=${1:-rds_chain_array}
target=${PNR_TARGET:-finish}
file_list=${FILE_LIST:-syn/$design.f}
out_dir=${OUT_DIR:-build/pnr/$design}
config=${PNR_CONFIG:-syn/config.mk}
sdc_file=${SDC_FILE:-syn/rds.sdc}
cores=${NUM_CORES:-4}
tools_dir=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow folder}"

# Check inputs
for file in "$file_list" "$config" "$sdc_file"; do
  [[ -f $file ]] || { echo "pnr: $file not found" >&2; exit 2; }
done
router=$(command -v laypnr) || { echo "pnr: laypnr not found" >&2; exit 2; }
out_dir=$(mkdir -p "$out_dir" && cd "$out_dir" && pwd)
netlist=$out_dir/synth/$design.v
results=$out_dir/results/asap7/$design/base

# Synthesize unless a netlist is already there
# Delete synth/ to synthesize again.
if [[ ! -f $netlist ]]; then
  echo "pnr: synthesizing $design"
  FILE_LIST=$file_list OUT_DIR=$out_dir/synth THREADS=${THREADS:-2} KEEP_MODULES=${KEEP_MODULES:-} \
    "$tools_dir/synth.sh" "$design" > "$out_dir/synth.out" 2>&1 || {
    tail -n 5 "$out_dir/synth.out" >&2
    echo "pnr: synthesis of $design failed, see $out_dir/synth.out" >&2
    exit 1
  }
fi
tail -n 1 "$out_dir/synth.out" 2>/dev/null || true

# Start again on a new netlist or new constraints
# make never remakes the flow's copies (-o below), so a layout would otherwise
# go on against the netlist and constraints that it started from.
sdc_copy=$results/1_2_yosys.sdc
reason=
if [[ -f $results/1_synth.odb && $netlist -nt $results/1_synth.odb ]]; then
  reason="new netlist"
elif [[ -f $sdc_copy ]] && { [[ $sdc_file -nt $sdc_copy ]] || ! cmp -s "$sdc_file" "$sdc_copy"; }; then
  reason="new constraints $sdc_file"
fi
if [[ -n $reason ]]; then
  echo "pnr: $reason, clearing the earlier layout"
  rm -rf "$out_dir/results" "$out_dir/logs" "$out_dir/reports" "$out_dir/objects"
fi

# Hand the netlist and constraints to the flow as its synthesis result
# The stock flow remakes its synthesis results on every call, and with them
# every stage, unless make is told to take both files as they are (-o).
mkdir -p "$results"
[[ -f $results/1_2_yosys.v ]] || cp -p "$netlist" "$results/1_2_yosys.v"
[[ -f $sdc_copy ]] || cp -p "$sdc_file" "$sdc_copy"

# Record the constraints of the layout for the report
{
  echo "sdc_path $(realpath "$sdc_file")"
  echo "sdc_sha256 $(sha256sum < "$sdc_copy" | cut -d ' ' -f 1)"
} > "$out_dir/constraints.txt"

# Run the flow with the router in place of openroad
# The virtual port clock takes the tree's latency from the tree onwards. The
# flow variable PNR_ALIGN_VIRTUAL_CLOCKS alone did not reach a run that
# started from an earlier placement, so a hook before the tree asks for it.
export PNR_ALIGN_VIRTUAL_CLOCKS=1
echo "pnr: $design, stage $target, $cores cores, work folder $out_dir"
start=$SECONDS
status=0
env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$(realpath "$config")" "WORK_HOME=$out_dir" \
  "DESIGN_NAME=$design" "SYNTH_NETLIST_FILES=$netlist" "OPENROAD_EXE=$router" "NUM_CORES=$cores" \
  "PRE_CTS_TCL=$tools_dir/pnr_align.tcl" \
  -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" $target \
  > "$out_dir/flow.log" 2>&1 || status=$?
echo "pnr: flow ran $((SECONDS - start)) s, exit $status, log $out_dir/flow.log"
echo "flow_s $((SECONDS - start))" >> "$out_dir/runs.txt"
if [[ $status -ne 0 ]]; then
  tail -n 15 "$out_dir/flow.log" >&2
  exit 1
fi
