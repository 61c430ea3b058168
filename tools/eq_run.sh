#!/usr/bin/env bash
# Equivalence of a netlist of the full adapter to the RTL, the retry macros compared at their pins:
# gatesyn writes the reference, eqcheck proves the netlist against it with synthesis's stages as hints
# usage: eq_run.sh NETLIST STAGES_DIR WORK_DIR
set -euo pipefail

net=$1
stages=$2
mkdir -p "$3"
work=$(realpath "$3")  # the checker refuses paths through symbolic links
rm -rf "$work/in"
mkdir -p "$work/in"    # and inputs in its own folder: they go one folder below

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib; do
  libs+=("$lib_dir/asap7sc7p5t_$group")
done
libs+=("$lib_dir/fakeram7_64x256.lib")
lib_args=()
for lib in "${libs[@]}"; do lib_args+=(--lib "$lib"); done

grep -v '^rtl/asap7/' rtl/ptm_adapter.f >"$work/in/files.f"
gatesyn ref --top ptm_adapter "${lib_args[@]}" -D PTM_SRAM_MACRO -o "$work/in/ref.v" \
  --findings "$work/in/findings.txt" -f "$work/in/files.f" >"$work/ref.log" 2>&1 || { cat "$work/ref.log"; exit 1; }
cp "$net" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

# the reference holds x only where a unique or priority choice leaves no arm: dont_care there
quoted=$(printf "'%s', " "${libs[@]}")
cat >"$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: 'ptm_adapter'
verilog_design2_top: 'ptm_adapter'
liberty_files: [${quoted%, }]
mode: replace
golden_x: dont_care
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: 1800
log_file: eq.log
JOB

rc=0
(cd "$work" && eqcheck --config job.yaml >run.log 2>&1) || rc=$?
grep -h "Verdict" "$work/eq.log" "$work/run.log" | tail -n 1
[ "$rc" -eq 0 ] || { tail -n 20 "$work/run.log"; echo "equivalence: exit $rc, not proved"; exit 1; }
