#!/usr/bin/env bash
# Equivalence of a netlist with its RTL
set -uo pipefail

top=${1:?usage: equiv.sh TOP [UNIT...]}
shift
units=("$@")
file_list=${FILE_LIST:-rtl/$top.f}
netlist=${NETLIST:-build/synth/$top/$top.v}
source_netlist=${SOURCE_NETLIST:-}
read -ra hard_units <<< "${HARD_UNITS:-}"
layout_only=${LAYOUT_ONLY:-}
rtl_netlist=${source_netlist:-$netlist}
stages_dir=${STAGES_DIR-$(dirname "$rtl_netlist")/stages}
out_dir=${OUT_DIR:-build/equiv/$top}
threads=${THREADS:-2}
budget_s=${BUDGET_S:-3600}
budget_gb=${BUDGET_GB:-8}
platform=${PLATFORM_DIR:-${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow folder}/platforms/asap7}

# Check inputs
for file in "$file_list" "$netlist" $source_netlist; do
  [[ -f $file ]] || { echo "equiv: $file not found" >&2; exit 2; }
done
if [[ -n $stages_dir && ! -d $stages_dir ]]; then
  echo "equiv: no stages folder $stages_dir, the search runs without hints"
  stages_dir=""
fi

# Collect the libraries that synthesis read
lib_dir=$platform/lib/NLDM
libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$lib_dir/asap7sc7p5t_$group")
done
macro_libs=()
for model in $(grep -h '\.v$' dv/models/models.f); do
  macro=$(basename "$model" .v)
  [[ -f $lib_dir/$macro.lib ]] && macro_libs+=("$lib_dir/$macro.lib")
done
for lib in "${libs[@]}" "${macro_libs[@]}"; do
  [[ -f $lib ]] || { echo "equiv: $lib not found" >&2; exit 2; }
done

# Print a quoted list for the job file
yaml_list() {
  local text="" item
  for item in "$@"; do
    text+="${text:+, }'$item'"
  done
  echo "[$text]"
}

# Copy the modules of one netlist job
# The job's own module comes with the modules below it that are not units,
# because the reference holds those flattened. Units below it stay as boxes.
netlist_modules() {
  local job_top=$1
  shift
  awk -v job_top="$job_top" -v boxed="$*" '
    BEGIN { n = split(boxed, names, " "); for (i = 1; i <= n; i++) box[names[i]] = 1 }
    FNR == 1 { pass++ }
    /^module / { name = $2; sub(/[ (;].*/, "", name); defined[name] = 1 }
    pass == 1 && /^  [A-Za-z_][A-Za-z0-9_$]* / && !/_ASAP7_/ { uses[name, $1] = 1 }
    pass == 2 && FNR == 1 {
      wanted[job_top] = 1
      queue[1] = job_top
      tail = 1
      for (head = 1; head <= tail; head++) {
        for (child in defined) {
          if (((queue[head], child) in uses) && !(child in box) && !(child in wanted)) {
            wanted[child] = 1
            queue[++tail] = child
          }
        }
      }
    }
    pass == 2 && /^module / { keep = (name in wanted) }
    pass == 2 && keep { print }
    pass == 2 && /^endmodule/ { keep = 0 }
  ' "$rtl_netlist" "$rtl_netlist"
}

# Prove one job: the design or one unit of it
# The checker refuses inputs in its working folder and paths through links,
# so each job runs in a real folder of its own with its inputs in in/.
# Write a job's reference in a fresh folder, with the given units as boxes
write_reference() {
  local job_top=$1
  shift
  local work
  work=$(realpath -m "$out_dir/$job_top")
  rm -rf "$work"
  mkdir -p "$work/in"
  local ref_options=(--top "$job_top" -o "$work/in/ref.v" --findings "$work/in/findings.txt")
  local lib box
  for lib in "${macro_libs[@]}"; do
    ref_options+=(--lib "$lib")
  done
  for box in "$@"; do
    ref_options+=(--blackbox "$box")
  done
  if ! gatesyn ref "${ref_options[@]}" -f "$file_list" > "$work/ref.log" 2>&1; then
    echo "FAIL  equiv-$job_top  (no reference, log $work/ref.log)"
    return 1
  fi
}

prove() {
  local job_top=$1
  shift
  local boxes=("$@")
  local work
  work=$(realpath -m "$out_dir/$job_top")

  # Write the reference with the units below as boxes
  write_reference "$job_top" "${boxes[@]}" || return 1

  # Take the netlist side
  netlist_modules "$job_top" "${boxes[@]}" > "$work/in/net.v"
  if ! grep -q "^module $job_top\b" "$work/in/net.v"; then
    echo "FAIL  equiv-$job_top  (module not in $rtl_netlist)"
    return 1
  fi
  local hints=()
  if [[ -n $stages_dir ]]; then
    cp -al "$(realpath "$stages_dir")" "$work/in/stages"
    hints=(in/stages)
  fi

  # Let an x of the reference take any value where the RTL leaves one open
  local golden_x=free
  if grep -qE '^(x|undriven|full_case|parallel_case) ' "$work/in/findings.txt"; then
    golden_x=dont_care
    echo "equiv: $job_top leaves values open in the RTL, see $work/in/findings.txt"
  fi

  # Write the job
  cat > "$work/job.yaml" << EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$job_top'
verilog_design2_top: '$job_top'
liberty_files: $(yaml_list "${libs[@]}" "${macro_libs[@]}")
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: $(yaml_list "${hints[@]}")
threads: $threads
budget_wall_s: $budget_s
budget_rss_gb: $budget_gb
report_json: report.json
log_file: eqcheck.log
EOF

  # Run it
  echo "equiv: proving $job_top (boxes: ${boxes[*]:-none}, golden x $golden_x)"
  run_job "$work" "$job_top" "$job_top" "$golden_x"
}

# Run the job of a folder, record it and give its verdict
# Only exit 0 is a proof. A budget that runs out ends as 2, no answer.
run_job() {
  local work=$1 name=$2 record=$3 note=$4
  local start=$SECONDS status seconds cells
  (cd "$work" && eqcheck --config job.yaml > run.log 2>&1)
  status=$?
  seconds=$((SECONDS - start))
  cells=$(grep -cE '^\s+[A-Za-z0-9_]+_ASAP7_75t_R\s' "$work/in/net.v")
  echo "$record $status $seconds $cells $note" >> "$out_dir/results.txt"
  if [[ $status -eq 0 ]]; then
    echo "PASS  equiv-$name  ($seconds s, $cells cells)"
    return 0
  fi
  echo "FAIL  equiv-$name  (exit $status after $seconds s, log $work/run.log)"
  grep -i 'verdict' "$work/run.log" | tail -n 2 | sed 's/^/      /'
  return 1
}

# Copy a netlist without the cells that carry no logic
strip_physical() {
  awk '
    /^ +(TAPCELL|FILLER|DECAP)[A-Za-z0-9_]*_ASAP7_75t_[RLS]L? / { skip = 1 }
    !skip { print }
    skip && /\);/ { skip = 0 }
  ' "$1"
}

