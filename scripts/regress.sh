#!/usr/bin/env bash
# runs the top-level tests of dv/tb/top.mk on other seeds, outside ci
set -uo pipefail
cd "$(dirname "$0")/.."
seeds=${SEEDS:-2 3 4}
builds=${REGRESS_BUILDS:-client enterprise}
parallel=${REGRESS_PARALLEL:-2}
out=build/regress
mkdir -p "$out"
summary=$(mktemp "$out/summary.XXXXXX")

# targets of the chosen builds
targets=()
for build in $builds; do
  targets+=($(sed -nE "s/^\\\$\(eval \\\$\(call (TOP|ENC)_TEST,([^,]+),$build,.*/\2/p" dv/tb/top.mk \
    | grep -E "${REGRESS_TESTS:-.}" | grep -vE "${REGRESS_SKIP:-^$}"))
done
[ ${#targets[@]} -gt 0 ] || { echo "FAIL regress: no target selected"; exit 1; }

# binaries first, so the runs side by side never rebuild them
for build in $builds; do
  make -s --no-print-directory "build/tb/$build/Vgrl_tb_top" || { echo "FAIL regress: $build build"; exit 1; }
done

# a target writes its own folder under build/tb, so one seed of a target runs at a time
# and a failing run's folder is moved aside under build/regress before the lock is dropped
run_one() {
  local target=$1 seed=$2
  local keep=$out/$target.$seed
  local start rc
  exec 9>"$out/$target.lock"
  flock 9
  rm -rf "$keep"
  start=$(date +%s)
  SEED=$seed SIM_SEED=$seed make --no-print-directory "$target" >"$out/$target.$seed.log" 2>&1
  rc=$?
  [ "$(tail -n 1 "$out/$target.$seed.log")" = "PASS $target" ] || rc=1
  if [ $rc -eq 0 ]; then
    rm -rf "build/tb/$target"
  elif [ -d "build/tb/$target" ]; then
    mv "build/tb/$target" "$keep"
  fi
  exec 9>&-
  if [ $rc -eq 0 ]; then
    echo "PASS $target seed $seed $(($(date +%s) - start)) s"
  else
    echo "FAIL $target seed $seed $(($(date +%s) - start)) s, log $out/$target.$seed.log"
  fi
}
export -f run_one
export out

for seed in $seeds; do
  for target in "${targets[@]}"; do
    echo "$target $seed"
  done
done | xargs -P "$parallel" -L 1 bash -c 'run_one "$@"' _ | tee "$summary"
mv "$summary" "$out/summary.txt"

# a run that printed no line counts as failed
runs=$((${#targets[@]} * $(echo $seeds | wc -w)))
passed=$(grep -c '^PASS' "$out/summary.txt")
failed=$((runs - passed))
echo "regress: $passed passed, $failed failed, seeds $seeds"
[ "$runs" -gt 0 ] && [ "$failed" -eq 0 ]
