#!/usr/bin/env bash
# Testbench run in the simulator
set -uo pipefail

top=tb
seed=1
random_init=""
dpi_libs=()
sources=()
plusargs=()

# Read options
while [[ $# -gt 0 ]]; do
  case $1 in
    --top) top=$2; shift 2 ;;
    --seed) seed=$2; shift 2 ;;
    --random-init) random_init=$2; shift 2 ;;
    --dpi) dpi_libs+=(-sv_lib "${2%.so}"); shift 2 ;;
    -f|-F) sources+=("$1" "$2"); shift 2 ;;
    +*) plusargs+=("$1"); shift ;;
    *) sources+=("$1"); shift ;;
  esac
done

options=(--top "$top" --seed "$seed")
if [[ -n $random_init ]]; then
  options+=("--two-state=random:$seed" --two-state-module "$random_init")
fi

# Check that the testbench builds
# Exit with 3 when it does not, so that a mutant that breaks the build is not
# taken for one that the test caught.
echo "sim: building $top"
if ! poppy sim --lint-only "${options[@]}" "${sources[@]}" "${dpi_libs[@]}"; then
  echo "sim: $top does not build"
  exit 3
fi

# Run it
echo "sim: running $top with seed $seed"
poppy sim "${options[@]}" "${sources[@]}" "${dpi_libs[@]}" "${plusargs[@]}"
status=$?
[[ $status -eq 0 ]] || exit 1
