#!/usr/bin/env bash
# Yosys elaboration of the whole design, failing on latches, loops and bad drivers.
set -uo pipefail

top=${TOP:-akm_top}
rtl_list=${RTL_F:-rtl/akm.f}
out=${BUILD:-build}/elab
log=$out/elab.log
mkdir -p "$out"
rm -f "$log"

if ! command -v yosys >/dev/null; then
  echo "elab: FAIL, yosys not found on PATH"
  exit 1
fi
if [[ ! -f $rtl_list ]]; then
  echo "elab: FAIL, file list $rtl_list is missing"
  exit 1
fi

# Latches are checked right after proc, before flatten renames anything.
# check -assert stops on undriven or multiply driven nets and on the loops it
# sees, and scc catches any combinational loop that runs through ports.
#
# check copies a cell's whole port for every bit edge it records, so its time
# grows with the square of a cell's width. We split the muxes of 1,024 bits and
# more (52 of 11,748 bits in the flat design) into one-bit muxes after scc,
# which still sees them whole. Every bit keeps its one driver and its edges
# from A, B and S, so check finds exactly what it found on the wide cells.
script="read_slang -f $rtl_list --top $top
hierarchy -check -top $top
proc
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_* t:\$_SR_*
flatten
opt_clean
scc -expect 0
simplemap t:\$mux r:WIDTH>=1024 %i
check -assert
log AKM_ELAB_CLEAN"

yosys -l "$log" -p "$script" >/dev/null 2>&1 </dev/null
status=$?

missing=()
for section in 'Executing HIERARCHY pass' 'Executing PROC pass' 'Executing FLATTEN pass' \
  'Executing SCC pass' 'Executing SIMPLEMAP pass' 'Executing CHECK pass' \
  'Found and reported 0 problems' 'AKM_ELAB_CLEAN'; do
  if [[ ! -f $log ]] || ! grep -q "$section" "$log"; then
    missing+=("$section")
  fi
done

# read_slang ties a variable that nothing assigns to X, which check cannot
# see, so we ask slang for never-assigned variables and never-driven nets.
drivers_log=$out/slang_drivers.log
drivers_status=0
if ! command -v slang >/dev/null; then
  echo "slang not found on PATH" >"$drivers_log"
  drivers_status=1
else
  slang -Wunassigned-variable -Wundriven-net -Werror -f "$rtl_list" --top "$top" \
    >"$drivers_log" 2>&1 </dev/null
  drivers_status=$?
fi

if [[ $status -ne 0 || ${#missing[@]} -ne 0 || $drivers_status -ne 0 ]]; then
  echo "elab: FAIL, top $top (yosys exit $status, log $log)"
  for section in "${missing[@]}"; do
    echo "  yosys log lacks: $section"
  done
  if [[ -f $log ]]; then
    grep -iE 'error|warning|logic loop|latch cell|driver' "$log" | grep -v '^ *select ' | tail -n 20 | sed 's/^/  /'
  fi
  if [[ $drivers_status -ne 0 ]]; then
    echo "  slang driver analysis failed (log $drivers_log)"
    grep -E 'error' "$drivers_log" | head -n 10 | sed 's/^/  /'
  fi
  exit 1
fi

echo "elab: PASS, top $top, no latch, combinational loop, undriven or multiply driven net"
