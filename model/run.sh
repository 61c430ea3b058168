#!/usr/bin/env bash
# Check the Murphi models with rumur
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build=${MODEL_BUILD:-$root/build/model}
limit=${MODEL_TIME_LIMIT:-300}
models=(ptm_link ptm_txpipe ptm_arb_link ptm_axb_order)

for tool in rumur cc timeout; do
  if ! command -v "$tool" >/dev/null; then
    echo "model: $tool not found" >&2
    echo "0 passed, ${#models[@]} failed"
    exit 1
  fi
done
mkdir -p "$build"

passed=0
failed=0
for model in "${models[@]}"; do
  log=$build/$model.log
  status=FAIL

  # Deadlock is checked by each model's liveness property, because the final
  # state of a finished run has no enabled rule.
  if rumur --deadlock-detection off --output "$build/$model.c" "$root/model/$model.m" \
      && cc -O2 -mcx16 -o "$build/$model" "$build/$model.c" -lpthread; then
    start=$SECONDS
    timeout "$limit" "$build/$model" >"$log" 2>&1
    rc=$?
    seconds=$((SECONDS - start))
    if [ "$rc" -eq 0 ] && grep -q "No error found" "$log"; then
      status=PASS
    elif [ "$rc" -eq 124 ]; then
      status="FAIL (over ${limit} s)"
    fi
    states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .* rules fired.*/\1/p' "$log" | tail -n 1)
    printf '%-12s %-22s %10s states %5d s  %s\n' "$model" "$status" "${states:-?}" "$seconds" "$log"
  else
    printf '%-12s %s (did not build)\n' "$model" "$status"
  fi

  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
