#!/bin/bash
# Usage: run_models.sh [BUILD_DIR [MODEL:RUN ...]]
set -u

HERE=$(cd "$(dirname "$0")" && pwd)
OUT=${1:-build/murphi}
LIMIT=300
WALL=1800
JOBS=${MODEL_JOBS:-$(nproc)}

# Each run is a model and the value of its RUN constant, or - for a model
# without one. The largest runs come first so that parallel jobs end together.
RUNS="bf_pipeline:4 bf_pipeline:0 bf_messages:4 bf_messages:10 bf_messages:0 bf_messages:1
bf_messages:5 bf_messages:9 bf_messages:6 bf_pipeline:3 bf_messages:8 bf_messages:3 bf_messages:7
bf_messages:12 bf_messages:13 bf_messages:14 bf_messages:15 bf_messages:16 bf_messages:17
bf_pipeline:2 bf_pipeline:1 bf_messages:11 bf_messages:2 bf_agree_cycle:-"
if [ $# -gt 1 ]; then
  shift
  RUNS="$*"
fi

mkdir -p "$OUT" || exit 1
for tool in rumur cc timeout sed nproc /usr/bin/time; do
  command -v "$tool" > /dev/null || { echo "model: $tool not found"; exit 1; }
done

# One run, with its verdict written to $OUT/NAME.result and its exit status
# 0 only for a pass.
check() {
  local model=$1 config=$2 name=$3
  local log="$OUT/$name.log" src="$OUT/$name.m" cpu="$OUT/$name.cpu"
  local rc seconds summary

  # CONFIGURE
  if [ "$config" = "-" ]; then
    cp "$HERE/$model.m" "$src" || { echo "model: $name: no model file"; return 1; }
  else
    sed "s/^  RUN: 0;/  RUN: $config;/" "$HERE/$model.m" > "$src"
    if ! grep -q "^  RUN: $config;" "$src"; then
      echo "model: $name: RUN constant not found"
      return 1
    fi
  fi

  # GENERATE AND BUILD
  if ! rumur --threads 1 --deadlock-detection stuck "$src" -o "$OUT/$name.c" > "$log" 2>&1; then
    echo "model: $name: rumur failed, see $log"
    return 1
  fi
  if ! cc -O2 -mcx16 -o "$OUT/$name" "$OUT/$name.c" -lpthread >> "$log" 2>&1; then
    echo "model: $name: compile failed, see $log"
    return 1
  fi

  # CHECK
  # The limit is on CPU time, so that a loaded machine does not fail a run. The
  # wall-clock time-out only catches a run that stops making progress.
  rm -f "$cpu"
  timeout "$WALL" /usr/bin/time -f '%U %S' -o "$cpu" \
    sh -c 'ulimit -t "$1" && exec "$2"' run "$LIMIT" "$OUT/$name" >> "$log" 2>&1
  rc=$?
  seconds=$(tail -n 1 "$cpu" 2> /dev/null | awk '/^[0-9.]+ [0-9.]+$/ { printf "%.0f", $1 + $2 }')
  summary=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$log" | tail -n 1 | sed -e 's/^[[:space:]]*//' -e 's/\.$//')
  if [ "$rc" -eq 124 ]; then
    echo "model: $name: no result within $WALL s of wall-clock time"
    return 1
  elif [ -z "$seconds" ] || [ "$seconds" -ge "$LIMIT" ]; then
    echo "model: $name: no result within $LIMIT s of CPU time"
    return 1
  elif [ "$rc" -ne 0 ]; then
    echo "model: $name: exit status $rc after $seconds s, see $log"
    grep -E 'failed|deadlock|error' "$log" | head -n 5
    return 1
  elif ! grep -q 'No error found' "$log" || [ -z "$summary" ]; then
    echo "model: $name: no completion report, see $log"
    return 1
  fi
  echo "model: $name: pass, $summary, $seconds s CPU"
}

# RUN IN PARALLEL
# Every run is single-threaded, so its CPU time does not depend on the number
# of jobs. A run without a verdict file counts as a failure.
names=""
for run in $RUNS; do
  model=${run%%:*}
  config=${run#*:}
  if [ "$config" = "-" ]; then
    name=$model
  else
    name=$model.$config
  fi
  names="$names $name"
  rm -f "$OUT/$name.result" "$OUT/$name.status"
  while [ "$(jobs -pr | wc -l)" -ge "$JOBS" ]; do
    wait -n
  done
  (
    check "$model" "$config" "$name" > "$OUT/$name.result" 2>&1
    echo $? > "$OUT/$name.status"
  ) &
done
wait

# REPORT
status=0
for name in $names; do
  if [ -s "$OUT/$name.result" ]; then
    cat "$OUT/$name.result"
  else
    echo "model: $name: no verdict"
  fi
  if [ "$(cat "$OUT/$name.status" 2> /dev/null)" != "0" ]; then
    status=1
  fi
done

exit $status
