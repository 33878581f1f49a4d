#!/usr/bin/env bash
# Runs one cocotb test module on the simulator (Poppy) and checks its results.
# usage: run_cocotb.sh BUILD_DIR TOPLEVEL TEST_MODULE PYTHONPATH FILELIST [extra simulator words...]
set -euo pipefail
build=$1
top=$2
module=$3
pypath=$4
filelist=$5
shift 5

root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)
rm -f "$build/results.xml"

vpi=$(cocotb-config --lib-name-path vpi icarus)
export COCOTB_TEST_MODULES=$module
export COCOTB_TOPLEVEL=$top
export COCOTB_RESULTS_FILE=$build/results.xml
export PYGPI_PYTHON_BIN=$(cocotb-config --python-bin)
export GPI_USERS="$(cocotb-config --libpython);$(python3 -m cocotb_tools.config --pygpi-entry-point)"
export PYTHONPATH=$pypath:$root/dv/model:$root/dv/lib${PYTHONPATH:+:$PYTHONPATH}
export COCOTB_RANDOM_SEED=${COCOTB_RANDOM_SEED:-1}
seed=${SIM_SEED:-1}

cd "$build"
set +e
poppy sim -F "$root/$filelist" --top "$top" --timescale 1ns/1ps --seed "$seed" \
  --two-state=random:"$seed" --two-state-module "$top" \
  -vpi "$vpi" "$@" > "$build/sim.log" 2>&1
status=$?
set -e
tail -n 40 "$build/sim.log"
if [ $status -ne 0 ]; then
  echo "simulator exited with status $status" >&2
fi
python3 "$root/dv/check_results.py" "$build/results.xml" "$root/dv/known_issues.txt"
exit $status
