#!/usr/bin/env bash
# Gate-level simulation of the synthesized netlist on the simulator (Poppy), four states, every
# register and RAM word starting at X: the reset check, then the cocotb test with a full window.
# usage: run_gls.sh BUILD_DIR NETLIST CELL_DIR [reset|test|all] [extra simulator words...]
set -euo pipefail
build=$1
netlist=$2
cells=$3
step=${4:-all}
shift $(( $# < 4 ? $# : 4 ))

root=$(cd "$(dirname "$0")/.." && pwd)

if [ ! -f "$netlist" ]; then
  echo "FAIL: no netlist at $netlist (run make synth first)" >&2
  exit 1
fi
cell_files=()
for pattern in "asap7sc7p5t_*_RVT_*.v" "empty.v"; do
  found=$(compgen -G "$cells/$pattern" || true)
  if [ -z "$found" ]; then
    echo "FAIL: no cell models $cells/$pattern" >&2
    exit 1
  fi
  while read -r file; do cell_files+=("$file"); done <<< "$found"
done

mkdir -p "$build"
build=$(cd "$build" && pwd)
gate_words=(-nospecify --timescale 1ns/1ps --seed 1 "${cell_files[@]}" "$netlist")

# RESET FROM X
if [ "$step" = reset ] || [ "$step" = all ]; then
  start=$(date +%s)
  set +e
  poppy sim "${gate_words[@]}" -F "$root/dv/gls/reset.f" --top lntl_gls_reset_tb "$@" \
    > "$build/reset.log" 2>&1
  status=$?
  set -e
  tail -n 20 "$build/reset.log"
  echo "reset check: simulator status $status, $(( $(date +%s) - start )) s"
  if [ $status -ne 0 ] || ! grep -q "^reset from X: .* known and idle" "$build/reset.log"; then
    echo "FAIL: reset check, see $build/reset.log" >&2
    exit 1
  fi
fi

# TOP-LEVEL TEST
if [ "$step" = test ] || [ "$step" = all ]; then
  rm -f "$build/results.xml"
  vpi=$(cocotb-config --lib-name-path vpi icarus)
  export COCOTB_TEST_MODULES=test_gls
  export COCOTB_TOPLEVEL=lntl_attn_tb
  export COCOTB_RESULTS_FILE=$build/results.xml
  export PYGPI_PYTHON_BIN=$(cocotb-config --python-bin)
  export GPI_USERS="$(cocotb-config --libpython);$(python3 -m cocotb_tools.config --pygpi-entry-point)"
  export PYTHONPATH=$root/dv/gls:$root/dv/model:$root/dv/lib${PYTHONPATH:+:$PYTHONPATH}
  export COCOTB_RANDOM_SEED=${COCOTB_RANDOM_SEED:-1}
  start=$(date +%s)
  cd "$build"
  set +e
  poppy sim "${gate_words[@]}" -F "$root/dv/gls/gls.f" --top lntl_attn_tb -vpi "$vpi" "$@" \
    > "$build/sim.log" 2>&1
  status=$?
  set -e
  tail -n 30 "$build/sim.log"
  echo "top-level test: simulator status $status, $(( $(date +%s) - start )) s"
  python3 "$root/dv/check_results.py" "$build/results.xml" "$root/dv/known_issues.txt"
  exit $status
fi
