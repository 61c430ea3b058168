#!/usr/bin/env bash
# Synthesis lint of one top: refuses latches, loops, undriven and multiply driven nets
set -euo pipefail

top=$1
list=$2
shift 2
params=()
for setting in "$@"; do
  params+=(-G "$setting")
done
gatesyn lint --top "$top" --rules chip --no-latches "${params[@]}" -f "$list"
