#!/usr/bin/env bash
# Run each mutant of mutants.tsv against its test, on a copy of rtl/
set -uo pipefail

: "${SIM_RUN:?SIM_RUN is not set; run through make}"
: "${REF_LIB:?REF_LIB is not set; run through make}"
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$(realpath -m "${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}")
build=$(realpath -m "${BUILD:-build}")/mutants
limit=${MUTANT_TIMEOUT:-900}
jobs=${JOBS:-2}
seed=${SEED:-1}
ref_lib=$(realpath "$REF_LIB")
sim_run=$SIM_RUN
[ -e "$root/$SIM_RUN" ] && sim_run=$root/$SIM_RUN

for tool in python3 slang timeout; do
  command -v "$tool" >/dev/null || { echo "mutants: $tool not found"; echo "0 passed, 1 failed"; exit 1; }
done
[ -f "$table" ] || { echo "mutants: no table"; echo "0 passed, 1 failed"; exit 1; }
mkdir -p "$build"

# rows to run: all, or those named in MUTANTS (ids) or MUTANT_UNITS (units).
# MUTANT_DRY=1 only applies and elaborates each row.
select_rows() {
  grep -v -e '^#' -e '^id	' -e '^\s*$' "$table" | while IFS=$'\t' read -r id file line old new unit class operator test status; do
    if [ -n "${MUTANTS:-}" ] && ! [[ " $MUTANTS " == *" $id "* ]]; then continue; fi
    if [ -n "${MUTANT_UNITS:-}" ] && ! [[ " $MUTANT_UNITS " == *" $unit "* ]]; then continue; fi
    echo "$id"
  done
}

field() {
  awk -F '\t' -v id="$1" -v column="$2" '$1 == id {print $column}' "$table"
}

# the list line of a test gives its plusargs
test_line() {
  local bench=$1 name=$2
  case "$bench" in
    top)
      grep -v -e '^\s*#' dv/tests.list | awk -v t="$name" '$1 == t {print; exit}'
      ;;
    arb | sys | axb | axbloop)
      grep -v -e '^\s*#' "dv/$bench/tests.list" | awk -v t="$name" '$1 == t {print; exit}'
      ;;
    *)
      grep -v -e '^\s*#' dv/unit/tests.list | awk -v b="$bench" -v t="$name" '$1 == b && $2 == t {$1 = ""; print; exit}'
      ;;
  esac
}

# one simulation of bench/name in the current folder; prints the status
simulate() {
  local bench=$1 name=$2 log=$3
  local words files top params=() plusargs=()
  local design=rtl/ptm_adapter.f
  local checkers=(-f rtl/ptm_checkers.f)
  words=$(test_line "$bench" "$name")
  [ -n "$words" ] || { echo "no such test"; return; }
  # shellcheck disable=SC2086
  set -- $words
  shift
  case "$bench" in
    top)
      files=(-f dv/tb.f)
      top=ptm_tb_top
      ;;
    arb)
      files=(-f dv/arb/tb.f)
      top=ptm_arb_tb
      design=rtl/ptm_stack_arb.f
      checkers=(-f rtl/ptm_arb_checkers.f)
      ;;
    sys)
      files=(-f dv/sys/tb.f)
      top=ptm_sys_tb
      checkers=(-f rtl/ptm_checkers.f -f rtl/ptm_stack_arb.f -f rtl/ptm_arb_checkers.f)
      ;;
    axb | axbloop)
      files=(-f "dv/$bench/tb.f")
      top=ptm_${bench}_tb
      design=rtl/ptm_axi_bridge.f
      checkers=(-f rtl/ptm_axb_checkers.f)
      ;;
    *)
      files=(-f "dv/unit/$bench/tb.f")
      top=ptm_${bench}_tb
      ;;
  esac
  for word in "$@"; do
    case "$word" in
      +DLLP_W=*) params+=(--param "DLLP_W=${word#+DLLP_W=}") ;;
      +RANDOM_INIT) params+=(--random-init ptm_adapter) ;;
      +RANDOM_INIT_ARB) params+=(--random-init ptm_stack_arb) ;;
      +RANDOM_INIT_AXB) params+=(--random-init ptm_axi_bridge) ;;
    esac
    plusargs+=("$word")
  done

  timeout "$limit" "$sim_run" -f "$design" "${checkers[@]}" "${files[@]}" \
    --lib "$ref_lib" --top "$top" --seed "$seed" "${params[@]}" \
    "+TEST=$name" "+SEED=$seed" "${plusargs[@]}" >"$log" 2>&1
  local rc=$?

  # A failed check, the testbench's verdict and its cycle watchdog all count
  # as a failure. Build errors are caught by the elaboration before the run.
  if [ $rc -eq 124 ]; then
    echo "timeout"
  elif [ $rc -eq 0 ] && grep -q "^TEST $name PASSED" "$log"; then
    echo "passed"
  else
    echo "failed"
  fi
}

# replace one line, found by its number or, if it moved, by its text
apply_script='import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")

def strip(text):
    return text.split("//", 1)[0].strip()

index = number - 1
if not (0 <= index < len(lines) and strip(lines[index]) == old):
    matches = [n for n, text in enumerate(lines) if strip(text) == old]
    if len(matches) != 1:
        print(f"line gone: {len(matches)} matches")
        sys.exit(1)
    index = matches[0]
text = lines[index]
indent = text[:len(text) - len(text.lstrip())]
comment = text[len(text.split("//", 1)[0]):] if "//" in text else ""
lines[index] = indent + new + (" " + comment.strip() if comment else "")
open(path, "w").write("\n".join(lines))
print(f"applied at line {index + 1}")
'

