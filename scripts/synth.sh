#!/usr/bin/env bash
# stock openroad flow synthesis of one unit given its module name, or of a whole build.
# a whole build is made in parts, because one soft core flattened takes 12.5 GB: the hard
# decoder and the soft core alone, then the rest of grl_top with those two as black boxes
# (each part is reused while none of its sources is newer), then the three netlists joined
# and timed as one design.
set -euo pipefail
cd "$(dirname "$0")/.."
build=${1:-client}
design=${2:-grl_top}
flow=(make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk"
  GRL_BUILD="$build")
cores=(grl_hdec grl_sdec)

# runs the flow into work folder $1 up to target $2, with the extra flow variables after them
run_flow() {
  local work=$1 target=$2
  shift 2
  # the flow tracks only its own files, not the file list, so every run starts clean
  rm -rf "$work"
  mkdir -p "$work"
  if ! "${flow[@]}" WORK_HOME="$PWD/$work" "$@" "$target" >"$work/flow.log" 2>&1; then
    tail -30 "$work/flow.log"
    echo "synth $build $design: FAIL, see $work/flow.log"
    exit 1
  fi
}

# timing report of a synthesized design in work folder $1
report_paths() {
  local work=$1 top=$2
  "${flow[@]}" WORK_HOME="$PWD/$work" DESIGN_NAME="$top" run RUN_SCRIPT="$PWD/syn/paths.tcl" \
    RUN_LOG_NAME_STEM=paths >/dev/null
  sed -n '/^cells/,$p' "$work/logs/asap7/$top/base/paths.log"
}

netlist() {
  echo "$1/results/asap7/$2/base/1_2_yosys.v"
}

if [ "$design" != grl_top ]; then
  work=build/synth/${build}_$design
  run_flow "$work" synth DESIGN_NAME="$design"
  # the flow keeps no record of the -G values, which the gate-level runs compare
  echo "${GRL_SYNTH_PARAMS:-}" >"$work/parameters.txt"
  "${flow[@]}" WORK_HOME="$PWD/$work" DESIGN_NAME="$design" synth-report >>"$work/flow.log" 2>&1
  echo "synth $build $design"
  report_paths "$work" "$design"
  exit 0
fi

# the cores are the same modules in both builds; the enterprise build's second soft core
# differs from the first only in the constant of its code-table client compare, and is
# timed with the first core's netlist

# a part is made again when it is missing or one of its sources is newer
stale() {
  local made=$1
  shift
  [ ! -f "$made" ] || [ -n "$(find "$@" syn/config.mk syn/constraints.sdc rtl/common/grl_ram_macro_*.sv \
    -newer "$made" | head -1)" ]
}

parts=()
for core in "${cores[@]}"; do
  work=build/synth/client_$core
  unit=${core#grl_}
  if stale "$(netlist "$work" "$core")" $(grep -hv '^-' rtl/common.f "rtl/$unit/$unit.f"); then
    "$0" client "$core"
  fi
  parts+=("$PWD/$(netlist "$work" "$core")")
done

# the rest of the top, whose sources are every unit's file list but the checkers'
rest=build/synth/${build}_rest
if stale "$(netlist "$rest" grl_top)" $(grep -hv '^-' rtl/units.f rtl/common.f $(ls rtl/*/*.f | grep -v '/sva\.f$')); then
  # only to the netlist: the flow's timing database cannot read the black boxes' parameters
  run_flow "$rest" "$PWD/$(netlist "$rest" grl_top)" DESIGN_NAME=grl_top SYNTH_BLACKBOXES="${cores[*]}"
fi
# the black-box instances keep their parameters, which the cores' netlists do not take
python3 - "$(netlist "$rest" grl_top)" "$rest/grl_top_rest.v" <<'EOF'
import re
import sys
text = open(sys.argv[1]).read()
text, count = re.subn(r"\b(grl_[hs]dec) #\([^;]*?\n\s*\) (\\\S+|\w+)\s*\(", r"\1 \2 (", text)
open(sys.argv[2], "w").write(text)
print(f"core instances with parameters stripped: {count}")
EOF
parts=("$PWD/$rest/grl_top_rest.v" "${parts[@]}")

work=build/synth/$build
run_flow "$work" synth DESIGN_NAME=grl_top SYNTH_NETLIST_FILES="${parts[*]}"
echo "synth $build grl_top, joined from ${#parts[@]} netlists"
report_paths "$work" grl_top
