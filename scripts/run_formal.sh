#!/usr/bin/env bash
# refresh-engine proofs; any task that does not pass fails the target
set -u
out=$1
mkdir -p "$out"
export TMPDIR=/tmp
tasks="debt_pb debt_ab progress_pb progress_ab claim cover"
for task in $tasks; do
  sby -f -d "$out/$task" formal/ref/phc_ref.sby "$task" > "$out/$task.log" 2>&1 &
done
wait
fail=0
for task in $tasks; do
  if grep -q "DONE (PASS" "$out/$task.log"; then
    echo "formal $task: pass"
  else
    echo "formal $task: FAIL ($(grep -o 'DONE ([A-Z]*' "$out/$task.log" | tail -1))"
    fail=1
  fi
done
exit $fail
