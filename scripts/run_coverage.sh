#!/usr/bin/env bash
# line and branch coverage of rtl/ over the ci test list
set -u
out=${1:?usage: run_coverage.sh <outdir>}
jobs=${JOBS:-$(nproc)}
tb_list=${TB_LIST:-dv/tb/tb.f}
export TMPDIR=/tmp
mkdir -p "$out/runs"

verilator --cc --exe --main --timing --assert -Wno-fatal --coverage-line --coverage-user -Irtl/include \
  -f rtl/phc_top.f -f dv/tb/dev.f -f "$tb_list" -f dv/checkers/checkers.f -f dv/tb/regs_dpi.f \
  --top-module phc_tb_top -Mdir "$out/obj" -o phc_tb > "$out/build.log" 2>&1 \
  || { tail -30 "$out/build.log"; exit 1; }
make -C "$out/obj" -f Vphc_tb_top.mk -f "$(pwd)/scripts/tb_build.mk" -j "$jobs" >> "$out/build.log" 2>&1 \
  || { tail -30 "$out/build.log"; exit 1; }

# every test of the list, coverage written even when a test fails
cat dv/tests.list dv/tests_*.list | grep -v '^\s*#' | awk 'NF >= 2 {print $1, $2}' \
  | xargs -P "$jobs" -n 2 sh -c 'timeout 900 "$0/obj/phc_tb" +TEST="$1" +SEED="$2" \
      +verilator+rand+reset+2 +verilator+seed+"$2" +verilator+coverage+file+"$0/runs/$1_$2.dat" \
      > "$0/runs/$1_$2.log" 2>&1; echo "$1 $2 rc=$?"' "$out" > "$out/runs.txt"
echo "$(grep -c 'rc=0$' "$out/runs.txt") of $(wc -l < "$out/runs.txt") tests exited 0"

verilator_coverage --write "$out/merged.dat" "$out"/runs/*.dat || exit 1

verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" || exit 1

# lines from the lcov records, branches from the if, else and case points of the data file
awk -F"'" 'FNR == 1 { pass++ }
pass == 1 && /^SF:/ { file = substr($0, 4); keep = (file ~ /^rtl\//) }
pass == 1 && keep && /^DA:/ { split(substr($0, 4), da, ","); lines[file]++; if (da[2] > 0) lines_hit[file]++ }
pass == 2 && /^C / {
  n = split($2, key, "\001"); file = ""; kind = ""
  for (i = 1; i <= n; i++) {
    split(key[i], kv, "\002")
    if (kv[1] == "f") file = kv[2]; else if (kv[1] == "o") kind = kv[2]
  }
  if (file !~ /^rtl\// || kind !~ /^(if|else|elsif|case)$/) next
  branches[file]++; if ($3 + 0 > 0) branches_hit[file]++
}
END {
  for (f in lines) { lt += lines[f]; lh += lines_hit[f]; bt += branches[f]; bh += branches_hit[f] }
  printf "line coverage %.1f%% (%d of %d)\n", 100 * lh / lt, lh, lt
  printf "branch coverage %.1f%% (%d of %d)\n", 100 * bh / (bt ? bt : 1), bh, bt
  print "least covered files (line %, branch %):"
  for (f in lines)
    printf "%6.1f %6.1f  %s\n", 100 * lines_hit[f] / lines[f], \
      branches[f] ? 100 * branches_hit[f] / branches[f] : 100, f | "sort -n | head -5"
}' "$out/merged.info" "$out/merged.dat"
