#!/usr/bin/env bash
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"
: "${LH_UNIT:?pnr.sh needs LH_UNIT}"
if [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "pnr.sh: no flow Makefile in FLOW_HOME ($FLOW_HOME)" >&2
  exit 1
fi
unit=$LH_UNIT
build=${LH_BUILD_DIR:-$root/build}

# units are laid out at the sizes of the full build, or at their reduced size
# of syn/sizes.mk (LH_UNIT_SIZE=reduced)
export LH_BUILD=full
export LH_UNIT_SIZE=${LH_UNIT_SIZE:-full}
layout=$unit
if [ "$LH_UNIT_SIZE" = reduced ]; then layout=${unit}_reduced; fi
name=unit_$layout
work=$build/pnr_$layout
reports=$work/reports/asap7/$name/base
logs=$work/logs/asap7/$name/base

# The flow's make does not see the RTL, the settings of syn/ or the
# environment as inputs, so a layout of other sources would be timed again
# and reported as new. The work folder is cleared when they change.
inputs=$( {
  find "$root/rtl" "$root/syn" -maxdepth 1 -type f | sort | xargs cat
  echo "$FLOW_HOME $LH_UNIT_SIZE"
  env | grep -E '^(CORE_UTILIZATION|PLACE_DENSITY|HOLD_SLACK_MARGIN|LH_MAX_BUFFER_PERCENT|ABC_AREA)=' | sort || true
} | sha256sum | cut -d' ' -f1)
if [ -d "$work" ] && [ "$(cat "$work/lh_inputs.sha256" 2>/dev/null)" != "$inputs" ]; then
  echo "pnr.sh: sources or settings changed since the layout in $work, starting again"
  rm -rf "$work"
fi
mkdir -p "$work"
echo "$inputs" > "$work/lh_inputs.sha256"
cd "$work"

# a shell (lh_subch_shell, lh_top_shell) is the module of that name with the
# units of LH_SHELL_UNITS in syn/config.mk cut out
module=$unit
case $unit in *_shell) module=${unit%_shell} ;; esac

orfs=(make --no-print-directory -f "$FLOW_HOME/Makefile"
      DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" LH_BUILD="$LH_BUILD" LH_UNIT_SIZE="$LH_UNIT_SIZE"
      DESIGN_NAME="$module" DESIGN_NICKNAME="$name" SDC_FILE="$root/syn/unit.sdc")

# shell netlist: the module synthesized with its units as blackboxes, then
# each unit instance turned into ports by syn/pnr_shell.tcl. The netlist is
# replaced only when it changes, so a finished layout is not run again.
if [ "$module" != "$unit" ]; then
  synth=$work/results/asap7/$name/rtl
  "${orfs[@]}" FLOW_VARIANT=rtl "$synth/1_2_yosys.v"
  setting() { "${orfs[@]}" "print-$1" | sed -n "s/^$1: //p"; }
  LH_SHELL_UNITS=$(setting LH_SHELL_UNITS) MIN_BUF_CELL_AND_PORTS=$(setting MIN_BUF_CELL_AND_PORTS) \
    LH_SHELL_RESULTS=$synth LH_SHELL_NETLIST=$synth/shell_new.v LH_SHELL_REPORT=$synth/shell_stat.txt \
    DESIGN_NAME=$module yosys -q -l "$work/logs/asap7/$name/rtl/shell.log" -c "$root/syn/pnr_shell.tcl"
  if cmp -s "$synth/shell_new.v" "$synth/shell.v"; then
    rm "$synth/shell_new.v"
  else
    mv "$synth/shell_new.v" "$synth/shell.v"
  fi
  orfs+=(SYNTH_NETLIST_FILES="$synth/shell.v" SDC_FILE="$root/syn/pnr_shell.sdc")
fi

# a run that stops early must leave no summary of an earlier run
rm -f "$reports/lh_pnr_summary.txt" "$work/$name.pnr.txt"

# the final report is the last step, the GDS merge is left out
"${orfs[@]}" synth floorplan place cts route "$logs/6_report.log"

"${orfs[@]}" run RUN_SCRIPT="$root/syn/pnr_sta.tcl" RUN_LOG_NAME_STEM=lh_pnr_sta > /dev/null
python3 "$root/syn/pnr_report.py" "$build" "$layout" | tee "$work/$name.pnr.txt"
