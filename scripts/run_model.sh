#!/usr/bin/env bash
# build and run the Murphi models; a model error or a run past five minutes fails
set -u
out=${1:?usage: run_model.sh <build folder> [threads]}
threads=${2:-$(nproc)}
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$out"
status=0
for model in ordering pipeline; do
  start=$(date +%s)
  # rumur would otherwise build the checker for every core of the machine, whatever the CPU affinity
  if rumur -q --threads "$threads" --deadlock-detection off "$root/model/$model.m" -o "$out/$model.c" &&
    cc -O2 -mcx16 -o "$out/$model" "$out/$model.c" -lpthread &&
    timeout 300 "$out/$model" > "$out/$model.log" 2>&1 &&
    grep -q 'No error found' "$out/$model.log"; then
    echo "PASS $model: $(grep -o '[0-9]* states' "$out/$model.log" | tail -1) in $(($(date +%s) - start)) s"
  else
    echo "FAIL $model: see $out/$model.log"
    status=1
  fi
done
exit $status
