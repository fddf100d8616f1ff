#!/usr/bin/env bash
# Lay out each unit with the stock OpenROAD flow from syn/config.mk and
# syn/constraint.sdc, then check every layout against the sign-off rules.
# usage: scripts/pnr.sh <build folder> <unit>...
set -uo pipefail

out="$1"
shift
root="$(pwd)"
jobs="${PNR_JOBS:-3}"
cores="${PNR_CORES:-$(( $(nproc) / jobs > 0 ? $(nproc) / jobs : 1 ))}"
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}"
: "${PDK_ROOT:?PDK_ROOT must name the PDK install}"
mkdir -p "$out"

layout() {
  local unit="$1" dir="$out/$1"
  mkdir -p "$dir"
  echo "layout $unit started $(date -u +%H:%M:%S)"
  make -C "$dir" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    DESIGN_NAME="$unit" NUM_CORES="$cores" > "$dir/flow.log" 2>&1
  echo "$?" > "$dir/flow.status"
  echo "layout $unit ended $(date -u +%H:%M:%S) with exit $(cat "$dir/flow.status")"
}
export -f layout
export out root cores

printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'layout {}'

python3 scripts/pnr_check.py "$out" "$@"
