#!/usr/bin/env bash
# make synth: ORFS synthesis of the chosen build (LH_BUILD, default full) on
# ASAP7, a slow-corner timing report, and the summary of both.
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"
export LH_BUILD=${LH_BUILD:-full}
work=${SYN_WORK:-$root/build/synth_$LH_BUILD}
mkdir -p "$work"
cd "$work"
orfs=(make --no-print-directory -f "$FLOW_HOME/Makefile"
      DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" LH_BUILD="$LH_BUILD")
reports=$work/reports/asap7/lehira_$LH_BUILD/base
results=$work/results/asap7/lehira_$LH_BUILD/base

"${orfs[@]}" synth

# the ORFS run target pipes through tee and loses the exit status, so stale
# reports are removed first and a failed run leaves none
rm -f "$reports"/lh_sta_*.txt
"${orfs[@]}" run RUN_SCRIPT="$root/syn/sta.tcl" RUN_LOG_NAME_STEM=lh_sta > /dev/null
python3 "$root/syn/syn_report.py" "$reports" "$results" | tee "$work/lehira_$LH_BUILD.summary.txt"
