#!/usr/bin/env bash
# Protocol model runs: the ring with every rule, then with each rule switched off
set -euo pipefail
cd "$(dirname "$0")/.."
out="${BUILD_DIR:-build}/model"
mkdir -p "$out"
limit=300
start=$SECONDS
status=0

for tool in rumur gcc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL model: $tool is not installed"
    exit 1
  fi
done

# Rule name, expected result, and the error message a counterexample must show
run_case() {
  local rule="$1" expect="$2" message="${3:-}" name="ring_$1"
  sed "s/  $rule: true;/  $rule: false;/" model/ring.m > "$out/$name.m"
  if [ "$rule" != ALL_RULES_ON ] && cmp -s model/ring.m "$out/$name.m"; then
    echo "FAIL ring.$rule: no such rule in the model"
    status=1
    return
  fi

  # Build a verifier on one thread, the figure the time limit is given for
  if ! rumur --threads 1 --output "$out/$name.c" "$out/$name.m" > "$out/$name.gen.log" 2>&1 ||
    ! gcc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread > "$out/$name.cc.log" 2>&1; then
    echo "FAIL ring.$rule: the verifier did not build (logs in $out)"
    status=1
    return
  fi
  if [ "$rule" = ALL_RULES_ON ]; then
    echo "model: ring with every rule, expecting $expect"
  else
    echo "model: ring with rule $rule switched off, expecting $expect"
  fi

  # Run within what is left of the target's limit
  local left=$((limit - (SECONDS - start)))
  if [ "$left" -le 0 ]; then
    echo "FAIL ring.$rule: no time left of the ${limit} s limit"
    status=1
    return
  fi
  local code=0 begin=$SECONDS
  timeout "$left" "$out/$name" > "$out/$name.log" 2>&1 || code=$?
  local result
  if [ "$code" -eq 124 ]; then
    result="a time-out after $left s"
  elif grep -q "No error found" "$out/$name.log"; then
    result=pass
  elif grep -q "error(s) found" "$out/$name.log"; then
    result=counterexample
  else
    result="an unparsed result (exit code $code)"
  fi
  grep -E "states, .* rules fired" "$out/$name.log" | sed 's/^\s*/  /' || true
  local found
  found=$(grep -A2 "error trace for" "$out/$name.log" | tail -1 | sed 's/^\s*//' || true)
  [ -n "$found" ] && echo "  $found"
  echo "  $((SECONDS - begin)) s"
  if [ "$result" != "$expect" ]; then
    echo "FAIL ring.$rule: got $result"
    status=1
  elif [ -n "$message" ] && [[ "$found" != *"$message"* ]]; then
    echo "FAIL ring.$rule: the counterexample is not '$message'"
    status=1
  else
    echo "PASS ring.$rule"
  fi
}

run_case ALL_RULES_ON pass
for rule in START_FULL RELEASE_ALL LSU_WAITS ENGINE_AGE PERFORM_CRC; do
  run_case "$rule" counterexample
done
run_case DMA_AGE counterexample "a DMA read reaches another frame's bytes"
run_case RING_HOLD counterexample
echo "model: $((SECONDS - start)) s in all"
exit $status
