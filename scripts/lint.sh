#!/usr/bin/env bash
# Verilator and slang lint of the default and reduced builds.
set -uo pipefail

top=${TOP:-akm_top}
rtl_list=${RTL_F:-rtl/akm.f}
chk_list=${CHK_F:-rtl/akm_chk.f}
out=${BUILD:-build}/lint
mkdir -p "$out"

passed=0
failed=0

report() {
  local status=$1 name=$2 log=$3
  if [[ $status -eq 0 ]]; then
    echo "PASS  $name"
    passed=$((passed + 1))
  else
    echo "FAIL  $name (log: $log)"
    tail -n 20 "$log" | sed 's/^/      /'
    failed=$((failed + 1))
  fi
}

for tool in verilator slang; do
  if ! command -v "$tool" >/dev/null; then
    echo "FAIL  $tool not found on PATH"
    failed=$((failed + 1))
  fi
done

for list in "$rtl_list" "$chk_list"; do
  if [[ ! -f $list ]]; then
    echo "FAIL  file list $list is missing"
    failed=$((failed + 1))
  fi
done

if [[ $failed -eq 0 ]]; then
  for build in default reduced; do
    verilator_define=()
    slang_define=()
    if [[ $build == reduced ]]; then
      verilator_define=(+define+AKM_CFG_REDUCED)
      slang_define=(-D AKM_CFG_REDUCED)
    fi

    log=$out/verilator_$build.log
    verilator --lint-only -Wall "${verilator_define[@]}" rtl/lint/verilator.vlt \
      -f "$rtl_list" -f "$chk_list" --top-module "$top" >"$log" 2>&1 </dev/null
    report $? "verilator -Wall, $build build, top $top" "$log"

    log=$out/slang_$build.log
    slang -f rtl/lint/slang.f "${slang_define[@]}" -f "$rtl_list" -f "$chk_list" \
      --top "$top" >"$log" 2>&1 </dev/null
    status=$?
    # slang must also have printed its closing line
    if [[ $status -eq 0 ]] && ! grep -q '^Build succeeded: 0 errors, 0 warnings' "$log"; then
      status=1
    fi
    report $status "slang, $build build, top $top" "$log"
  done
fi

echo "lint: $passed passed, $failed failed"
[[ $failed -eq 0 ]]
