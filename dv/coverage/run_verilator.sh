#!/usr/bin/env bash
# Runs one cocotb test module under Verilator with line and branch coverage and checks its results.
# usage: run_verilator.sh BUILD_DIR TOPLEVEL TEST_MODULE PYTHONPATH FILELIST [MODEL_DIR]
# Runs that share a MODEL_DIR build the model once.
set -euo pipefail
build=$1
top=$2
module=$3
pypath=$4
filelist=$5
model=${6:-$build/obj}

root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)
mkdir -p "$model"
model=$(cd "$model" && pwd)
rm -f "$build/results.xml" "$build/coverage.dat"

libdir=$(python3 -m cocotb_tools.config --lib-dir)
harness=$(python3 -m cocotb_tools.config --share)/lib/verilator/verilator.cpp
jobs=${COVERAGE_JOBS:-2}
seed=${SIM_SEED:-1}

# BUILD
start=$(date +%s)
verilator -cc --exe --timing -Mdir "$model" --top-module "$top" \
  --timescale 1ns/1ps --vpi --public-flat-rw --prefix Vtop -o Vtop \
  -LDFLAGS "-Wl,-rpath,$libdir -L$libdir -lcocotbvpi_verilator" \
  --coverage-line --assert --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  -F "$root/$filelist" "$harness" > "$build/build.log" 2>&1 || { tail -n 40 "$build/build.log"; exit 1; }
make -s -C "$model" -j "$jobs" -f Vtop.mk >> "$build/build.log" 2>&1 || { tail -n 40 "$build/build.log"; exit 1; }
built=$(date +%s)

# RUN
export COCOTB_TEST_MODULES=$module
export COCOTB_TOPLEVEL=$top
export COCOTB_RESULTS_FILE=$build/results.xml
export PYGPI_PYTHON_BIN=$(cocotb-config --python-bin)
export GPI_USERS="$(cocotb-config --libpython);$(python3 -m cocotb_tools.config --pygpi-entry-point)"
export PYTHONPATH=$pypath:$root/dv/model:$root/dv/lib${PYTHONPATH:+:$PYTHONPATH}
export COCOTB_RANDOM_SEED=${COCOTB_RANDOM_SEED:-1}

cd "$build"
set +e
"$model/Vtop" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +verilator+coverage+file+"$build/coverage.dat" > "$build/sim.log" 2>&1
status=$?
set -e
done_at=$(date +%s)
tail -n 40 "$build/sim.log"
echo "$top $module: build $((built - start)) s, run $((done_at - built)) s" | tee "$build/time.txt"
if [ $status -ne 0 ]; then
  echo "Verilator run exited with status $status" >&2
fi
if [ ! -s "$build/coverage.dat" ]; then
  echo "FAIL: no coverage data written" >&2
  status=1
fi
python3 "$root/dv/check_results.py" "$build/results.xml" "$root/dv/known_issues.txt" || status=1
exit $status
