#!/usr/bin/env bash
# Gate-level checks of one layout wrapper's synthesized netlist: scripts/gates.sh <wrapper>
set -uo pipefail

unit=${1:?usage: gates.sh <wrapper>}
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1
bench=dv/gates/$unit
work=$root/build/gates/$unit
netlist=$root/build/pnr/$unit/results/asap7/akm/base/1_2_yosys.v
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
failed=()

if [[ ! -d $bench ]]; then
  echo "gates: FAIL, $unit has no gate-level bench in $bench"
  exit 1
fi
if [[ ! -f $netlist ]]; then
  echo "gates: FAIL, no netlist of $unit (run make pnr PNR_TARGET=synth PNR_UNITS=$unit)"
  exit 1
fi
if [[ ! -d $cells ]]; then
  echo "gates: FAIL, FLOW_HOME does not hold the ASAP7 cell models"
  exit 1
fi
for tool in iverilog vvp verilator; do
  if ! command -v "$tool" >/dev/null; then
    echo "gates: FAIL, $tool not found on PATH"
    exit 1
  fi
done
rm -rf "$work"
mkdir -p "$work"

# The cell models are the PDK's own, sequential UDPs included
cell_files=("$cells"/asap7sc7p5t_*_RVT_TT_*.v)
macro_files=(rtl/lib/macros/*.sv)
defines=(-DAKM_CFG_REDUCED -DAKM_ASAP7_MACROS)

# Reset from X in Icarus
log=$work/reset.log
iverilog -g2012 "${defines[@]}" -s gate_reset -o "$work/reset.vvp" \
  "${cell_files[@]}" "${macro_files[@]}" rtl/pkg/akm_pkg.sv syn/wrap/akm_pnr_pkg.sv \
  "$netlist" "$bench/gate_reset.sv" >"$work/reset_build.log" 2>&1 </dev/null
status=$?
if [[ $status -eq 0 ]]; then
  timeout 1800 vvp -n "$work/reset.vvp" >"$log" 2>&1 </dev/null
  status=$?
fi
grep '^X ' "$log" 2>/dev/null | sort -u -k1,4 | head -n 40
if [[ $status -eq 0 ]] && grep -q '^RESET CHECK PASSED$' "$log" && ! grep -q '^X ' "$log"; then
  echo "PASS  $unit reset from X (Icarus)"
else
  echo "FAIL  $unit reset from X (Icarus, log: $log)"
  tail -n 5 "$log" "$work/reset_build.log" 2>/dev/null
  failed+=(reset)
fi

# Unit tests on the netlist in Verilator, with the flags of make test
top=$(awk '!/^#/ && NF { print $1; exit }' "$bench/gate_tests.txt")
build_log=$work/build.log
verilator --binary --timing --assert -Wno-fatal -j 2 --x-assign unique --x-initial unique \
  "${defines[@]/-D/+define+}" rtl/lint/verilator.vlt -f "$bench/gate.f" \
  "${cell_files[@]}" "${macro_files[@]}" "$netlist" \
  --top-module "$top" -Mdir "$work/obj" -o "$top" >"$build_log" 2>&1 </dev/null
build_status=$?
while read -r _ test seed plusargs; do
  log=$work/${test}_$seed.log
  status=$build_status
  if [[ $status -eq 0 ]]; then
    # shellcheck disable=SC2086
    timeout 3600 "$work/obj/$top" "+TEST=$test" "+verilator+seed+$seed" \
      +verilator+rand+reset+2 $plusargs >"$log" 2>&1 </dev/null
    status=$?
  else
    echo "netlist build failed, see $build_log" >"$log"
  fi
  # Verilator puts the time in front of an assertion's %Error
  if [[ $status -eq 0 ]] && grep -q '^\s*TEST PASSED\s*$' "$log" \
    && ! grep -qE '^(\[[^]]*\] *)?(%Error|%Fatal|ERROR)' "$log"; then
    echo "PASS  $unit $test seed $seed (Verilator)"
  else
    echo "FAIL  $unit $test seed $seed (Verilator, log: $log)"
    tail -n 5 "$log"
    failed+=("$test")
  fi
done < <(grep -v '^#' "$bench/gate_tests.txt" | awk 'NF')

if [[ ${#failed[@]} -gt 0 ]]; then
  echo "gates: $unit FAIL (${failed[*]})"
  exit 1
fi
echo "gates: $unit PASS"
