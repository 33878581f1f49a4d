#!/usr/bin/env bash
# Builds a Verilator model with line, branch and cover-point coverage, or runs one cocotb test module on it.
# usage: run_verilator.sh build MODEL_DIR TOPLEVEL FILELIST [VERILATOR_ARGS...]
#        run_verilator.sh run MODEL_DIR RUN_DIR TOPLEVEL TEST_MODULE PYTHONPATH
# Runs that share a model directory share one build. Every run starts from random initial state with
# its own Verilator seed, and writes coverage.dat, results.xml, sim.log, time.txt and status.
set -euo pipefail
mode=$1
shift
root=$(cd "$(dirname "$0")/../.." && pwd)
jobs=${COVERAGE_JOBS:-2}

# user and system seconds that /usr/bin/time wrote, summed
cpu_seconds() {
  awk 'END { if (NF == 2) printf "%.0f", $1 + $2; else printf "unknown" }' "$1"
}

build() {
  local model=$1 top=$2 filelist=$3
  shift 3
  local libdir harness start
  mkdir -p "$model"
  model=$(cd "$model" && pwd)
  libdir=$(python3 -m cocotb_tools.config --lib-dir)
  harness=$(python3 -m cocotb_tools.config --share)/lib/verilator/verilator.cpp
  start=$(date +%s)
  rm -f "$model/Vtop"
  verilator -cc --exe --timing -Mdir "$model" --top-module "$top" \
    --timescale 1ns/1ps --vpi --prefix Vtop -o Vtop "$@" \
    -LDFLAGS "-Wl,-rpath,$libdir -L$libdir -lcocotbvpi_verilator" \
    --coverage-line --coverage-user --assert --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
    -F "$root/$filelist" "$harness" > "$model/build.log" 2>&1 || { tail -n 40 "$model/build.log"; exit 1; }
  make -s -C "$model" -j "$jobs" -f Vtop.mk OPT_FAST=-O2 >> "$model/build.log" 2>&1 || { tail -n 40 "$model/build.log"; exit 1; }
  echo "$top: model built in $(($(date +%s) - start)) s" | tee "$model/time.txt"
}

run() {
  local model=$1 dir=$2 top=$3 module=$4 pypath=$5
  local seed start status
  model=$(cd "$model" && pwd)
  mkdir -p "$dir"
  dir=$(cd "$dir" && pwd)
  rm -f "$dir/results.xml" "$dir/coverage.dat" "$dir/status" "$dir/time.txt" "$dir/cpu.txt"
  # a seed of its own for every module, so that no two runs start from the same state
  seed=$(( ${SIM_SEED:-1} + $(printf '%s' "$module" | cksum | cut -d' ' -f1) % 100000 ))

  export COCOTB_TEST_MODULES=$module
  export COCOTB_TOPLEVEL=$top
  export COCOTB_RESULTS_FILE=$dir/results.xml
  export PYGPI_PYTHON_BIN=$(cocotb-config --python-bin)
  export GPI_USERS="$(cocotb-config --libpython);$(python3 -m cocotb_tools.config --pygpi-entry-point)"
  export PYTHONPATH=$pypath:$root/dv/model:$root/dv/lib${PYTHONPATH:+:$PYTHONPATH}
  export COCOTB_RANDOM_SEED=${COCOTB_RANDOM_SEED:-1}

  cd "$dir"
  start=$(date +%s)
  set +e
  /usr/bin/time -f "%U %S" -o "$dir/cpu.txt" "$model/Vtop" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +verilator+coverage+file+"$dir/coverage.dat" > "$dir/sim.log" 2>&1
  status=$?
  set -e
  tail -n 40 "$dir/sim.log"
  echo "$module: run $(($(date +%s) - start)) s, $(cpu_seconds "$dir/cpu.txt") s CPU, Verilator seed $seed" \
    | tee "$dir/time.txt"
  if [ $status -ne 0 ]; then
    echo "FAIL: Verilator run of $module exited with status $status" >&2
  fi
  if [ ! -s "$dir/coverage.dat" ]; then
    echo "FAIL: $module wrote no coverage data" >&2
    status=1
  fi
  python3 "$root/dv/check_results.py" "$dir/results.xml" "$root/dv/known_issues.txt" || status=1
  echo $status > "$dir/status"
  return $status
}

case $mode in
  build) build "$@" ;;
  run) run "$@" ;;
  *)
    echo "usage: $0 build MODEL_DIR TOPLEVEL FILELIST [VERILATOR_ARGS...] | run MODEL_DIR RUN_DIR TOPLEVEL TEST_MODULE PYTHONPATH" >&2
    exit 2
    ;;
esac
