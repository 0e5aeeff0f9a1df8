#!/usr/bin/env bash
# runs the ci phases side by side, each with its own log and verdict, and closes with their wall times
set -uo pipefail
cd "$(dirname "$0")/.."
logs=${CI_LOG_DIR:-build/ci}
phases=${CI_PHASES:-lint coverage formal elab mutants}
# CI_MAKE_FLAGS=-n shows each phase's commands without running them
make_flags=${CI_MAKE_FLAGS:-}

# share of the 8 cores
# The coverage run holds five tests at a time and the mutants three rows. Elaboration takes two
# cores in a lane of its own, and lint and formal run one after another in the last lane. A
# mutant row's simulator build gets four compile jobs rather than one a core, to keep the
# compilers of both simulation phases within the machine's memory.
export TEST_PARALLEL=${TEST_PARALLEL:-5}
export MUTANT_JOBS=${MUTANT_JOBS:-3}
export ELAB_PARALLEL=${ELAB_PARALLEL:-2}

rm -rf "$logs"
mkdir -p "$logs"

wanted() {
  [[ " $phases " == *" $1 "* ]]
}

run_phase() {
  local name=$1
  local start
  wanted "$name" || return 0
  start=$(date +%s)
  echo "start $name"
  make --no-print-directory $make_flags "$name" >"$logs/$name.log" 2>&1
  echo "$? $(($(date +%s) - start))" >"$logs/$name.rc"
  echo "end   $name"
}

start=$(date +%s)
run_phase coverage &
JOBS=${MUTANT_BUILD_JOBS:-4} run_phase mutants &
run_phase elab &
{
  run_phase lint
  run_phase formal
} &
wait

# summary
status=0
for name in $phases; do
  if ! read -r rc seconds <"$logs/$name.rc" 2>/dev/null; then
    rc=1
    seconds=0
    echo "FAIL $name did not run" >>"$logs/$name.log"
  fi
  if [ "$rc" -eq 0 ]; then
    result=PASS
  else
    result=FAIL
    status=1
  fi
  printf '%-4s %-9s %6d s  %s\n' "$result" "$name" "$seconds" "$logs/$name.log"
done
for name in $phases; do
  if ! grep -qx '0 [0-9]*' "$logs/$name.rc" 2>/dev/null; then
    echo "--- $name, failing lines of its log"
    grep -E -A 15 '^(FAIL|XPASS) ' "$logs/$name.log" | head -n 80
    echo "--- $name, last lines of its log"
    tail -n 25 "$logs/$name.log"
  fi
done
echo "ci: $(($(date +%s) - start)) s in all, $([ $status -eq 0 ] && echo PASS || echo FAIL)"
exit $status
