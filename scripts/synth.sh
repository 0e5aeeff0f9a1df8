#!/usr/bin/env bash
# stock openroad flow synthesis of one build, or of one unit given its module name
set -euo pipefail
cd "$(dirname "$0")/.."
build=${1:-client}
design=${2:-grl_top}
work=build/synth/$build
[ "$design" = grl_top ] || work=${work}_$design
flow=(make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk"
  WORK_HOME="$PWD/$work" GRL_BUILD="$build" DESIGN_NAME="$design")

# the flow tracks only its own files, not the file list, so every run starts clean
rm -rf "$work"
mkdir -p "$work"

if ! "${flow[@]}" synth synth-report >"$work/flow.log" 2>&1; then
  tail -30 "$work/flow.log"
  echo "synth $build $design: FAIL, see $work/flow.log"
  exit 1
fi
"${flow[@]}" run RUN_SCRIPT="$PWD/syn/paths.tcl" RUN_LOG_NAME_STEM=paths >/dev/null

reports=$work/reports/asap7/$design/base
echo "synth $build $design"
# kept register copies leave a hierarchy, whose totals follow its last heading
sed -n '/=== design hierarchy ===/,$p' "$reports/synth_stat.txt" | grep -m1 'cells' ||
  grep -m1 'cells' "$reports/synth_stat.txt"
grep 'Chip area for top module' "$reports/synth_stat.txt" || grep 'Chip area' "$reports/synth_stat.txt"
if grep -q '=== design hierarchy ===' "$reports/synth_stat.txt"; then
  sed -n '/=== design hierarchy ===/,$p' "$reports/synth_stat.txt" | grep 'fake' || true
else
  grep 'fake' "$reports/synth_stat.txt" || true
fi
grep 'worst slack\|period_min' "$reports/1_Post_synthesis.rpt"
sed -n '/^corner/,$p' "$work/logs/asap7/$design/base/paths.log"
