#!/usr/bin/env bash
# run the top-level test list in parallel; known issues are reported but do not fail the run
# an optional sixth argument names a folder for the coverage data of a coverage build
set -u
bin=$1 list=$2 known=$3 out=$4 jobs=$5 cov=${6:-}
mkdir -p "$out"
[ -x "$bin" ] || { echo "missing testbench binary $bin"; exit 1; }
[ -f "$list" ] || { echo "missing test list $list"; exit 1; }

run_one() {
  local bin=$1 out=$2 cov=$3 name=$4 seed=$5
  local log="$out/${name}_${seed}.log"
  local cov_arg=()
  [ -n "$cov" ] && cov_arg=(+verilator+coverage+file+"$cov/${name}_${seed}.dat")
  timeout 900 "$bin" +TEST="$name" +SEED="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    "${cov_arg[@]}" > "$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -qE '^[1-9][0-9]* passed, 0 failed' "$log"; then
    echo "PASS $name $seed"
  else
    echo "FAIL $name $seed rc=$rc"
  fi
}
export -f run_one

grep -v '^\s*#' "$list" | awk 'NF>=2 {print $1, $2}' \
  | xargs -P "$jobs" -n 2 bash -c 'run_one "$0" "$1" "$2" "$3" "$4"' "$bin" "$out" "$cov" \
  | sort > "$out/results.txt"

pass=0 fail=0 kfail=0
while read -r verdict name seed rest; do
  if [ "$verdict" = PASS ]; then
    pass=$((pass + 1))
  elif [ -f "$known" ] && grep -q "^$name " "$known"; then
    kfail=$((kfail + 1))
    echo "known issue: $name $seed ($(grep "^$name " "$known" | cut -d' ' -f2-))"
  else
    fail=$((fail + 1))
    echo "FAILED: $name $seed (log $out/${name}_${seed}.log)"
  fi
done < "$out/results.txt"
grep -h '^PERF ' "$out"/*.log 2>/dev/null | sort -u
echo "known-issue failures: $kfail"
echo "$pass passed, $fail failed"
[ $fail -eq 0 ] && [ $((pass + kfail)) -gt 0 ]
