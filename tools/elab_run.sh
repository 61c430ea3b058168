#!/usr/bin/env bash
# Synthesis lint of one top: refuses latches, loops, undriven and multiply driven nets
set -euo pipefail

top=$1
shift
for list in "$@"; do
  gatesyn lint --top "$top" --rules chip --no-latches -f "$list"
done
