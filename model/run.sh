#!/usr/bin/env bash
# Protocol model runs: the ring with every rule, then with each rule switched off
set -euo pipefail
cd "$(dirname "$0")/.."
out="${BUILD_DIR:-build}/model"
mkdir -p "$out"
status=0

run_case() {
  local rule="$1" expect="$2" name="ring_$1"
  sed "s/  $rule: true;/  $rule: false;/" model/ring.m > "$out/$name.m"
  if [ "$rule" != ALL_RULES_ON ] && cmp -s model/ring.m "$out/$name.m"; then
    echo "FAIL ring.$rule: no such rule in the model"
    status=1
    return
  fi
  rumur --output "$out/$name.c" "$out/$name.m"
  gcc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
  if [ "$rule" = ALL_RULES_ON ]; then
    echo "model: ring with every rule, expecting $expect"
  else
    echo "model: ring with rule $rule switched off, expecting $expect"
  fi
  timeout 300 "$out/$name" --threads 1 --counterexample-trace off > "$out/$name.log" 2>&1 || true
  if grep -q "No error found" "$out/$name.log"; then
    result=pass
  elif grep -q "error(s) found" "$out/$name.log"; then
    result=counterexample
  else
    result=incomplete
  fi
  grep -E "states, .* rules fired" "$out/$name.log" | sed 's/^\s*/  /'
  grep -A2 "error trace for" "$out/$name.log" | tail -1 | sed 's/^\s*/  /' || true
  if [ "$result" = "$expect" ]; then
    echo "PASS ring.$rule"
  else
    echo "FAIL ring.$rule: got $result"
    status=1
  fi
}

run_case ALL_RULES_ON pass
for rule in START_FULL RELEASE_ALL LSU_WAITS ENGINE_AGE PERFORM_CRC DMA_AGE RING_HOLD; do
  run_case "$rule" counterexample
done
exit $status
