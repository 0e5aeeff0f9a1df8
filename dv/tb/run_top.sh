#!/usr/bin/env bash
# usage: run_top.sh test build scenario python build-dir "sim flags"
# SEED (default 1) picks another scenario and SIM_SEED another simulator seed, for exploration.
# GEN_ARGS passes more generator options and SIM_TIMEOUT the wall-clock limit in seconds.
set -u
seed=${SEED:-1}
test=$1
build=$2
scenario=$3
python=$4
top=$5
sim_flags=$6

dir=$top/$test
rm -rf "$dir"
mkdir -p "$dir"

if ! $python dv/tb/gen_top.py --seed "$seed" ${GEN_ARGS:-} "$scenario" "$build" "$dir" > "$dir/gen.log" 2>&1; then
  cat "$dir/gen.log"
  echo "FAIL $test: scenario generation"
  exit 1
fi

# the simulator runs with a wall-clock limit, so a hang is a failure
if [ -n "${SIM_SEED:-}" ]; then
  sim_flags="$(echo "$sim_flags" | sed "s/+verilator+seed+[0-9]*//") +verilator+seed+$SIM_SEED"
fi
# a scenario that checks the channel llrs leaves their expected values, an empty file when it has
# no soft group, and the monitor then writes what the combiners hand on
if [ -f "$dir/llr_expect.txt" ]; then
  sim_flags="$sim_flags +llr_dump"
fi
timeout "${SIM_TIMEOUT:-300}" "$top/$build/Vgrl_tb_top" $sim_flags +dir="$dir" > "$dir/sim.log" 2>&1
status=$?
if [ $status -ne 0 ] || ! grep -q '^TB PASS' "$dir/sim.log"; then
  grep -E 'ERROR|Error|Assertion|TB FAIL|-top-cycles' "$dir/sim.log" | head -30
  echo "FAIL $test (exit $status, log $dir/sim.log)"
  exit 1
fi
grep -E -- '-top-cycles' "$dir/sim.log" || true
if [ -f "$dir/llr_expect.txt" ]; then
  $python dv/tb/llr_check.py "$dir" > "$dir/llr_check.log" 2>&1
  status=$?
  cat "$dir/llr_check.log"
  [ $status -eq 0 ] || { echo "FAIL $test: channel LLRs"; exit 1; }
fi
if [ -f "$dir/uc3.json" ]; then
  $python dv/tb/uc3.py rtl "$dir" || { echo "FAIL $test: recovery figure"; exit 1; }
fi
echo "PASS $test"
