#!/usr/bin/env bash
# Synthesis of one whole block at the ASAP7 slow corner
# usage: synth_run.sh --top TOP -f FILES.f --sdc SDC [--define NAME] [--macro NAME] OUT_DIR
set -euo pipefail

top=
list=
sdc=
out=
defines=()
macros=()
while [ $# -gt 0 ]; do
  case "$1" in
    --top) top=$2; shift 2 ;;
    -f) list=$2; shift 2 ;;
    --sdc) sdc=$2; shift 2 ;;
    --define) defines+=(-D "$2"); shift 2 ;;
    --macro) macros+=("$2"); shift 2 ;;
    -*) echo "synth_run.sh: unknown option $1"; exit 1 ;;
    *) out=$1; shift ;;
  esac
done
[ -n "$top" ] && [ -n "$list" ] && [ -n "$sdc" ] && [ -n "$out" ] ||
  { echo "usage: synth_run.sh --top TOP -f FILES.f --sdc SDC [--define NAME] [--macro NAME] OUT_DIR"; exit 1; }
mkdir -p "$out"

# standard cells first, since the first library sets the time unit, then the macros
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib; do
  libs+=(--lib "$lib_dir/asap7sc7p5t_$group")
done
for macro in "${macros[@]}"; do
  libs+=(--lib "$lib_dir/$macro.lib")
done

rm -rf "$out/stages"
gatesyn --top "$top" "${libs[@]}" --threads "$(nproc)" --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' \
  --sdc "$sdc" --same-polarity --stages "$out/stages" "${defines[@]}" -o "$out/$top.v" -f "$list" \
  >"$out/synth.log" 2>&1 || { tail -n 40 "$out/synth.log"; exit 1; }

# the figures: cells, registers and slack, and a clock relaxed for a far-missed path
echo "$top:"
grep -E "FLOW-04[012]" "$out/synth.log"
if grep -q "FLOW-042" "$out/synth.log"; then
  echo "synth_run.sh: $top missed its clock and synthesis relaxed it"
  exit 1
fi
