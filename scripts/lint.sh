#!/usr/bin/env bash
# verilator -Wall and slang on each shipped build, and verible's format of the rtl and testbenches; any finding fails
set -euo pipefail
cd "$(dirname "$0")/.."
lint_dir=${LINT_DIR:-build/lint}
mkdir -p "$lint_dir"
status=0
bind_tops=$(for file in rtl/bind/*.sv; do echo "--top $(basename "$file" .sv)"; done)
# layout builds tile the rams into the platform macros, linted against the macro models
macro_files=(rtl/common/grl_ram_macro_1r1w.sv rtl/common/grl_ram_macro_1rw.sv dv/tb/macros/*.sv)
for variant in client enterprise client-macros enterprise-macros; do
  build=${variant%-macros}
  extra=()
  if [ "$variant" != "$build" ]; then
    extra=(-DGRL_RAM_MACROS "${macro_files[@]}")
  fi
  log=$lint_dir/verilator_$variant.log
  if ! verilator --lint-only -Wall rtl/lint/waivers.vlt -f rtl/$build.f "${extra[@]}" --top-module grl_top >"$log" 2>&1; then
    status=1
  fi
  if grep -q '%Warning\|%Error' "$log"; then
    status=1
  fi
  echo "verilator $variant: $(grep -c '%Warning\|%Error' "$log" || true) findings"
  log=$lint_dir/slang_$variant.log
  if ! slang -f rtl/$build.f -f rtl/sva.f "${extra[@]}" --top grl_top $bind_tops >"$log" 2>&1; then
    status=1
  fi
  if grep -q 'warning:\|error:' "$log"; then
    status=1
  fi
  echo "slang $variant: $(grep -c 'warning:\|error:' "$log" || true) findings"
done
# every rtl, testbench and formal harness file in verible's default format
unformatted=0
while IFS= read -r file; do
  if ! verible-verilog-format --verify "$file" >/dev/null 2>&1; then
    echo "verible: $file is not formatted"
    unformatted=$((unformatted + 1))
  fi
done < <(find rtl dv \( -name '*.sv' -o -name '*.svh' \) -print | sort)
echo "verible format: $unformatted findings"
[ "$unformatted" -eq 0 ] || status=1

if [ "$status" -ne 0 ]; then
  cat $lint_dir/*.log | grep -A3 '%Warning\|%Error\|warning:\|error:' | head -60
  echo "lint: FAIL"
  exit 1
fi
echo "lint: PASS"
