#!/usr/bin/env bash
# Runs the top-level and unit test lists, or one named test, through $SIM_RUN
set -uo pipefail

: "${SIM_RUN:?SIM_RUN is not set; run through make}"
: "${REF_LIB:?REF_LIB is not set; run through make}"
build=${BUILD:-build}/tests
jobs=${JOBS:-2}
limit=${TEST_TIMEOUT:-900}
mkdir -p "$build"

# one line of a list becomes one command line
command_for() {
  local bench=$1 name=$2 seed=$3
  shift 3
  local files top params=()
  local design=rtl/ptm_adapter.f
  local checkers=(-f rtl/ptm_checkers.f)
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
    axb)
      files=(-f dv/axb/tb.f)
      top=ptm_axb_tb
      design=rtl/ptm_axi_bridge.f
      checkers=(-f rtl/ptm_axb_checkers.f)
      ;;
    sys)
      files=(-f dv/sys/tb.f)
      top=ptm_sys_tb
      checkers=(-f rtl/ptm_checkers.f -f rtl/ptm_stack_arb.f -f rtl/ptm_arb_checkers.f)
      ;;
    axbloop)
      files=(-f dv/axbloop/tb.f)
      top=ptm_axbloop_tb
      design=rtl/ptm_axi_bridge.f
      checkers=(-f rtl/ptm_axb_checkers.f)
      ;;
    *)
      files=(-f "dv/unit/$bench/tb.f")
      top=ptm_${bench}_tb
      ;;
  esac
  local extra=()
  [ -n "${BER:-}" ] && extra+=("+BER=$BER")
  [ -n "${RTT:-}" ] && extra+=("+RTT=$RTT")
  for word in "$@"; do
    case "$word" in
      +DLLP_W=*) params+=(--param "DLLP_W=${word#+DLLP_W=}") ;;
      +RANDOM_INIT) params+=(--random-init ptm_adapter) ;;
      +RANDOM_INIT_ARB) params+=(--random-init ptm_stack_arb) ;;
      +RANDOM_INIT_AXB) params+=(--random-init ptm_axi_bridge) ;;
      +SRAM_MACRO) design=rtl/ptm_adapter_macro.f ;;
    esac
  done
  echo "$SIM_RUN -f $design ${checkers[*]} ${files[*]} --lib $REF_LIB --top $top" \
    "--seed $seed ${params[*]} ${extra[*]} +TEST=$name +SEED=$seed $*"
}

# all runnable lines as: bench name plusargs
list_tests() {
  grep -v -e '^\s*#' -e '^\s*$' dv/tests.list 2>/dev/null | sed 's/^/top /'
  grep -v -e '^\s*#' -e '^\s*$' dv/unit/tests.list 2>/dev/null
  grep -v -e '^\s*#' -e '^\s*$' dv/arb/tests.list 2>/dev/null | sed 's/^/arb /'
  grep -v -e '^\s*#' -e '^\s*$' dv/sys/tests.list 2>/dev/null | sed 's/^/sys /'
  grep -v -e '^\s*#' -e '^\s*$' dv/axbloop/tests.list 2>/dev/null | sed 's/^/axbloop /'
  grep -v -e '^\s*#' -e '^\s*$' dv/axb/tests.list 2>/dev/null | sed 's/^/axb /'
}

run_one() {
  local bench=$1 name=$2
  shift 2
  local seed=${SEED:-1}
  local log="$build/${bench}_${name}_${seed}.log"
  local cmd
  cmd=$(command_for "$bench" "$name" "$seed" "$@")
  echo "$cmd" >"$log"
  timeout "$limit" bash -c "$cmd" >>"$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && tail -n 5 "$log" | grep -q "^TEST $name PASSED"; then
    echo "PASS $bench $name"
  elif [ $rc -eq 124 ]; then
    echo "FAIL $bench $name (wall-clock limit of ${limit}s, $log)"
  else
    echo "FAIL $bench $name (exit $rc, $log)"
  fi
}
export -f run_one command_for
export build limit

if [ -n "${TEST:-}" ]; then
  line=$(list_tests | awk -v t="$TEST" '$2 == t {print; exit}')
  [ -n "$line" ] || { echo "no test named $TEST"; exit 1; }
  # shellcheck disable=SC2086
  result=$(run_one $line)
  log="$build/$(echo "$line" | awk '{print $1"_"$2}')_${SEED:-1}.log"
  cat "$log"
  echo "$result"
  case "$result" in PASS*) echo "1 passed, 0 failed"; exit 0 ;; *) echo "0 passed, 1 failed"; exit 1 ;; esac
fi

results=$(list_tests | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _)
echo "$results" | sort
total=$(echo "$results" | grep -c .)
passed=$(echo "$results" | grep -c '^PASS')
known=0
unexpected=0
while read -r _ bench name _; do
  if grep -q "^$bench $name " dv/known_failing.list 2>/dev/null; then
    known=$((known + 1))
  else
    unexpected=$((unexpected + 1))
  fi
done < <(echo "$results" | grep '^FAIL')
[ "$total" -gt 0 ] || { echo "no test ran"; exit 1; }
echo "known failing (listed in the known issues): $known"
echo "tests: $passed passed, $((known + unexpected)) failed"
[ "$unexpected" -eq 0 ]
