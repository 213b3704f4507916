#!/usr/bin/env bash
# Model-check the Murphi protocol models with rumur
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:-build/model}
time_limit=${MODEL_TIME_LIMIT:-300}
threads=${MODEL_THREADS:-2}
models=${MODELS:-"akm_msg akm_pipe akm_mig akm_flip"}

if ! command -v rumur > /dev/null; then
  apt-get update
  apt-get install -y rumur
fi

mkdir -p "$out"
failed=0

for model in $models; do
  log="$out/$model.log"
  rumur --threads "$threads" --output "$out/$model.c" "$root/model/$model.m"
  cc -O2 -mcx16 -o "$out/$model" "$out/$model.c" -lpthread

  start=$(date +%s)
  status=0
  timeout "$time_limit" "$out/$model" > "$log" 2>&1 || status=$?
  elapsed=$(( $(date +%s) - start ))

  # A pass needs a clean exit and the verifier's own all-clear line.
  summary=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$log" | tail -n 1 | sed 's/^[[:space:]]*//' || true)
  if [ "$status" -eq 124 ]; then
    echo "$model: FAIL, time limit of ${time_limit} s reached (log in $log)"
    failed=1
  elif [ "$status" -ne 0 ] || ! grep -q 'No error found' "$log"; then
    echo "$model: FAIL, exit status $status (log in $log)"
    grep -iE 'error|deadlock|failed|violat' "$log" | head -n 5 || true
    failed=1
  elif [ -z "$summary" ]; then
    echo "$model: FAIL, no state count in $log"
    failed=1
  else
    echo "$model: PASS, $summary (${elapsed} s wall)"
  fi
done

exit "$failed"
