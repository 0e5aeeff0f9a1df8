#!/usr/bin/env bash
# yosys elaboration of each build: no latch, combinational loop, undriven or multiply driven net
# in each build, and no reset flop steering the write of a store kept through reset
#
# The decoder cores are checked alone, and each build around them with the cores as black boxes.
# A core fails its own run if any output bit depends combinationally on an input bit, so no loop
# of a build can pass through a black box unseen.
set -uo pipefail
cd "$(dirname "$0")/.."
elab_dir=${ELAB_DIR:-build/elab}
rtl=${ELAB_RTL:-rtl}
parallel=${ELAB_PARALLEL:-3}
limit=${ELAB_TIMEOUT:-3600}
mkdir -p "$elab_dir"
export TMPDIR=/tmp
# the flattened enterprise build once crashed yosys in opt_clean; that pass is only a
# cleanup, so it is left out, and the stack is raised for the deep netlist walks
ulimit -s unlimited 2>/dev/null || ulimit -s "$(ulimit -Hs)"

if ! command -v yosys >/dev/null 2>&1; then
  echo "elab: FAIL (yosys not found)"
  exit 1
fi

cores=(grl_hdec grl_sdec)
flops='$dff,$dffe,$adff,$adffe,$aldff,$aldffe,$sdff,$sdffe,$sdffce,$dffsr,$dffsre,$ff'
latches='t:$dlatch t:$adlatch t:$dlatchsr t:$sr'

# name, top, soft cores, yosys read options; the two soft cores differ in their CORE parameter
runs=(
  "core-sdec0 grl_sdec 1 -G CORE=0"
  "core-sdec1 grl_sdec 1 -G CORE=1"
  "core-hdec grl_hdec 0"
  "client grl_top 1 -GENTERPRISE=0"
  "enterprise grl_top 2 -GENTERPRISE=1"
)

elaborate() {
  local name=$1 top=$2 soft_cores=$3
  shift 3
  local read="read_slang -f $rtl/units.f --top $top $* --unroll-limit 100000"
  local cone
  if [ "${name%%-*}" = core ]; then
    # select works on whole wires and cells, so the cells between the input and output cones are
    # kept alone and mapped to single-bit gates on single-bit wires before the cones are taken again
    cone="select -set between i:* %co*:-$flops o:* %ci*:-$flops %i
    delete t:* @between %d
    aigmap
    splitnets -ports
    select -assert-none i:* %co*:-$flops o:* %i"
  else
    read+=$(printf ' --blackboxed-module %s' "${cores[@]}")
    # the 15-sense llr tables are built in the enterprise build alone
    stores=scripts/reset_stores.ys
    [ "$soft_cores" -gt 1 ] || stores+=" :widest"
    cone="select -assert-count 1 t:grl_hdec
    select -assert-count $soft_cores t:grl_sdec
    script $stores"
  fi
  timeout "$limit" yosys -q -l "$elab_dir/$name.log" -p "
    $read
    hierarchy -top $top
    proc
    select -assert-none $latches
    flatten
    check -assert -noinit
    $cone
  " >/dev/null 2>&1
  echo $? >"$elab_dir/$name.rc"
}

# the core runs are the largest, so they start first
# ELAB_RUNS picks some of the runs by name
if [ -n "${ELAB_RUNS:-}" ]; then
  picked=()
  for run in "${runs[@]}"; do
    read -r name _ <<<"$run"
    [[ " $ELAB_RUNS " == *" $name "* ]] && picked+=("$run")
  done
  runs=("${picked[@]}")
  if [ ${#runs[@]} -eq 0 ]; then
    echo "elab: FAIL (no run named $ELAB_RUNS)"
    exit 1
  fi
fi

running=0
for run in "${runs[@]}"; do
  read -r name _ <<<"$run"
  rm -f "$elab_dir/$name.rc"
  # shellcheck disable=SC2086
  elaborate $run &
  running=$((running + 1))
  if [ $running -ge "$parallel" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

status=0
for run in "${runs[@]}"; do
  read -r name _ <<<"$run"
  if [ "$(cat "$elab_dir/$name.rc" 2>/dev/null)" = 0 ]; then
    echo "elab $name: PASS"
  else
    status=1
    echo "elab $name: FAIL"
    grep -i 'warning\|error\|assert\|segmentation\|selection contains' -A4 "$elab_dir/$name.log" | head -30
  fi
  # stores kept through reset: a failed run stopped at the last store it names
  mapfile -t reached < <(sed -n 's/^store: //p' "$elab_dir/$name.log" 2>/dev/null)
  for ((k = 0; k < ${#reached[@]}; k++)); do
    verdict=PASS
    if [ "$(cat "$elab_dir/$name.rc" 2>/dev/null)" != 0 ] && [ $k -eq $((${#reached[@]} - 1)) ]; then
      verdict=FAIL
    fi
    echo "elab $name: write path of ${reached[k]} free of reset flops: $verdict"
  done
done

exit $status
