#!/usr/bin/env bash
# Mutant run
set -uo pipefail

here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv
waivers=$here/waived.list
known_survivors=$here/known_survivors.list
enabled=""
jobs=$(nproc)
timeout=900
work_root=$root/build/mutants
ids=()

usage() {
  cat << 'END'
usage: run.sh [--enabled FILE] [--jobs N] [--timeout SECONDS] [--build DIR] [ID ...]
  --enabled FILE     run the rows whose unit FILE lists
  --jobs N           mutants run at once (default: all cores)
  --timeout SECONDS  wall-clock limit of each test (default 900)
  --build DIR        folder of the copies and verdicts (default build/mutants)
  ID ...             run only these rows
Tests run in the simulator alone unless TEST_ENGINE names another engine.
END
}

while [[ $# -gt 0 ]]; do
  case $1 in
    --enabled) enabled=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --timeout) timeout=$2; shift 2 ;;
    --build) work_root=$(mkdir -p "$2" && cd "$2" && pwd); shift 2 ;;
    --one) one=$2; shift 2 ;;
    -h|--help) usage; exit 0 ;;
    -*) usage >&2; exit 2 ;;
    *) ids+=("$1"); shift ;;
  esac
done
cd "$root"

# Run one mutant and write its verdict
run_one() {
  local id=$1 file line old new test_name unit class
  IFS=$'\t' read -r _ file line old new test_name unit class < <(awk -F '\t' -v id="$id" '$1 == id' "$table")
  local work=$work_root/$id
  local verdict_file=$work_root/$id.verdict
  rm -rf "$work"
  mkdir -p "$work"

  # Copy the tree without build output
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$work" -xf -

  # Apply the fault, finding the line again if it has moved
  local target=$line
  if [[ $(awk -v n="$line" 'NR == n { gsub(/^[ \t]+|[ \t]+$/, ""); print }' "$work/$file") != "$old" ]]; then
    target=$(OLD=$old awk '{ text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text) } text == ENVIRON["OLD"] { print NR }' \
      "$work/$file")
    if [[ $(printf '%s\n' "$target" | grep -c .) -ne 1 ]]; then
      echo "gone" > "$verdict_file"
      echo "FAIL  mutant-$id  (line $file:$line is gone)"
      return
    fi
  fi
  NEW=$new awk -v n="$target" 'NR == n { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } { print }' \
    "$work/$file" > "$work/$file.mutant" && mv "$work/$file.mutant" "$work/$file"

  # Run the catching test on the copy
  # Only a failing test kills the mutant. A copy that does not build, or a test
  # that runs out of wall-clock time, is no kill.
  if [[ $test_name == "-" ]]; then
    echo "notest" > "$verdict_file"
    echo "FAIL  mutant-$id  (no catching test named)"
    return
  fi
  # Take the row's own wall-clock limit from its list line, for a row that hangs its simulation
  local limit=$timeout listed="" waived=""
  [[ -f $known_survivors ]] && listed=$(grep -E "^$id[[:space:]]" "$known_survivors")
  [[ -f $waivers ]] && waived=$(grep -E "^$id[[:space:]]" "$waivers")
  if [[ "$listed $waived" =~ timeout=([0-9]+) ]]; then
    limit=${BASH_REMATCH[1]}
  fi

  # Tell a row proved equivalent from one waived without a proof
  local proof=""
  if [[ $waived =~ Equivalent,\ proved\ by\ (formal/mutants/[^ ]+\.eqy) ]]; then
    proof=${BASH_REMATCH[1]}
  fi
  # Each mutant's test has a core of its own, so its limit is not scaled for the cores
  (cd "$work" && python3 dv/run_tests.py --only "$test_name" --kinds sim,c,formal --known /dev/null \
    --engine "${TEST_ENGINE:-simulator}" --jobs 1 --timeout "$limit" --timeout-scale 1 --build "$work/build/tests" \
    --results "$work/results.tsv") \
    > "$work/mutant.log" 2>&1
  local verdict
  verdict=$(awk -F '\t' '{ print $2 }' "$work/results.tsv" 2> /dev/null)
  case $verdict in
    fail) echo "killed" > "$verdict_file"; echo "PASS  mutant-$id  (killed by $test_name)" ;;
    pass)
      if [[ -n $proof ]]; then
        echo "equivalent" > "$verdict_file"
        echo "PASS  mutant-$id  (survived $test_name, proved equivalent by $proof)"
      elif [[ -n $waived ]]; then
        echo "waived" > "$verdict_file"; echo "PASS  mutant-$id  (survived $test_name, waived without a proof)"
      elif [[ -f $known_survivors ]] && grep -q -E "^$id[[:space:]]" "$known_survivors"; then
        echo "known" > "$verdict_file"
        echo "XFAIL mutant-$id  (survived $test_name, known issue: no test catches it and no proof is made, see known_survivors.list)"
      else
        echo "survived" > "$verdict_file"; echo "FAIL  mutant-$id  (survived $test_name, $unit $class, $file:$target)"
      fi ;;
    timeout)
      if [[ -n $proof ]]; then
        echo "equivalent" > "$verdict_file"
        echo "PASS  mutant-$id  ($test_name ran out of time after $limit s, proved equivalent by $proof)"
      elif [[ -n $waived ]]; then
        echo "waived" > "$verdict_file"
        echo "PASS  mutant-$id  ($test_name ran out of time after $limit s, waived without a proof)"
      elif [[ -n $listed ]]; then
        echo "known" > "$verdict_file"
        echo "XFAIL mutant-$id  ($test_name ran out of time after $limit s, known issue: no check can fire)"
      else
        echo "timeout" > "$verdict_file"; echo "FAIL  mutant-$id  ($test_name ran out of time)"
      fi ;;
    *) echo "nobuild" > "$verdict_file"; echo "FAIL  mutant-$id  (does not build, log $work/mutant.log)" ;;
  esac
}

