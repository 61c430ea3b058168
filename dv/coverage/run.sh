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
rm -rf "$build/runs" "$build/annotated" "$build/merge.log"
mkdir -p "$build/runs" "$build/annotated"

# reference model
model_objects=()
for source in dv/model/*.c; do
  object="$build/$(basename "${source%.c}").o"
  gcc -O2 -fPIC -Isw -Idv/model -c "$source" -o "$object" || fail "reference model does not compile"
  model_objects+=("$PWD/$object")
done

# one line of a list as: bench name plusargs
list_tests() {
  grep -v -e '^\s*#' -e '^\s*$' dv/tests.list | sed 's/^/top /'
  grep -v -e '^\s*#' -e '^\s*$' dv/unit/tests.list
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
  local variant=$1 design=rtl/ptm_adapter.f bench files top params=()
  bench=${variant%_macro}
  # +SRAM_MACRO lines run on the macro build, as in the test run
  [ "$bench" != "$variant" ] && design=rtl/ptm_adapter_macro.f
  case "$bench" in
    *_w[0-9]*)
      params+=("-GDLLP_W=${bench##*_w}")
      bench=${bench%_w[0-9]*}
      ;;
  esac
  if [ "$bench" = top ]; then
    files=dv/tb.f
    top=ptm_tb_top
  else
    files=dv/unit/$bench/tb.f
    top=ptm_${bench}_tb
  fi
  verilator --binary --timing --assert --coverage-line --coverage-user \
    -Wno-fatal -Wno-lint -Wno-style --top-module "$top" "${params[@]}" \
    -f "$design" -f rtl/ptm_checkers.f -f "$files" "${model_objects[@]}" \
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
      +RANDOM_INIT) plusargs+=(+verilator+rand+reset+2) ;;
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

# merge per build, then all together for the annotated sources
variant_data=()
for variant in $variants; do
  runs=("$build/runs/$variant".*.dat)
  if [ ! -f "${runs[0]}" ]; then
    echo "coverage: no data from the $variant build"
    continue
  fi
  verilator_coverage --write "$build/$variant.dat" "${runs[@]}" >>"$build/merge.log" 2>&1 ||
    fail "the coverage data of $variant do not merge, see $build/merge.log"
  variant_data+=("$build/$variant.dat")
done
verilator_coverage --write "$build/merged.dat" "${variant_data[@]}" >>"$build/merge.log" 2>&1 ||
  fail "the coverage data do not merge, see $build/merge.log"
verilator_coverage --annotate "$build/annotated" --annotate-all --annotate-min 1 --annotate-points \
  "$build/merged.dat" >"$build/annotate.log" 2>&1 ||
  fail "the coverage data do not annotate, see $build/annotate.log"

python3 dv/coverage/figures.py "$exclusions" 90 "$build/summary.txt" doc/test_plan.rst "$build/runs" \
  "${variant_data[@]}"
result=$?
echo "annotated sources: $build/annotated, summary: $build/summary.txt"
if [ "$failed" -gt 0 ]; then
  echo "coverage: $failed tests failed, so the figures above leave them out"
  exit 1
fi
exit $result
