#!/usr/bin/env bash
# usage: run_ci.sh LOGDIR
# The test stage's builds leave most cores idle, because the conversion is single-threaded and the
# longest compiled file takes minutes, so lint, elab, formal and the untouched tree's planted-fault
# build run beside it. Coverage and the planted faults follow once all of them pass. Each stage
# writes its own log, which is printed when it ends.
set -u
logs=$1
mkdir -p "$logs"

stage() {
  local name=$1 start rc
  start=$(date +%s)
  make --no-print-directory "$name" > "$logs/$name.log" 2>&1
  rc=$?
  cat "$logs/$name.log"
  [ $rc -eq 0 ] || echo "ci stage $name failed"
  echo "ci stage $name: $(($(date +%s) - start)) s"
  return $rc
}

# side by side, longest first
pids=()
for name in test mutant-base formal lint elab; do
  stage "$name" &
  pids+=($!)
done
failed=0
for pid in "${pids[@]}"; do
  wait "$pid" || failed=1
done
[ $failed -eq 0 ] || exit 1

# in turn
for name in coverage mutants; do
  stage "$name" || exit 1
done