if [[ -n ${one:-} ]]; then
  run_one "$one"
  exit 0
fi

# Select the rows
mapfile -t rows < <(awk -F '\t' -v enabled="$enabled" -v wanted="${ids[*]}" '
  BEGIN {
    split(wanted, list, " ")
    for (i in list) chosen[list[i]] = 1
    if (enabled != "") {
      while ((getline line < enabled) > 0) {
        sub(/#.*/, "", line)
        gsub(/[ \t]/, "", line)
        if (line != "") units[line] = 1
      }
    }
  }
  $1 ~ /^m[0-9]+$/ && (($1 in chosen) || (wanted == "" && ($7 in units))) { print $1 }
' "$table")
echo "running ${#rows[@]} mutants on $jobs workers"
mkdir -p "$work_root"

# Run them
if [[ ${#rows[@]} -gt 0 ]]; then
  printf '%s\n' "${rows[@]}" | xargs -P "$jobs" -I '{}' "$here/run.sh" --timeout "$timeout" --build "$work_root" \
    --one '{}'
fi

# Check the waivers: a proof named for each equivalent row, and at most two without one
check_waivers() {
  local id reason proof unproved=0 status=0
  if [[ ! -f $waivers ]]; then
    echo "FAIL  mutant-waivers  ($(basename "$waivers") is missing)"
    return 1
  fi
  while IFS=$'\t' read -r id reason; do
    [[ $id =~ ^m[0-9]+$ ]] || continue
    if [[ $reason =~ ^Equivalent,\ proved\ by\ (formal/mutants/[^ ]+\.eqy) ]]; then
      proof=${BASH_REMATCH[1]}
      if [[ ! -f $root/$proof ]]; then
        echo "FAIL  mutant-waiver-$id  ($proof is missing)"
        status=1
      fi
    else
      unproved=$((unproved + 1))
    fi
  done < "$waivers"
  if [[ $unproved -gt 2 ]]; then
    echo "FAIL  mutant-waivers  ($unproved rows waived without a proof, at most 2)"
    status=1
  else
    echo "PASS  mutant-waivers  ($unproved rows waived without a proof, at most 2)"
  fi
  return $status
}

# Sum up
passed=0
failed=0
known=0
if check_waivers; then
  passed=$((passed + 1))
else
  failed=$((failed + 1))
fi
for id in "${rows[@]}"; do
  case $(cat "$work_root/$id.verdict" 2> /dev/null) in
    killed|equivalent|waived) passed=$((passed + 1)) ;;
    known) known=$((known + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done
[[ $known -eq 0 ]] || echo "$known known survivors, listed in $(basename "$known_survivors")"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
