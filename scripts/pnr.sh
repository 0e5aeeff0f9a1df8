#!/usr/bin/env bash
# stock openroad flow layout of one unit, from synthesis to the finished design, at the setting
# syn/config.mk gives it: the build's file list in GRL_LAYOUT_BUILD_<module>, unit parameters in
# GRL_LAYOUT_<module>, package size constants in GRL_LAYOUT_PKG_<module>, which go into copies
# of their packages in the run's folder. PNR_STOP=synth runs the flow's synthesis alone, in
# build/pnr-synth/<module>, and prints the cell count.
set -euo pipefail
cd "$(dirname "$0")/.."
unit=$1
stop=${PNR_STOP:-}
case $stop in
  "") work=build/pnr/$unit ;;
  synth) work=build/pnr-synth/$unit ;;
  *)
    echo "pnr $unit: FAIL, unknown PNR_STOP=$stop"
    exit 1
    ;;
esac

setting() {
  make --no-print-directory -s -f syn/config.mk -f <(printf 'show:\n\t@echo $(%s)\n' "$1") show
}
build=$(setting "GRL_LAYOUT_BUILD_$unit")
build=${build:-client}
params=$(setting "GRL_LAYOUT_$unit")
sizes=$(setting "GRL_LAYOUT_PKG_$unit")

# the flow tracks only its own files, not the file list, so every run starts clean, except that
# PNR_RESUME=1 goes on from the last finished stage of a stopped run in the same folder
resume=${PNR_RESUME:-}
if [ -n "$resume" ] && [ -z "$stop" ] && [ -f "$work/size.txt" ]; then
  echo "pnr $unit: resuming in $work"
else
  resume=
  rm -rf "$work"
fi
mkdir -p "$work"
# the setting as the readme's table gives it
setting_text=${params//-G /}
if [ "$build" = enterprise ]; then
  setting_text="ENTERPRISE=1 $setting_text"
fi
echo $setting_text $sizes >"$work/size.txt"

flow=(make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk"
  WORK_HOME="$PWD/$work" DESIGN_NAME="$unit" GRL_BUILD="$build" GRL_LAYOUT=1 NUM_CORES="${NUM_CORES:-3}")
if [ -n "$sizes" ]; then
  # a resumed run keeps its sized copies, since newer ones would make the flow synthesize again
  [ -n "$resume" ] || scripts/sized_files.py "$work/sized" "rtl/$build.f" $sizes
  flow+=(GRL_FILES="$PWD/$work/sized/$build.f")
fi

# synthesis alone
if [ "$stop" = synth ]; then
  if ! "${flow[@]}" synth >"$work/flow.log" 2>&1; then
    tail -30 "$work/flow.log"
    echo "pnr $unit: FAIL, synthesis, see $work/flow.log"
    exit 1
  fi
  stat=$work/reports/asap7/$unit/base/synth_stat.txt
  # kept instances (grl_keep_reg) get their own sections, so the total is the top's line of the
  # design hierarchy when there is one
  cells=$(awk -v top="$unit" '$3 == "cells" && first == "" { first = $1 }
    /^=== design hierarchy ===/ { hier = 1 }
    hier && $3 == top { print $1; found = 1; exit }
    END { if (!found && first != "") print first }' "$stat" 2>/dev/null || true)
  if [ -z "$cells" ]; then
    echo "pnr $unit: FAIL, no cell count in $stat"
    exit 1
  fi
  echo "pnr $unit: synthesized at $(cat "$work/size.txt"), $cells cells"
  exit 0
fi

if ! "${flow[@]}" finish >>"$work/flow.log" 2>&1; then
  tail -30 "$work/flow.log"
  echo "pnr $unit: FAIL, see $work/flow.log"
  exit 1
fi
if ! "${flow[@]}" run RUN_SCRIPT="$PWD/syn/layout_report.tcl" RUN_LOG_NAME_STEM=layout \
  >>"$work/flow.log" 2>&1; then
  tail -30 "$work/flow.log"
  echo "pnr $unit: FAIL, no layout report, see $work/flow.log"
  exit 1
fi
echo "pnr $unit: flow done"
