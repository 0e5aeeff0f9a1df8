#!/usr/bin/env bash
# the combiner of this release beside that of release 1.0 in simulation: the client build, and
# the enterprise build with 3- and 7-sense groups only; any difference, build error or missing
# release fails
set -uo pipefail
cd "$(dirname "$0")/../.."
out=${EQUIV_DIR:-build/equiv}/lockstep
release=089e4ed
seeds=${LOCKSTEP_SEEDS:-1 2 3}

if ! git cat-file -e "$release^{commit}" 2>/dev/null; then
  echo "lockstep: FAIL (release 1.0 commit $release not in the history)"
  exit 1
fi
rm -rf "$out"
mkdir -p "$out"
git show "$release:rtl/common/grl_pkg.sv" | sed 's/grl_pkg/old_pkg/g' >"$out/old_pkg.sv"
git show "$release:rtl/comb/grl_comb.sv" | sed 's/grl_comb\b/old_comb/; s/grl_pkg/old_pkg/g' >"$out/old_comb.sv"
grep -q '^module old_comb' "$out/old_comb.sv" || { echo "lockstep: FAIL (release 1.0 copy not made)"; exit 1; }

flags=(--binary --timing -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN --x-assign unique
  --x-initial unique -O2 -CFLAGS -std=c++17 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" -j "${JOBS:-2}"
  -Irtl/common --top-module grl_comb_lockstep_tb)
sources=(-f rtl/common.f -f rtl/comb/comb.f "$out/old_pkg.sv" "$out/old_comb.sv"
  dv/equiv/grl_comb_lockstep_tb.sv)

status=0
for widest in 0 1; do
  if ! verilator "${flags[@]}" -GWIDEST=$widest -Mdir "$out/obj_$widest" -o sim "${sources[@]}" \
    >"$out/build_$widest.log" 2>&1; then
    tail -n 20 "$out/build_$widest.log"
    echo "lockstep: FAIL WIDEST=$widest build"
    status=1
    continue
  fi
  for seed in $seeds; do
    log=$out/sim_${widest}_$seed.log
    "$out/obj_$widest/sim" +verilator+rand+reset+2 +verilator+seed+$seed >"$log" 2>&1
    grep -m 5 '^ERROR' "$log"
    if grep -qx 'PASS lockstep' "$log"; then
      echo "lockstep: PASS WIDEST=$widest seed $seed, $(grep -E '^cycles' "$log")"
    else
      echo "lockstep: FAIL WIDEST=$widest seed $seed, log $log"
      status=1
    fi
  done
done
exit $status
