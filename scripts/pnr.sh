#!/usr/bin/env bash
# Stock OpenROAD flow on one module: scripts/pnr.sh <module> [finish|synth|<flow target>]
# PNR_SIZE=full drops the reduced configuration and works in build/synth/<module>
set -uo pipefail

unit=${1:?usage: pnr.sh <module> [target]}
target=${2:-finish}
root=$(cd "$(dirname "$0")/.." && pwd)

case ${PNR_SIZE:-reduced} in
  reduced)
    work=$root/build/pnr/$unit
    defines="-D AKM_CFG_REDUCED -D AKM_ASAP7_MACROS"
    ;;
  full)
    work=$root/build/synth/$unit
    defines="-D AKM_ASAP7_MACROS"
    ;;
  *)
    echo "pnr: PNR_SIZE must be reduced or full" >&2
    exit 1
    ;;
esac
mkdir -p "$work"

if [[ -z ${FLOW_HOME:-} || ! -f $FLOW_HOME/Makefile ]]; then
  echo "pnr: FLOW_HOME does not point at the OpenROAD flow" >&2
  exit 1
fi

# Flatten the file lists into absolute paths
expand() {
  local list=$1 line
  while read -r line; do
    [[ -z $line || $line == \#* || $line == //* ]] && continue
    if [[ $line == "-f "* ]]; then
      expand "$root/${line#-f }"
    elif [[ $line != +* && $line != -* ]]; then
      echo "$root/$line"
    fi
  done <"$list"
}
{
  expand "$root/rtl/akm.f"
  expand "$root/rtl/lib/macros.f"
  expand "$root/syn/wrap/wrap.f"
} >"$work/files.txt"

# The synthesis step alone also times the netlist before placement. It stops
# before the flow's own metrics and power report (synth-report), which we do
# not read and which took 40% of the akm_frame run.
flow_target=$target
stage=finish
if [[ $target == synth ]]; then
  stage=synth
fi

status=0
make -C "$work" -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$root/syn/config.mk" \
  UNIT="$unit" SYN_FILE_LIST="$work/files.txt" AKM_DEFINES="$defines" \
  WORK_HOME="$work" FLOW_HOME="$FLOW_HOME" \
  NUM_CORES="${NUM_CORES:-2}" "$flow_target" >"$work/flow.log" 2>&1 || status=$?
if [[ $status -ne 0 ]]; then
  echo "pnr: flow target $flow_target of $unit failed (log: $work/flow.log)"
  tail -n 20 "$work/flow.log"
fi

python3 "$root/scripts/pnr_report.py" --stage "$stage" "$work" | tee "$work/summary_$stage.txt"
report_status=${PIPESTATUS[0]}
[[ $status -eq 0 && $report_status -eq 0 ]]
