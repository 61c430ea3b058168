#!/usr/bin/env bash
# Synthesis of the full adapter at the ASAP7 slow corner, with the retry banks as macros
set -euo pipefail

out=${1:-build/synth}
mkdir -p "$out"
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib; do
  libs+=(--lib "$lib_dir/asap7sc7p5t_$group")
done
libs+=(--lib "$lib_dir/fakeram7_64x256.lib")

# the macro's simulation model stays out: synthesis takes the macro from its library
grep -v '^rtl/asap7/' rtl/ptm_adapter.f >"$out/files.f"

gatesyn --top ptm_adapter "${libs[@]}" --threads "$(nproc)" --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' \
  --sdc syn/constraints.sdc --same-polarity --stages "$out/stages" -D PTM_SRAM_MACRO -o "$out/ptm_adapter.v" -f "$out/files.f" \
  >"$out/synth.log" 2>&1 || { tail -n 40 "$out/synth.log"; exit 1; }
grep -E "FLOW-04[01]" "$out/synth.log"
