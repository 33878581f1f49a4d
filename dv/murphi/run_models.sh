#!/bin/sh
# Usage: run_models.sh [BUILD_DIR]
set -u

HERE=$(cd "$(dirname "$0")" && pwd)
OUT=${1:-build/murphi}
LIMIT=300
MODELS="bf_messages bf_pipeline"

mkdir -p "$OUT" || exit 1
for tool in rumur cc timeout; do
  command -v "$tool" > /dev/null || { echo "model: $tool not found"; exit 1; }
done

status=0
for model in $MODELS; do
  log="$OUT/$model.log"

  # GENERATE AND BUILD
  if ! rumur --threads 1 --deadlock-detection stuck "$HERE/$model.m" -o "$OUT/$model.c" > "$log" 2>&1; then
    echo "model: $model: rumur failed, see $log"
    status=1
    continue
  fi
  if ! cc -O2 -mcx16 -o "$OUT/$model" "$OUT/$model.c" -lpthread >> "$log" 2>&1; then
    echo "model: $model: compile failed, see $log"
    status=1
    continue
  fi

  # CHECK
  timeout "$LIMIT" "$OUT/$model" >> "$log" 2>&1
  rc=$?
  summary=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$log" | tail -n 1 | sed 's/^[[:space:]]*//')
  if [ "$rc" -eq 124 ]; then
    echo "model: $model: no result within $LIMIT s"
    status=1
  elif [ "$rc" -ne 0 ]; then
    echo "model: $model: exit status $rc, see $log"
    grep -E 'failed|deadlock|error' "$log" | head -n 5
    status=1
  elif ! grep -q 'No error found' "$log" || [ -z "$summary" ]; then
    echo "model: $model: no completion report, see $log"
    status=1
  else
    echo "model: $model: pass, $summary"
  fi
done

exit $status