# apply one row to a copy of rtl/ and run its test
run_mutant() {
  local id=$1
  local file line old new unit test bench name dir status elab
  file=$(field "$id" 2)
  line=$(field "$id" 3)
  old=$(field "$id" 4)
  new=$(field "$id" 5)
  unit=$(field "$id" 6)
  test=$(field "$id" 9)
  bench=${test%% *}
  name=${test#* }
  dir=$build/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$dir/rtl"
  for link in dv formal sw tools; do
    ln -s "$root/$link" "$dir/$link"
  done

  # the arbiter's units elaborate under their own top
  case "$unit" in
    arb_*) elab=(--top ptm_stack_arb -f rtl/ptm_stack_arb.f -f rtl/ptm_arb_checkers.f) ;;
    axb_*) elab=(--top ptm_axi_bridge -f rtl/ptm_axi_bridge.f -f rtl/ptm_axb_checkers.f) ;;
    *) elab=(--top ptm_adapter -f rtl/ptm_adapter.f -f rtl/ptm_checkers.f) ;;
  esac

  # the line may have moved; its text must still be there exactly once
  if ! python3 -c "$apply_script" "$dir/$file" "$line" "$old" "$new" >"$dir/apply.log" 2>&1; then
    status="line gone"
  elif ! (cd "$dir" && slang --quiet "${elab[@]}") >"$dir/build.log" 2>&1; then
    status="no build"
  elif [ "${MUTANT_DRY:-0}" = 1 ]; then
    status=$( [ -n "$(cd "$root" && test_line "$bench" "$name")" ] && echo "builds" || echo "no such test")
  else
    status=$(cd "$dir" && simulate "$bench" "$name" "$dir/test.log")
    case $status in
      failed) status=killed ;;
      passed) status=survived ;;
    esac
  fi
  printf '%s\t%s\n' "$id" "$status" >"$dir/status"
}

# the unchanged design must pass every test that is used
baseline() {
  local test=$1 key status
  key=${test// /_}
  status=$(cd "$root" && simulate "${test%% *}" "${test#* }" "$build/baseline/$key.log")
  printf '%s\t%s\n' "$test" "$status" >"$build/baseline/$key.status"
}

export -f select_rows field test_line simulate run_mutant baseline
export root table build limit seed ref_lib sim_run apply_script

ids=$(cd "$root" && select_rows)
[ -n "$ids" ] || { echo "mutants: no row selected"; echo "0 passed, 1 failed"; exit 1; }

mkdir -p "$build/baseline"
rm -f "$build"/baseline/*.status
if [ "${MUTANT_DRY:-0}" != 1 ]; then
  for id in $ids; do field "$id" 9; done | sort -u | (cd "$root" && xargs -P "$jobs" -I{} bash -c 'baseline "$1"' _ {})
fi
echo "$ids" | (cd "$root" && xargs -P "$jobs" -I{} bash -c 'run_mutant "$1"' _ {})

# summary: passed means the mutant was killed
passed=0
failed=0
waived=0
equivalent=0
declare -A block_waived=()
: >"$build/results.tsv"
for id in $ids; do
  test=$(field "$id" 9)
  base=$(cut -f 2 "$build/baseline/${test// /_}.status" 2>/dev/null)
  status=$(cut -f 2 "$build/$id/status" 2>/dev/null)
  status=${status:-no result}
  if [ "${MUTANT_DRY:-0}" != 1 ] && [ "$base" != passed ]; then
    status="test fails unchanged"
  fi
  # a survivor waived in the table, with its reason, or proved equivalent does not fail the run
  note=$(field "$id" 10)
  if [ "$status" = survived ] && [[ "$note" == equivalent* ]]; then
    status="survived, $note"
    equivalent=$((equivalent + 1))
  fi
  if [ "$status" = survived ] && [[ "$note" == waived* ]]; then
    status="survived, $note"
    waived=$((waived + 1))
    unit=$(field "$id" 6)
    case "$unit" in
      arb_*) block=arbiter ;;
      axb_*) block=bridge ;;
      *) block=adapter ;;
    esac
    block_waived[$block]=$(( ${block_waived[$block]:-0} + 1 ))
  fi
  printf '%s\t%s\t%s\t%s\n' "$id" "$(field "$id" 6)" "$test" "$status" | tee -a "$build/results.tsv"
  if [ "$status" = killed ] || [ "$status" = builds ] || [[ "$status" == "survived, waived"* ]] ||
    [[ "$status" == "survived, equivalent"* ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done
# each block's 30 rows may have at most two waivers
for block in "${!block_waived[@]}"; do
  [ "${block_waived[$block]}" -le 2 ] || {
    echo "mutants: ${block_waived[$block]} waivers in the $block's rows, more than the two allowed"
    failed=$((failed + 1))
  }
done

if [ "${MUTANT_UPDATE:-0}" = 1 ] && [ "${MUTANT_DRY:-0}" != 1 ]; then
  python3 - "$table" "$build/results.tsv" <<'EOF'
import sys
table, results = sys.argv[1], sys.argv[2]
status = dict(line.rstrip("\n").split("\t")[0::3] for line in open(results) if line.strip())
out = []
for line in open(table).read().split("\n"):
    cells = line.split("\t")
    if len(cells) == 10 and cells[0] in status and not cells[9].startswith(("waived", "equivalent")):
        cells[9] = status[cells[0]]
    out.append("\t".join(cells))
open(table, "w").write("\n".join(out))
EOF
fi

if [ "${MUTANT_DRY:-0}" = 1 ]; then
  echo "mutants: $passed of $((passed + failed)) apply and elaborate"
else
  echo "mutants: $((passed - waived - equivalent)) killed, $equivalent proved equivalent and $waived waived of $((passed + failed)); rows with \"no build\" or \"line gone\" leave the table"
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
