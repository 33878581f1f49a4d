#!/usr/bin/env bash
# Writes one unit as elaborated by synthesis (gatesyn elab) to a flat Verilog module.
# usage: elab_flat.sh TOP OUTPUT SOURCE...
set -euo pipefail
top=$1
output=$2
shift 2

rm -f "$output"
gatesyn elab --top "$top" -o "$output" "$@"
test -s "$output"
