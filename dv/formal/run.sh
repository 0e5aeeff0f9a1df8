#!/usr/bin/env bash
# anything but a pass fails, a time-out or a missing verdict included
set -uo pipefail
cd "$(dirname "$0")/../.."
repo=$(pwd)
out=${FORMAL_DIR:-build/formal}
limit=${FORMAL_TIMEOUT:-600}
for tool in sby yosys yosys-abc yices-smt2; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "formal: FAIL ($tool not found)"
    exit 1
  fi
done

mkdir -p "$out/gen"
ln -sfn "$repo" "$out/repo"

# the tag pool and the sequencer's job table have no parameter of their own, so they are
# proved on package copies (8 and 16 tags for the pool, 2 for the sequencer)
for size in "2 1" "8 3" "16 4"; do
  read -r tags width <<<"$size"
  copy=$out/gen/grl_pkg_tags$tags.sv
  sed -e "s/localparam int unsigned TAGS = 64;/localparam int unsigned TAGS = $tags;/" \
    -e "s/localparam int unsigned TAG_W = 6;/localparam int unsigned TAG_W = $width;/" \
    rtl/common/grl_pkg.sv >"$copy"
  if [ "$(grep -c "TAGS = $tags;\|TAG_W = $width;" "$copy")" -ne 2 ]; then
    echo "formal: FAIL (package copy at $tags tags not made)"
    exit 1
  fi
done

jobs=(
  "fifo depth1" "fifo depth2" "fifo depth3" "fifo depth4" "fifo cover"
  "hif_tags tags64" "hif_tags tags8" "hif_tags tags16" "hif_tags cover"
  "disp_bank soft" "disp_bank hard" "disp_bank cover"
  "seq_rr width3" "seq_rr width4" "seq_rr width5" "seq_rr width8" "seq_rr cover"
  "sdec_banks prove" "sdec_banks cover"
  "sdec_issue hazard" "sdec_issue limits" "sdec_issue rows"
  "sdec_issue cover_hazard" "sdec_issue cover_limits" "sdec_issue cover_rows"
  "sdec_slots fifo" "sdec_slots layers" "sdec_slots layers_deep" "sdec_slots squash"
  "sdec_slots writes" "sdec_slots cover_fifo" "sdec_slots cover_layers"
  "sdec_slots cover_layers_deep" "sdec_slots cover_squash" "sdec_slots cover_writes"
  "hif_job prove" "hif_job cover" "ct_flip prove" "ct_flip cover"
  "hdec_own prove" "hdec_own cover" "disp_obuf prove" "disp_obuf cover"
  "seq_job own" "seq_job budget" "seq_job timed" "seq_job total"
  "seq_job cover" "seq_job cover_timed"
  "seq_job own_client" "seq_job budget_client" "seq_job timed_client" "seq_job total_client"
  "seq_job cover_client" "seq_job cover_timed_client"
)

# jobs named on the command line, as file:task, replace the list
if [ $# -gt 0 ]; then
  jobs=()
  for job in "$@"; do
    jobs+=("${job%%:*} ${job#*:}")
  done
fi

status=0
passed=0
total=0
for job in "${jobs[@]}"; do
  read -r file task <<<"$job"
  dir=${file}_$task
  total=$((total + 1))
  rm -rf "${out:?}/$dir"
  start=$(date +%s)
  (cd "$out" && timeout "$limit" sby -f -d "$dir" "$repo/dv/formal/$file.sby" "$task") \
    >"$out/$dir.log" 2>&1
  seconds=$(($(date +%s) - start))
  result=$(grep -o 'DONE ([A-Z]*' "$out/$dir.log" | tail -n 1 | cut -c7-)
  if [ "$result" = PASS ]; then
    passed=$((passed + 1))
  else
    status=1
    result=${result:-NONE}
    grep -i 'failed\|error\|unreached\|timeout' "$out/$dir.log" | head -n 5
  fi
  printf '%-10s %-12s %-8s %4d s\n' "$file" "$task" "$result" "$seconds"
done

echo "formal: $passed of $total passed"
if [ $status -ne 0 ]; then
  echo "formal: FAIL"
  exit 1
fi
echo "formal: PASS"
