#!/usr/bin/env bash
# Layout of one unit at the reduced size: scripts/pnr.sh <module> [flow target]
# Outputs stay in build/pnr/<module>; the summary goes to build/pnr/<module>/summary.txt
set -euo pipefail

unit=${1:?usage: pnr.sh <module> [target]}
target=${2:-finish}
root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/pnr/$unit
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

make -C "$work" -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$root/syn/config.mk" \
  UNIT="$unit" SYN_FILE_LIST="$work/files.txt" \
  WORK_HOME="$work" FLOW_HOME="$FLOW_HOME" \
  NUM_CORES="${NUM_CORES:-4}" "$target" 2>&1 | tee "$work/flow.log"

python3 "$root/scripts/pnr_report.py" "$work" | tee "$work/summary.txt"
