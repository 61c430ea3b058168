#!/usr/bin/env bash
# Equivalence of a netlist of one whole block to its RTL, macros compared at their pins:
# gatesyn writes the reference, eqcheck proves the netlist against it with synthesis's stages as hints
# usage: eq_run.sh --top TOP -f FILES.f [--define NAME] [--macro NAME] NETLIST STAGES_DIR WORK_DIR
set -euo pipefail

top=
list=
defines=()
macros=()
positional=()
while [ $# -gt 0 ]; do
  case "$1" in
    --top) top=$2; shift 2 ;;
    -f) list=$2; shift 2 ;;
    --define) defines+=(-D "$2"); shift 2 ;;
    --macro) macros+=("$2"); shift 2 ;;
    -*) echo "eq_run.sh: unknown option $1"; exit 1 ;;
    *) positional+=("$1"); shift ;;
  esac
done
[ -n "$top" ] && [ -n "$list" ] && [ "${#positional[@]}" -eq 3 ] ||
  { echo "usage: eq_run.sh --top TOP -f FILES.f [--define NAME] [--macro NAME] NETLIST STAGES_DIR WORK_DIR"; exit 1; }
net=${positional[0]}
stages=${positional[1]}
[ -f "$net" ] || { echo "equivalence: no netlist at $net, not proved"; exit 1; }
[ -d "$stages" ] || { echo "equivalence: no synthesis stages at $stages, not proved"; exit 1; }
mkdir -p "${positional[2]}"
work=$(realpath "${positional[2]}")  # the checker refuses paths through symbolic links
rm -rf "$work/in"
mkdir -p "$work/in"    # and inputs in its own folder: they go one folder below

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib; do
  libs+=("$lib_dir/asap7sc7p5t_$group")
done
for macro in "${macros[@]}"; do
  libs+=("$lib_dir/$macro.lib")
done
lib_args=()
for lib in "${libs[@]}"; do lib_args+=(--lib "$lib"); done

cp "$list" "$work/in/files.f"
gatesyn ref --top "$top" "${lib_args[@]}" "${defines[@]}" -o "$work/in/ref.v" \
  --findings "$work/in/findings.txt" -f "$work/in/files.f" >"$work/ref.log" 2>&1 || { cat "$work/ref.log"; exit 1; }
cp "$net" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

# the reference holds x only where a unique or priority choice leaves no arm: dont_care there
quoted=$(printf "'%s', " "${libs[@]}")
cat >"$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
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
