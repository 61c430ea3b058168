#!/usr/bin/env bash
# Gate-level runs of the synthesized netlists from X: per block, the reset check and one test
# usage: run.sh [adapter] [arb] [axb]
set -uo pipefail

: "${SIM_RUN:?SIM_RUN is not set; run through make}"
: "${REF_LIB:?REF_LIB is not set; run through make}"
build=${BUILD:-build}
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=("$cells"/asap7sc7p5t_*_RVT_*.v "$cells/empty.v")
[ -f "${models[0]}" ] || { echo "FAIL gls: no cell models in $cells"; exit 1; }
blocks=("$@")
[ "${#blocks[@]}" -gt 0 ] || blocks=(adapter arb axb)

passed=0
failed=0
run() {
  local name=$1 netlist=$2 out=$3 list=$4
  shift 4
  mkdir -p "$out"
  if [ ! -f "$netlist" ]; then
    echo "FAIL gls $name: no netlist at $netlist"
    failed=$((failed + 1))
  elif "$SIM_RUN" --netlist -f "$list" "${models[@]}" "$netlist" "$@" >"$out/$name.log" 2>&1 &&
    tail -n 5 "$out/$name.log" | grep -q "^TEST .* PASSED"; then
    echo "PASS gls $name"
    passed=$((passed + 1))
  else
    echo "FAIL gls $name ($out/$name.log)"
    failed=$((failed + 1))
  fi
}

for block in "${blocks[@]}"; do
  case "$block" in
    adapter)
      netlist=$build/synth/ptm_adapter.v
      echo "The adapter's bound checkers (rtl/ptm_checkers.f) are left out: they bind into units that the flat netlist lacks."
      run reset "$netlist" "$build/gls" dv/gls/gls.f dv/gls/ptm_gls_reset_tb.sv --top ptm_gls_reset_tb --seed 1
      run replay_storm_macro "$netlist" "$build/gls" dv/gls/gls.f --define PTM_NETLIST -f dv/tb.f \
        --lib "$REF_LIB" --top ptm_tb_top --seed 1 +TEST=replay_storm_macro +SEED=1 +BER=1e-3 +RTT=100
      ;;
    arb)
      netlist=$build/arb/synth/ptm_stack_arb.v
      echo "The arbiter's bound checkers (rtl/ptm_arb_checkers.f) are left out: they bind into units that the flat netlist lacks."
      run arb_reset "$netlist" "$build/arb/gls" dv/gls/gls_arb.f dv/gls/ptm_arb_gls_reset_tb.sv \
        --top ptm_arb_gls_reset_tb --seed 1
      run arb_smoke "$netlist" "$build/arb/gls" dv/gls/gls_arb.f --define PTM_NETLIST -f dv/arb/tb.f \
        --lib "$REF_LIB" --top ptm_arb_tb --seed 1 +TEST=arb_smoke +SEED=1
      ;;
    axb)
      netlist=$build/axb/synth/ptm_axi_bridge.v
      echo "The bridge's bound checkers (rtl/ptm_axb_checkers.f) are left out: they bind into units that the flat netlist lacks."
      run axb_reset "$netlist" "$build/axb/gls" dv/gls/gls_axb.f dv/gls/ptm_axb_gls_reset_tb.sv \
        --top ptm_axb_gls_reset_tb --seed 1
      run axb_smoke "$netlist" "$build/axb/gls" dv/gls/gls_axb.f --define PTM_NETLIST -f dv/axb/tb.f \
        --lib "$REF_LIB" --top ptm_axb_tb --seed 1 +TEST=axb_smoke +SEED=1
      ;;
    *)
      echo "FAIL gls: no block named $block"
      failed=$((failed + 1))
      ;;
  esac
done
echo "gls: $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
