#!/usr/bin/env bash
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"
: "${LH_UNIT:?pnr.sh needs LH_UNIT}"
unit=$LH_UNIT

# units are laid out at the sizes of the full build, or at their reduced size
# of syn/sizes.mk (LH_UNIT_SIZE=reduced)
export LH_BUILD=full
export LH_UNIT_SIZE=${LH_UNIT_SIZE:-full}
layout=$unit
if [ "$LH_UNIT_SIZE" = reduced ]; then layout=${unit}_reduced; fi
name=unit_$layout
work=$root/build/pnr_$layout
mkdir -p "$work"
cd "$work"
orfs=(make --no-print-directory -f "$FLOW_HOME/Makefile"
      DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" LH_BUILD="$LH_BUILD" LH_UNIT_SIZE="$LH_UNIT_SIZE"
      DESIGN_NAME="$unit" DESIGN_NICKNAME="$name" SDC_FILE="$root/syn/unit.sdc")
reports=$work/reports/asap7/$name/base
logs=$work/logs/asap7/$name/base

# the final report is the last step, the GDS merge is left out
"${orfs[@]}" synth floorplan place cts route "$logs/6_report.log"

# the ORFS run target pipes through tee and loses the exit status, so the old
# summary is removed first and a failed run leaves none
rm -f "$reports/lh_pnr_summary.txt"
"${orfs[@]}" run RUN_SCRIPT="$root/syn/pnr_sta.tcl" RUN_LOG_NAME_STEM=lh_pnr_sta > /dev/null
python3 "$root/syn/pnr_report.py" "$root/build" "$layout" | tee "$work/$name.pnr.txt"
