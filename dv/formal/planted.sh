#!/usr/bin/env bash
# applies each deliberate test bug of planted.tsv to a copy and expects its proof to fail
set -uo pipefail
cd "$(dirname "$0")/../.."
repo=$(pwd)
out=${FORMAL_DIR:-build/formal}/planted
limit=${FORMAL_TIMEOUT:-240}
mkdir -p "$out"

status=0
failed=0
total=0
while IFS=$'\t' read -r id file old new proof task; do
  [ "$id" = id ] && continue
  total=$((total + 1))
  work=$out/$id
  rm -rf "$work"
  mkdir -p "$work/repo/dv"
  cp -r "$repo/rtl" "$work/repo/rtl"
  cp -r "$repo/dv/formal" "$work/repo/dv/formal"

  # the bug must replace exactly one line
  if ! OLD=$old NEW=$new python3 - "$work/repo/$file" <<'PY'
import os, sys
path = sys.argv[1]
text = open(path).read()
old, new = os.environ["OLD"], os.environ["NEW"]
if text.count(old) != 1:
    sys.exit(1)
open(path, "w").write(text.replace(old, new))
PY
  then
    echo "$id not applied to $file"
    status=1
    continue
  fi

  start=$(date +%s)
  (cd "$work" && timeout "$limit" sby -f -d run "repo/dv/formal/$proof.sby" "$task") >"$work/run.log" 2>&1
  seconds=$(($(date +%s) - start))
  # only a failed assertion counts, not an error or a time-out
  if grep -q 'DONE (FAIL' "$work/run.log" && grep -q 'Assert failed' "$work/run.log"; then
    failed=$((failed + 1))
    result="fails ($(grep -o 'Assert failed in [^ ]*: [^ ]*' "$work/run.log" | head -n 1 | sed 's/.*: //'))"
  else
    status=1
    result="not failed ($(grep -o 'DONE ([A-Z]*' "$work/run.log" | tail -n 1 | cut -c7-))"
  fi
  printf '%-4s %-11s %-7s %4d s  %s\n' "$id" "$proof" "$task" "$seconds" "$result"
done <dv/formal/planted.tsv

echo "planted: $failed of $total fail their proof"
if [ $status -ne 0 ]; then
  echo "planted: FAIL"
  exit 1
fi
echo "planted: PASS"