# Write the ports of the hard units, as the top job's reference has them
hard_boxes() {
  awk -v hard="${hard_units[*]}" '
    BEGIN { n = split(hard, names, " "); for (i = 1; i <= n; i++) wanted[names[i]] = 1 }
    /^\(\* blackbox \*\)/ { pending = $0; next }
    /^module / { name = $2; sub(/[ (;].*/, "", name); keep = (name in wanted); if (keep && pending != "") print pending }
    { pending = "" }
    keep { print }
    /^endmodule/ { keep = 0 }
  ' "$out_dir/$top/in/ref.v.boxes"
}

# Prove the routed netlist against the netlist the layout started from
# The layout keeps the names of the registers, so the two are compared
# register by register. Registers that the layout removed stay unpaired.
prove_layout() {
  local work
  work=$(realpath -m "$out_dir/$top.layout")
  rm -rf "$work"
  mkdir -p "$work/in"

  # Take both netlists
  strip_physical "$source_netlist" > "$work/in/source.v"
  strip_physical "$netlist" > "$work/in/net.v"
  echo "// hard units" > "$work/in/boxes.v"
  if [[ ${#hard_units[@]} -gt 0 ]]; then
    if [[ ! -f $out_dir/$top/in/ref.v.boxes ]]; then
      echo "FAIL  equiv-$top-layout  (no ports of the hard units, the top job wrote no reference)"
      return 1
    fi
    hard_boxes >> "$work/in/boxes.v"
    local unit
    for unit in "${hard_units[@]}"; do
      if ! grep -q "^module $unit\b" "$work/in/boxes.v"; then
        echo "FAIL  equiv-$top-layout  (no ports of $unit in the top job's reference)"
        return 1
      fi
    done
  fi

  # Write the job
  cat > "$work/job.yaml" << EOF
input_paths:
  - ['in/source.v', 'in/boxes.v']
  - ['in/net.v', 'in/boxes.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: $(yaml_list "${libs[@]}" "${macro_libs[@]}")
registers: paired
mode: strict
clock: ['clk']
threads: $threads
budget_wall_s: $budget_s
budget_rss_gb: $budget_gb
report_json: report.json
log_file: eqcheck.log
EOF

  # Run it
  echo "equiv: proving $netlist against $source_netlist (hard units: ${hard_units[*]:-none}, registers paired)"
  run_job "$work" "$top-layout" "$top.layout" paired
}

mkdir -p "$out_dir"
: > "$out_dir/results.txt"
overall=0


# Prove the synthesized netlist against the RTL
# Each unit boxes the other units, and the top boxes them all. Hard units are
# boxes in every job and are proved with their own netlists.
echo "equiv: $rtl_netlist against $file_list, top $top"
if [[ ${#hard_units[@]} -gt 0 ]]; then
  echo "equiv: hard units, boxed here: ${hard_units[*]}"
fi
soft_units=()
for unit in "${units[@]}"; do
  [[ " ${hard_units[*]} " == *" $unit "* ]] || soft_units+=("$unit")
done
if [[ -n $layout_only ]]; then
  # The RTL link is not proved, which the results and the exit status show
  echo "equiv: $rtl_netlist is not proved against the RTL here (LAYOUT_ONLY)"
  echo "$top - 0 0 not-run" >> "$out_dir/results.txt"
  if [[ ${#hard_units[@]} -gt 0 ]]; then
    # Write the reference alone, which gives the hard units' ports
    write_reference "$top" "${hard_units[@]}" || overall=1
  fi
elif [[ ${#soft_units[@]} -eq 0 ]]; then
  prove "$top" "${hard_units[@]}" || overall=1
else
  for unit in "${soft_units[@]}" "$top"; do
    others=("${hard_units[@]}")
    for other in "${soft_units[@]}" "$top"; do
      [[ $other != "$unit" ]] && others+=("$other")
    done
    prove "$unit" "${others[@]}" || overall=1
  done
fi

# Prove the routed netlist against the synthesized one
if [[ -n $source_netlist ]]; then
  prove_layout || overall=1
fi
echo "equiv: results in $out_dir/results.txt (job, exit, seconds, cells, golden x or registers)"
exit $overall
