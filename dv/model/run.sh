#!/bin/sh
# =============================================================================
# run.sh : model-check the recovery protocol models
# =============================================================================

set -eu

root=$(cd "$(dirname "$0")/../.." && pwd)
out="$root/build/model"
limit=300
mkdir -p "$out"

# Every run ends in a quiet state with no rule left to fire, so stuck states
# are found by each model's liveness property and deadlock checking is off.
status=0
for model in requester pipeline; do
  rumur --quiet --deadlock-detection off \
    --output "$out/$model.c" "$root/dv/model/$model.m"
  cc -O2 -mcx16 -pthread -o "$out/$model" "$out/$model.c"

  start=$(date +%s)
  rc=0
  timeout "$limit" "$out/$model" > "$out/$model.log" 2>&1 || rc=$?
  seconds=$(( $(date +%s) - start ))
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states,.*/\1/p' "$out/$model.log" | tail -n 1)

  if [ "$rc" -eq 124 ]; then
    echo "$model: FAIL, stopped after $limit s"
    status=1
  elif [ "$rc" -ne 0 ] || ! grep -q "No error found" "$out/$model.log"; then
    echo "$model: FAIL, see $out/$model.log"
    status=1
  else
    echo "$model: pass, ${states:-?} states in $seconds s"
  fi
done

exit "$status"
