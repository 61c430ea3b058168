#!/usr/bin/env bash
# Gate-level runs of the synthesized netlist from X: the reset check and one top-level replay test
set -uo pipefail

: "${SIM_RUN:?SIM_RUN is not set; run through make}"
: "${REF_LIB:?REF_LIB is not set; run through make}"
netlist=${BUILD:-build}/synth/ptm_adapter.v
out=${BUILD:-build}/gls
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
mkdir -p "$out"
[ -f "$netlist" ] || { echo "FAIL gls: no netlist at $netlist"; exit 1; }
models=("$cells"/asap7sc7p5t_*_RVT_*.v "$cells/empty.v")
[ -f "${models[0]}" ] || { echo "FAIL gls: no cell models in $cells"; exit 1; }

echo "The bound checkers (rtl/ptm_checkers.f) are left out: they bind into units that the flat netlist lacks."
failed=0
run() {
  local name=$1
  shift
  if "$SIM_RUN" --netlist -f dv/gls/gls.f "${models[@]}" "$netlist" "$@" >"$out/$name.log" 2>&1 &&
    tail -n 5 "$out/$name.log" | grep -q "^TEST .* PASSED"; then
    echo "PASS gls $name"
  else
    echo "FAIL gls $name ($out/$name.log)"
    failed=$((failed + 1))
  fi
}
run reset dv/gls/ptm_gls_reset_tb.sv --top ptm_gls_reset_tb --seed 1
run replay_storm_macro --define PTM_NETLIST -f dv/tb.f --lib "$REF_LIB" --top ptm_tb_top --seed 1 \
  +TEST=replay_storm_macro +SEED=1 +BER=1e-3 +RTT=100
echo "gls: $((2 - failed)) passed, $failed failed"
[ "$failed" -eq 0 ]
