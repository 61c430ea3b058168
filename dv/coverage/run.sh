#!/usr/bin/env bash
# Line, branch and cover-point coverage of the CI test lists in Verilator
set -uo pipefail
cd "$(dirname "$0")/../.." || exit 1

build=${BUILD:-build}/coverage
jobs=${JOBS:-$(nproc)}
seed=${SEED:-1}
limit=${TEST_TIMEOUT:-600}
exclusions=dv/coverage/exclusions.txt

fail() {
  echo "coverage: $*" >&2
  exit 1
}

for tool in verilator verilator_coverage gcc python3; do
  command -v "$tool" >/dev/null || fail "$tool is not installed"
done
[ -f "$exclusions" ] || fail "$exclusions is missing"
rm -rf "$build/runs" "$build/annotated" "$build/annotated_arb" "$build/merge.log" \
  "$build/annotate.log"
mkdir -p "$build/runs" "$build/annotated" "$build/annotated_arb"

# reference model
model_objects=()
for source in dv/model/*.c; do
  object="$build/$(basename "${source%.c}").o"
  gcc -O2 -fPIC -Isw -Idv/model -c "$source" -o "$object" || fail "reference model does not compile"
  case "$object" in
    /*) model_objects+=("$object") ;;
    *) model_objects+=("$PWD/$object") ;;
  esac
done

# one line of a list as: bench name plusargs
list_tests() {
  grep -v -e '^\s*#' -e '^\s*$' dv/tests.list | sed 's/^/top /'
  # the bridge's unit bench waits for the bridge's own coverage build
  grep -v -e '^\s*#' -e '^\s*$' -e '^axb_' dv/unit/tests.list
  grep -v -e '^\s*#' -e '^\s*$' dv/arb/tests.list | sed 's/^/arb /'
  grep -v -e '^\s*#' -e '^\s*$' dv/sys/tests.list | sed 's/^/sys /'
}

# a bench is built once per DLLP width and RAM build that its tests ask for, as
# bench[_wN][_macro]
variant_of() {
  local bench=$1 width="" macro=""
  shift 2
  for word in "$@"; do
    case "$word" in
      +DLLP_W=*) width=${word#+DLLP_W=} ;;
      +SRAM_MACRO) macro=_macro ;;
    esac
  done
  echo "$bench${width:+_w$width}$macro"
}

tests=$(list_tests)
[ -n "$tests" ] || fail "the test lists are empty"
variants=$(while read -r bench name plusargs; do
  variant_of "$bench" "$name" $plusargs
done <<<"$tests" | sort -u)

# Verilator inlines every task of the top testbench into one coroutine of about 160,000 lines
# of C++, which gcc does not finish optimizing in reasonable time, so we compile unoptimized.
build_variant() {
  local variant=$1 bench top params=()
  local design=(-f rtl/ptm_adapter.f -f rtl/ptm_checkers.f)
  bench=${variant%_macro}
  # +SRAM_MACRO lines run on the macro build, as in the test run
  [ "$bench" != "$variant" ] && design=(-f rtl/ptm_adapter_macro.f -f rtl/ptm_checkers.f)
  case "$bench" in
    *_w[0-9]*)
      params+=("-GDLLP_W=${bench##*_w}")
      bench=${bench%_w[0-9]*}
      ;;
  esac
  case "$bench" in
    top)
      design+=(-f dv/tb.f)
      top=ptm_tb_top
      ;;
    arb)
      design=(-f rtl/ptm_stack_arb.f -f rtl/ptm_arb_checkers.f -f dv/arb/tb.f)
      top=ptm_arb_tb
      ;;
    sys)
      design+=(-f rtl/ptm_stack_arb.f -f rtl/ptm_arb_checkers.f -f dv/sys/tb.f)
      top=ptm_sys_tb
      ;;
    *)
      design+=(-f "dv/unit/$bench/tb.f")
      top=ptm_${bench}_tb
      ;;
  esac
  verilator --binary --timing --assert --coverage-line --coverage-user \
    -Wno-fatal -Wno-lint -Wno-style --top-module "$top" "${params[@]}" \
    "${design[@]}" "${model_objects[@]}" \
    -LDFLAGS -lz -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" --build-jobs "$jobs" \
    -Mdir "$build/$variant" -o sim >"$build/$variant.build.log" 2>&1
}

echo "building: $(echo $variants)"
pids=()
for variant in $variants; do
  build_variant "$variant" &
  pids+=($!)
done
broken=0
index=0
for variant in $variants; do
  if ! wait "${pids[$index]}"; then
    echo "build of $variant failed, see $build/$variant.build.log"
    broken=1
  fi
  index=$((index + 1))
done
[ "$broken" -eq 0 ] || fail "a testbench does not build"

run_one() {
  local bench=$1 name=$2
  shift 2
  local variant extra=() plusargs=()
  variant=$(variant_of "$bench" "$name" "$@")
  [ -n "${BER:-}" ] && extra+=("+BER=$BER")
  [ -n "${RTT:-}" ] && extra+=("+RTT=$RTT")
  for word in "$@"; do
    case "$word" in
      +RANDOM_INIT | +RANDOM_INIT_ARB) plusargs+=(+verilator+rand+reset+2) ;;
    esac
  done
  local log=$build/runs/${bench}_$name.log
  local data=$build/runs/${variant}.${name}.dat
  timeout "$limit" "$build/$variant/sim" "${extra[@]}" +TEST="$name" +SEED="$seed" "$@" \
    +verilator+seed+"$seed" "${plusargs[@]}" +verilator+coverage+file+"$data" >"$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q "^TEST $name PASSED" "$log" && [ -s "$data" ]; then
    echo "PASS $bench $name"
    return
  fi
  rm -f "$data"
  if [ $rc -eq 124 ]; then
    echo "FAIL $bench $name (wall-clock limit of ${limit}s, $log)"
  else
    echo "FAIL $bench $name (exit $rc, $log)"
  fi
}
export -f run_one variant_of
export build seed limit

results=$(xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ <<<"$tests")
echo "$results" | sort
passed=$(grep -c '^PASS' <<<"$results")
failed=$(grep -c '^FAIL' <<<"$results")
echo "tests: $passed passed, $failed failed"
[ "$passed" -gt 0 ] || fail "no test passed"

# merge per build, then per block for the annotated sources
variant_data=()
adapter_data=()
arbiter_data=()
for variant in $variants; do
  runs=("$build/runs/$variant".*.dat)
  if [ ! -f "${runs[0]}" ]; then
    echo "coverage: no data from the $variant build"
    continue
  fi
  verilator_coverage --write "$build/$variant.dat" "${runs[@]}" >>"$build/merge.log" 2>&1 ||
    fail "the coverage data of $variant do not merge, see $build/merge.log"
  variant_data+=("$build/$variant.dat")
  case "$variant" in
    arb | arb_* | sys | sys_*) arbiter_data+=("$build/$variant.dat") ;;
    *) adapter_data+=("$build/$variant.dat") ;;
  esac
done
# each block's sources annotated from the benches that measure it
for block in adapter arbiter; do
  if [ "$block" = adapter ]; then
    data=("${adapter_data[@]}")
    folder=$build/annotated
  else
    data=("${arbiter_data[@]}")
    folder=$build/annotated_arb
  fi
  [ "${#data[@]}" -gt 0 ] || fail "no coverage data of the $block"
  verilator_coverage --write "$build/merged_$block.dat" "${data[@]}" >>"$build/merge.log" 2>&1 ||
    fail "the coverage data of the $block do not merge, see $build/merge.log"
  verilator_coverage --annotate "$folder" --annotate-all --annotate-min 1 --annotate-points \
    "$build/merged_$block.dat" >>"$build/annotate.log" 2>&1 ||
    fail "the coverage data of the $block do not annotate, see $build/annotate.log"
done

python3 dv/coverage/figures.py "$exclusions" 90 "$build/summary.txt" doc/test_plan.rst "$build/runs" \
  "${variant_data[@]}"
result=$?
echo "annotated sources: $build/annotated (adapter), $build/annotated_arb (arbiter)," \
  "summary: $build/summary.txt"
if [ "$failed" -gt 0 ]; then
  echo "coverage: $failed tests failed, so the figures above leave them out"
  exit 1
fi
exit $result
