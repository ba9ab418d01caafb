#!/usr/bin/env bash
# run the top-level test list in parallel; listed known issues are reported but do not fail the run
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

# A failed run is a known issue only when dv/known_issues.list names its test and seed, it reached its
# closing line, and every failure it counted is an ERROR line that carries the listed message. Any other
# failure of that run, an assertion, a crash or a time-out included, fails the stage.
known_failure() {
  local name=$1 seed=$2 log=$3 message failed explained
  [ -f "$known" ] || return 1
  message=$(awk -F' [|] ' -v key="$name $seed" '$1 == key {print $2; exit}' "$known")
  [ -n "$message" ] || return 1
  failed=$(sed -nE 's/^[0-9]+ passed, ([0-9]+) failed$/\1/p' "$log" | tail -1)
  [ -n "$failed" ] && [ "$failed" -gt 0 ] || return 1
  grep 'Assertion failed' "$log" | grep -vq "in phc_tb_top.finish_test: test $name failed" && return 1
  grep -E '^\[[0-9]+\] ERROR ' "$log" | grep -vqF -- "$message" && return 1
  explained=$(grep -E '^\[[0-9]+\] ERROR ' "$log" | grep -cF -- "$message")
  [ "$explained" -eq "$failed" ]
}

pass=0 fail=0 kfail=0
while read -r verdict name seed rest; do
  log="$out/${name}_${seed}.log"
  if [ "$verdict" = PASS ]; then
    pass=$((pass + 1))
  elif known_failure "$name" "$seed" "$log"; then
    kfail=$((kfail + 1))
    echo "known issue: $name $seed ($(awk -F' [|] ' -v key="$name $seed" '$1 == key {print $3; exit}' "$known"))"
  else
    fail=$((fail + 1))
    echo "FAILED: $name $seed (log $log)"
  fi
done < "$out/results.txt"
grep -h '^PERF ' "$out"/*.log 2>/dev/null | sort -u
echo "known-issue failures: $kfail"
echo "$pass passed, $fail failed"
[ $fail -eq 0 ] && [ $((pass + kfail)) -gt 0 ]
