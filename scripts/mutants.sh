#!/usr/bin/env bash
# apply each planted fault of the table to a copy of the tree and run its catching test, or for an
# eqy:CONFIG row prove the copy equivalent to the untouched tree
# usage: mutants.sh base OUTDIR JOBS
#        mutants.sh run TABLE OUTDIR JOBS [UNIT...]
set -u
mode=${1:-}
case "$mode" in base | run) ;; *) echo "usage: mutants.sh base|run ..."; exit 1 ;; esac
shift
if [ "$mode" = run ]; then
  table=$(realpath "$1")
  shift
fi
out=$(realpath -m "$1") jobs=$2
shift 2
units="${*:-}"
root=$(pwd)
mkdir -p "$out"

# Every copy compiles through one shared ccache, so a copy rebuilds only the few Verilator output
# files that its fault changes. The cache sits in the build folder because CI runs with an empty HOME.
command -v ccache > /dev/null || { echo "mutants: ccache is required and was not found"; exit 1; }
export OBJCACHE=ccache CCACHE_DIR="$out/ccache"

# Verilator's data-flow optimizer numbers its temporaries across the whole model, so a fault in one
# module renames members of others and changes the precompiled header, and every file then misses the
# cache. The copies and the untouched tree are converted without it.
export VL_FLAGS=-fno-dfg

# untouched tree first, to fill the cache before the copies build in parallel
base="$out/base"
if [ "$mode" = base ]; then
  rm -rf "$base"; mkdir -p "$base"
  cp -r "$root/rtl" "$root/dv" "$root/scripts" "$root/sw" "$root/Makefile" "$base/"
  (cd "$base" && make -s tb BUILD="$base/build" JOBS="$jobs" VL_OPT=-O0 > "$base/build.log" 2>&1) &
  tb_pid=$!
  (cd "$base" && make -s unit-btt BUILD="$base/build" JOBS=1 VL_OPT=-O0 > "$base/unit.log" 2>&1)
  unit_rc=$?
  wait $tb_pid || { tail -40 "$base/build.log"; echo "mutants: the untouched tree does not build"; exit 1; }
  [ $unit_rc -eq 0 ] || { tail -40 "$base/unit.log"; echo "mutants: the untouched tree fails its unit test"; exit 1; }
  rm -rf "$base/build/dv/obj" "$base/build/btt/obj"
  touch "$base/ready"
  exit 0
fi
[ -f "$base/ready" ] || { echo "mutants: the untouched tree has not been built, run make mutant-base"; exit 1; }

# every row holds one of the $jobs slots of xargs, so its build and proof use one job each
one() {
  local id=$1 unit=$2 test=$3 root=$4 out=$5 table=$6
  local copy="$out/m$id"
  rm -rf "$copy"; mkdir -p "$copy"
  cp -r "$root/rtl" "$root/dv" "$root/scripts" "$root/sw" "$root/Makefile" "$copy/"
  python3 "$root/scripts/mutants.py" apply "$table" "$id" "$copy" > "$copy/apply.log" 2>&1 \
    || { echo "$id line-gone"; return; }
  case "$test" in waived*) echo "$id waived"; return ;; esac
  if [ "${test%%:*}" = eqy ]; then
    local verdict
    verdict=$(python3 "$root/scripts/mutants.py" prove "${test#eqy:}" "$root" "$copy")
    echo "$id $verdict"
    [ "$verdict" = equivalent ] && rm -rf "$copy/eqy" "$copy/gold"
    return
  fi
  local name=${test%%:*} seed=${test##*:}
  if [ "$name" = btt_unit ]; then
    (cd "$copy" && make -s unit-btt BUILD="$copy/build" JOBS=1 VL_OPT=-O0 > "$copy/run.log" 2>&1)
    local rc=$?
    [ -f "$copy/build/btt/obj/phc_btt_tb" ] || { echo "$id build-error"; return; }
  else
    (cd "$copy" && make -s tb BUILD="$copy/build" JOBS=1 VL_OPT=-O0 > "$copy/build.log" 2>&1) \
      || { echo "$id build-error"; return; }
    timeout 1200 "$copy/build/dv/obj/phc_tb" +TEST="$name" +SEED="$seed" +verilator+rand+reset+2 \
      +verilator+seed+"$seed" +STOP_AT_FAIL > "$copy/run.log" 2>&1
    local rc=$?
    [ $rc -eq 124 ] && { echo "$id time-out"; return; }
  fi
  if [ $rc -ne 0 ] || ! grep -qE '^[1-9][0-9]* passed, 0 failed' "$copy/run.log"; then
    echo "$id killed"
  else
    echo "$id survived"
  fi
  rm -rf "$copy/build/dv/obj" "$copy/build/btt/obj"
}
export -f one

grep -v '^#' "$table" | tail -n +2 | awk -F'\t' -v units="$units" \
  'BEGIN {n = split(units, u, " "); for (i = 1; i <= n; i++) want[u[i]] = 1}
   (n == 0 || ($2 in want)) {split($8, test, " "); print $1, $2, test[1]}' \
  | xargs -P "$jobs" -n 3 bash -c 'one "$3" "$4" "$5" "$0" "$1" "$2"' "$root" "$out" "$table" \
  | sort -n > "$out/results.txt"

cat "$out/results.txt"
killed=$(grep -c ' killed$' "$out/results.txt")
waived=$(grep -c ' waived$' "$out/results.txt")
equivalent=$(grep -c ' equivalent$' "$out/results.txt")
total=$(wc -l < "$out/results.txt")
echo "mutants: $killed killed, $equivalent proved equivalent, $waived waived of $total"
[ "$total" -gt 0 ] && [ "$waived" -le 2 ] && [ $((killed + equivalent + waived)) -eq "$total" ]
