#!/usr/bin/env bash
# SymbiYosys proofs under formal/, one line per task.
set -uo pipefail

out=$(realpath -m "${BUILD:-build}/formal")
wall_limit=${FORMAL_WALL_LIMIT:-1800}
mkdir -p "$out"

passed=0
failed=0

fail() {
  echo "FAIL  $1"
  failed=$((failed + 1))
}

for tool in sby yosys; do
  if ! command -v "$tool" >/dev/null; then
    fail "$tool not found on PATH"
  fi
done

shopt -s nullglob
files=(formal/*/*.sby)
if [[ ${#files[@]} -eq 0 ]]; then
  fail "no .sby file under formal/"
fi

for file in "${files[@]}"; do
  dir=$(dirname "$file")
  job=$(basename "$file" .sby)
  tasks=$(cd "$dir" && sby --dumptasks "$job.sby" 2>/dev/null)
  if [[ -z $tasks ]]; then
    fail "$file lists no task"
    continue
  fi

  for task in $tasks; do
    name=$job/$task
    config=$(cd "$dir" && sby --dumpcfg "$job.sby" "$task" 2>/dev/null)
    mode=$(awk '/^\[options\]/ {on = 1; next} /^\[/ {on = 0} on && $1 == "mode" {print $2}' <<<"$config")
    depth=$(awk '/^\[options\]/ {on = 1; next} /^\[/ {on = 0} on && $1 == "depth" {print $2}' <<<"$config")
    depth=${depth:-20}
    case $mode in
      prove) kind="proof, k-induction depth $depth" ;;
      bmc) kind="bounded, depth $depth" ;;
      *)
        fail "$name has mode '${mode:-none}', expected prove or bmc"
        continue
        ;;
    esac

    work=$out/${job}_$task
    log=$out/${job}_$task.log
    start=$SECONDS
    (cd "$dir" && timeout "$wall_limit" sby -f -d "$work" "$job.sby" "$task") >"$log" 2>&1 </dev/null
    status=$?
    seconds=$((SECONDS - start))

    # Only a PASS in the status file with a zero exit counts
    result=$(awk 'NR == 1 {print $1}' "$work/status" 2>/dev/null)
    if [[ $status -eq 124 ]]; then
      result="TIMEOUT"
    fi
    if [[ $status -eq 0 && $result == PASS ]]; then
      echo "PASS  $name ($kind, ${seconds} s)"
      passed=$((passed + 1))
    else
      fail "$name ($kind, ${result:-no status}, exit $status, ${seconds} s, log $log)"
      grep -E 'failed assertion|ERROR|error:' "$log" | head -n 5 | sed 's/^/      /'
    fi
  done
done

echo "formal: $passed passed, $failed failed"
[[ $failed -eq 0 ]]
