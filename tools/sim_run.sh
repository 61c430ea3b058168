#!/usr/bin/env bash
# Simulator adapter: the build's neutral options in, Poppy's own options out
set -euo pipefail

args=()
seed=1
while [ $# -gt 0 ]; do
  case "$1" in
    -f) args+=(-f "$2"); shift 2 ;;
    --lib) args+=(-sv_lib "${2%.so}"); shift 2 ;;
    --top) args+=(--top "$2"); shift 2 ;;
    --seed) seed=$2; args+=(--seed "$2"); shift 2 ;;
    --param) args+=(-G "$2"); shift 2 ;;
    --define) args+=(-D "$2"); shift 2 ;;
    --random-init) args+=(--two-state="random:$seed" --two-state-module "$2"); shift 2 ;;
    --netlist) args+=(-nospecify); shift ;;
    *) args+=("$1"); shift ;;
  esac
done

exec poppy sim "${args[@]}"
