#!/usr/bin/env bash
# Gate-level simulation of the synthesized netlist with the project's RAM models, on the simulator
# (Poppy): the reset check in four states with every register and RAM word at X, then one cocotb
# test in Poppy's compiled two-state mode from a random start state. The
# four-state run managed under 25 cycles a second with cocotb, the compiled one 1,400 to 3,900.
# usage: run_gls.sh BUILD_DIR NETLIST CELL_DIR [reset|test|all] [attn|afc]
set -euo pipefail
build=$1
netlist=$2
cells=$3
step=${4:-all}
block=${5:-attn}

root=$(cd "$(dirname "$0")/.." && pwd)

case $step in
  reset | test | all) ;;
  *)
    echo "FAIL: unknown step $step (reset, test or all)" >&2
    exit 1
    ;;
esac

# BLOCKS
# Lintel-AFC has no RAM macro, and its test is the first case of test_afc_top, filtered by name.
case $block in
  attn)
    synth_target="make synth"
    reset_list=$root/dv/gls/reset.f
    reset_top=lntl_gls_reset_tb
    top=lntl_attn
    extra_sources=(-F "$root/dv/sim/macros.f")
    test_module=test_gls
    test_filter=
    test_path=$root/dv/gls
    ;;
  afc)
    synth_target="make afc-synth"
    reset_list=$root/dv/gls/afc_reset.f
    reset_top=lntl_afc_gls_reset_tb
    top=lntl_afc
    extra_sources=()
    test_module=test_afc_top
    test_filter='^test_afc_top\.main/name=white_a$'
    test_path=$root/dv/afc:$root/dv/tests/cases
    ;;
  *)
    echo "FAIL: unknown block $block (attn or afc)" >&2
    exit 1
    ;;
esac

if [ ! -f "$netlist" ]; then
  echo "FAIL: no netlist at $netlist (run $synth_target first)" >&2
  exit 1
fi

# Cell models: the kit's RVT files in four states. The compiled mode takes no UDP tables, so
# there the flow's own models of the three DFFHQN flip-flops stand in for the sequential file;
# a netlist with any other sequential cell does not build.
cell_models() {
  local patterns=("$@")
  local found
  for pattern in "${patterns[@]}"; do
    found=$(compgen -G "$cells/$pattern" || true)
    if [ -z "$found" ]; then
      echo "FAIL: no cell models $cells/$pattern" >&2
      return 1
    fi
    echo "$found"
  done
}
mapfile -t four_state_cells < <(cell_models "asap7sc7p5t_*_RVT_*.v" "empty.v")
mapfile -t compiled_cells < <(cell_models "asap7sc7p5t_AO_RVT_*.v" "asap7sc7p5t_INVBUF_RVT_*.v" \
  "asap7sc7p5t_OA_RVT_*.v" "asap7sc7p5t_SIMPLE_RVT_*.v" "dff.v" "empty.v")
if [ ${#four_state_cells[@]} -lt 6 ] || [ ${#compiled_cells[@]} -lt 6 ]; then
  echo "FAIL: cell models missing in $cells" >&2
  exit 1
fi

mkdir -p "$build"
build=$(cd "$build" && pwd)

# RESET FROM X
if [ "$step" = reset ] || [ "$step" = all ]; then
  start=$(date +%s)
  set +e
  poppy sim -nospecify --timescale 1ns/1ps --seed 1 "${four_state_cells[@]}" "$netlist" \
    -F "$reset_list" --top "$reset_top" > "$build/reset.log" 2>&1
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
# The netlist is the top, so cocotb drives the clock.
if [ "$step" = test ] || [ "$step" = all ]; then
  rm -rf "$build/obj" "$build/results.xml"
  libdir=$(python3 -m cocotb_tools.config --lib-dir)
  harness=$(python3 -m cocotb_tools.config --share)/lib/verilator/verilator.cpp
  start=$(date +%s)
  poppy verilate -cc --exe -Mdir "$build/obj" --top-module "$top" --timescale-override 1ns/1ps \
    --vpi --public-flat-rw --prefix Vtop -o Vtop \
    -LDFLAGS "-Wl,-rpath,$libdir -L$libdir -lcocotbvpi_verilator" \
    --x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style \
    "${compiled_cells[@]}" "$netlist" "${extra_sources[@]}" "$harness" \
    > "$build/build.log" 2>&1 || { tail -n 40 "$build/build.log"; echo "FAIL: build" >&2; exit 1; }
  if grep -q "stepped down" "$build/build.log"; then
    cat "$build/build.log"
    echo "FAIL: the build fell back to the slow form" >&2
    exit 1
  fi
  make -s -C "$build/obj" -j 4 -f Vtop.mk >> "$build/build.log" 2>&1 \
    || { tail -n 40 "$build/build.log"; echo "FAIL: build" >&2; exit 1; }
  built=$(date +%s)

  export COCOTB_TEST_MODULES=$test_module
  export COCOTB_TOPLEVEL=$top
  if [ -n "$test_filter" ]; then
    export COCOTB_TEST_FILTER=$test_filter
  fi
  export COCOTB_RESULTS_FILE=$build/results.xml
  export PYGPI_PYTHON_BIN=$(cocotb-config --python-bin)
  export GPI_USERS="$(cocotb-config --libpython);$(python3 -m cocotb_tools.config --pygpi-entry-point)"
  export PYTHONPATH=$test_path:$root/dv/model:$root/dv/lib${PYTHONPATH:+:$PYTHONPATH}
  export COCOTB_RANDOM_SEED=${COCOTB_RANDOM_SEED:-1}
  seed=${SIM_SEED:-1}
  cd "$build"
  set +e
  "$build/obj/Vtop" +verilator+rand+reset+2 +verilator+seed+"$seed" > "$build/sim.log" 2>&1
  status=$?
  set -e
  tail -n 30 "$build/sim.log"
  echo "top-level test: build $((built - start)) s, run $(( $(date +%s) - built )) s, status $status"
  if [ $status -ne 0 ]; then
    echo "FAIL: the simulation exited with status $status" >&2
  fi
  python3 "$root/dv/check_results.py" "$build/results.xml" "$root/dv/known_issues.txt" || status=1
  exit $status
fi
