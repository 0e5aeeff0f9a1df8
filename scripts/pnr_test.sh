#!/usr/bin/env bash
# a unit's own test, run on a copy of the repository whose packages have the unit's layout
# sizes (GRL_LAYOUT_PKG_<module> of syn/config.mk, or PNR_SIZES to try others); PNR_TESTS
# names other make targets to run there instead
set -euo pipefail
cd "$(dirname "$0")/.."
unit=$1
test=test-${unit#grl_}
[ "$unit" = grl_code_table ] && test=test-ct
test=${PNR_TESTS:-$test}

sizes=${PNR_SIZES:-$(make --no-print-directory -s -f syn/config.mk \
  -f <(printf 'show:\n\t@echo $(GRL_LAYOUT_PKG_%s)\n' "$unit") show)}
if [ -z "$sizes" ]; then
  echo "pnr-test $unit: FAIL, no package sizes to test"
  exit 1
fi

tree=build/pnr_test/$unit
rm -rf "$tree"
mkdir -p "$tree"
git ls-files -z --cached --others --exclude-standard | xargs -0 cp --parents -t "$tree"
scripts/sized_files.py --tree "$tree" "$tree/sized" rtl/client.f $sizes

if ! make --no-print-directory -C "$tree" $test JOBS="${JOBS:-2}" PYTHON="${PYTHON:-python3}" \
  >"$tree/test.log" 2>&1; then
  tail -20 "$tree/test.log"
  echo "pnr-test $unit: FAIL at $sizes, see $tree/test.log"
  exit 1
fi
echo "pnr-test $unit: PASS at $sizes ($test)"
