#!/usr/bin/env bash
# anything but a closed proof or a bounded pass at the full depth fails, a missing tool included
set -uo pipefail
cd "$(dirname "$0")/../.."
repo=$(pwd)
out=${EQUIV_DIR:-build/equiv}
limit=${EQUIV_TIMEOUT:-1800}
release=089e4ed

for tool in git sby yosys yosys-abc yices-smt2; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "equiv: FAIL ($tool not found)"
    exit 1
  fi
done
if ! git cat-file -e "$release^{commit}" 2>/dev/null; then
  echo "equiv: FAIL (release 1.0 commit $release not in the history)"
  exit 1
fi

# release 1.0 units under the prefix old_, packages included, so both copies elaborate together
mkdir -p "$out"
rm -rf "${out:?}/old"
mkdir -p "$out/old"
git archive "$release" rtl/common rtl/comb rtl/seq rtl/stats rtl/hif | tar -x -C "$out/old"
while IFS= read -r file; do
  sed -e 's/grl_/old_/g' "$file" >"$(dirname "$file")/$(basename "$file" | sed 's/^grl_/old_/')"
  rm "$file"
done < <(find "$out/old/rtl" -name 'grl_*.sv')
if [ ! -f "$out/old/rtl/comb/old_comb.sv" ] || grep -rq 'grl_' "$out/old/rtl" --include='*.sv'; then
  echo "equiv: FAIL (release 1.0 copy not made)"
  exit 1
fi
ln -sfn "$repo" "$out/repo"

# the combiner is checked at 16 of its 256 lanes (columns of 32 bits) and with a region buffer of
# 16 words, on package copies of both releases; every lane runs the same logic, and only the ones
# and region counts sum across lanes
mkdir -p "$out/narrow"
for package in "repo/rtl/common/grl_pkg.sv narrow/grl_pkg.sv" \
  "old/rtl/common/old_pkg.sv narrow/old_pkg.sv"; do
  read -r source copy <<<"$package"
  sed -e 's/localparam int unsigned Z_MAX = 512;/localparam int unsigned Z_MAX = 32;/' \
    -e 's/localparam int unsigned Z_HALF = 256;/localparam int unsigned Z_HALF = 16;/' \
    -e 's/localparam int unsigned NAND_BEAT_W = 256;/localparam int unsigned NAND_BEAT_W = 16;/' \
    -e 's/localparam int unsigned NB_MAX = 80;/localparam int unsigned NB_MAX = 8;/' \
    "$out/$source" >"$out/$copy"
  if [ "$(grep -c 'Z_MAX = 32;\|Z_HALF = 16;\|NAND_BEAT_W = 16;\|NB_MAX = 8;' "$out/$copy")" -ne 4 ]; then
    echo "equiv: FAIL (narrow package copy $copy not made)"
    exit 1
  fi
done

units=(comb comb_widest comb_cover comb_widest_cover stats seq seq_cover)
if [ $# -gt 0 ]; then
  units=("$@")
fi

status=0
for unit in "${units[@]}"; do
  dir=$unit
  rm -rf "${out:?}/$dir"
  mode=$(sed -n 's/^mode \([a-z]*\)$/\1/p' "dv/equiv/$unit.sby" | head -n 1)
  depth=$(sed -n 's/^depth \([0-9]*\)$/\1/p' "dv/equiv/$unit.sby" | head -n 1)
  start=$(date +%s)
  (cd "$out" && timeout "$limit" sby -f -d "$dir" "$repo/dv/equiv/$unit.sby") >"$out/$dir.log" 2>&1
  seconds=$(($(date +%s) - start))
  result=$(grep -o 'DONE ([A-Z]*' "$out/$dir.log" | tail -n 1 | cut -c7-)
  # cycles checked without a failure, counted low: bmc3 reports a frame before its verdict, so
  # only the frames before the last one reported are taken as clean
  reached=$(sed -n 's/.*engine_0: *\([0-9][0-9]*\) + :.*/\1/p' "$out/$dir.log" | tail -n 1)
  if [ -z "$reached" ]; then
    reached=$(grep -o 'Checking assertions in step [0-9]*' "$out/$dir.log" | tail -n 1 | grep -o '[0-9]*$')
  fi
  # a proof passes only on the solver's own word that the induction closed
  if [ "$mode" = prove ]; then
    if [ "$result" = PASS ] && grep -q 'successful proof by k-induction' "$out/$dir.log"; then
      verdict=PASS
      reach="every cycle (induction over $depth steps)"
    else
      status=1
      verdict=FAIL
      result=${result:-NONE}
      reach="no proof"
      grep -v 'Treating undriven\|has no driver' "$out/$dir.log" \
        | grep -i 'failed assertion\|error\|timeout' | head -n 5
    fi
  elif [ "$result" = PASS ]; then
    verdict=PASS
    reach="$depth of $depth cycles"
  else
    status=1
    verdict=FAIL
    result=${result:-NONE}
    reach="${reached:-0} of $depth cycles"
    grep -v 'Treating undriven\|has no driver' "$out/$dir.log" \
      | grep -i 'assert.*failed\|error\|timeout' | head -n 5
  fi
  printf 'grl_%-18s %-5s %s  %s  %s  %d s\n' "$unit" "$mode" "$verdict" "$reach" "$result" \
    "$seconds"
done

if [ $status -ne 0 ]; then
  echo "equiv: FAIL"
  exit 1
fi
echo "equiv: PASS"
