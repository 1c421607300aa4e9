#!/usr/bin/env bash
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"
export LH_BUILD=${LH_BUILD:-full}
export LH_UNIT_SIZE=${LH_UNIT_SIZE:-full}
unit=${LH_UNIT:-}

# the speed script's run has its own folder, so both results can be kept
suffix=
if [ "${ABC_AREA:-1}" = 0 ]; then suffix=_speed; fi

if [ -n "$unit" ]; then
  name=unit_$unit
  if [ "$LH_UNIT_SIZE" = reduced ]; then name=${name}_reduced; fi
  work=${SYN_WORK:-$root/build/synth_${LH_BUILD}_${name#unit_}$suffix}
else
  name=lehira_$LH_BUILD
  work=${SYN_WORK:-$root/build/synth_$LH_BUILD}
fi
mkdir -p "$work"
cd "$work"
orfs=(make --no-print-directory -f "$FLOW_HOME/Makefile"
      DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" LH_BUILD="$LH_BUILD" LH_UNIT_SIZE="$LH_UNIT_SIZE")
reports=$work/reports/asap7/$name/base
results=$work/results/asap7/$name/base

# one unit: the same flow with syn/unit.sdc, which budgets every port at a
# share of the cycle because lehira.sdc names the ports of lh_top
if [ -n "$unit" ]; then
  orfs+=(DESIGN_NAME="$unit" DESIGN_NICKNAME="$name" SDC_FILE="$root/syn/unit.sdc")
fi

"${orfs[@]}" synth

# stale reports are removed first, so a failed run leaves none
rm -f "$reports"/lh_sta_*.txt
"${orfs[@]}" run RUN_SCRIPT="$root/syn/sta.tcl" RUN_LOG_NAME_STEM=lh_sta > /dev/null
report=(python3 "$root/syn/syn_report.py")
[ -n "$unit" ] && report+=(--unit "$unit")
set -o pipefail
"${report[@]}" "$reports" "$results" | tee "$work/$name.summary.txt"
