#!/bin/bash
# Lay out units of the large build in the OpenROAD flow and check every layout.
# usage: syn/pnr.sh <work folder> <unit>...
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=$(realpath -m "$1")
shift
mkdir -p "$work"

# One flow run per unit, to the final report, then the per-corner figures.
# A run that stops is left for the check below, which then finds no report.
for unit in "$@"; do
  flow=(make --no-print-directory -C "$work" -f "$FLOW_HOME/Makefile"
    DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" DESIGN="$unit" SIZE=large
    NUM_CORES="${NUM_CORES:-3}")
  rm -f "$work/reports/ihp-sg13g2/${unit}_large/base/6_pnr_check.rpt"
  if "${flow[@]}" finish >"$work/${unit}_large.log" 2>&1; then
    "${flow[@]}" run RUN_SCRIPT="$root/syn/pnr_report.tcl" RUN_LOG_NAME_STEM=6_pnr_check \
      >>"$work/${unit}_large.log" 2>&1
  else
    echo "pnr: the flow stopped on $unit, see $work/${unit}_large.log" >&2
  fi
done

python3 "$root/syn/pnr_check.py" "$work" "$@"
