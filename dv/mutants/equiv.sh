#!/usr/bin/env bash
# Prove mutant rows of the bridge equivalent: synthesize a mutated copy of rtl/ and check its
# netlist against the unchanged RTL. usage: dv/mutants/equiv.sh ID... (outside CI)
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
build=$(realpath -m "${BUILD:-build}")/mutant_equiv
: "${SYNTH_RUN:=tools/synth_run.sh}"
: "${EQ_RUN:=tools/eq_run.sh}"
apply=$(sed -n "/^apply_script='/,/^'/p" "$root/dv/mutants/run.sh" | sed '1s/^apply_script=.//;$d')
failed=0

for id in "$@"; do
  row=$(awk -F '\t' -v id="$id" '$1 == id' "$table")
  [ -n "$row" ] || { echo "$id: no such row"; failed=1; continue; }
  IFS=$'\t' read -r _ file line old new unit _ <<<"$row"
  [[ "$unit" == axb_* ]] || { echo "$id: only the bridge's rows are set up"; failed=1; continue; }
  dir=$build/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$dir/rtl"
  python3 -c "$apply" "$dir/$file" "$line" "$old" "$new" >"$dir/apply.log" 2>&1 || { echo "$id: line gone"; failed=1; continue; }
  if ! (cd "$dir" && "$root/$SYNTH_RUN" --top ptm_axi_bridge -f rtl/ptm_axi_bridge.f \
      --sdc "$root/syn/axb/constraints.sdc" --define PTM_SRAM_MACRO --macro fakeram7_64x256 \
      "$dir/synth" >"$dir/synth.log" 2>&1); then
    echo "$id: synthesis failed ($dir/synth.log)"
    failed=1
    continue
  fi
  if (cd "$root" && "$EQ_RUN" --top ptm_axi_bridge -f rtl/ptm_axi_bridge.f --define PTM_SRAM_MACRO \
      --macro fakeram7_64x256 "$dir/synth/ptm_axi_bridge.v" "$dir/synth/stages" "$dir/equiv" \
      >"$dir/equiv.log" 2>&1); then
    echo "$id: equivalent"
  else
    echo "$id: not proved ($dir/equiv.log)"
    failed=1
  fi
done
exit $failed
