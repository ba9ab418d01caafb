#!/usr/bin/env bash
# SymbiYosys proofs of every unit; any task that does not pass fails the target
# usage: run_formal.sh OUTDIR [JOBS]
set -u
out=$1 jobs=${2:-$(nproc)}
mkdir -p "$out"
export TMPDIR=/tmp
# the refresh cover task is the longest, so it starts first
tasks="ref:cover ref:debt_pb ref:debt_ab ref:progress_pb ref:progress_ab ref:claim
rrp:order rrp:once rrp:lost rrp:cover
fe:order fe:once fe:cover
sch:order sch:once sch:link sch:cover"

echo "$tasks" | tr ' ' '\n' | xargs -P "$jobs" -I{} bash -c \
  'unit=${1%%:*} task=${1#*:}; sby -f -d "$2/$unit-$task" "formal/$unit/phc_$unit.sby" "$task" \
   > "$2/$unit-$task.log" 2>&1' _ {} "$out"

fail=0
for entry in $tasks; do
  name=${entry/:/-}
  if grep -q "DONE (PASS" "$out/$name.log"; then
    echo "formal $name: pass"
  else
    echo "formal $name: FAIL ($(grep -o 'DONE ([A-Z]*' "$out/$name.log" | tail -1))"
    fail=1
  fi
done
exit $fail
