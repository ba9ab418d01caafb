#!/usr/bin/env bash
# line and branch coverage of rtl/ and the test plan's cover points, from the data of the make test runs
set -u
out=${1:?usage: run_coverage.sh <test output folder>}
exclusions=${COVER_EXCLUSIONS:-dv/coverage_exclusions.list}
line_target=90
branch_target=90
[ -f "$exclusions" ] || { echo "missing cover-point exclusion list $exclusions"; exit 1; }
[ -f "$out/results.txt" ] || { echo "no test results in $out, run make test first"; exit 1; }
tests_rc=0

# a failing run ends in $fatal and writes no data, so every passing run must have written its file
for run in $(awk '$1 == "PASS" {print $2 "_" $3}' "$out/results.txt"); do
  [ -f "$out/cov/$run.dat" ] || { echo "passing run $run wrote no coverage data"; tests_rc=1; }
done
echo "$(find "$out/cov" -name '*.dat' | wc -l) coverage data files from $(wc -l < "$out/results.txt") test runs"

verilator_coverage --write "$out/merged.dat" "$out"/cov/*.dat || exit 1

verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" || exit 1

# lines from the lcov records, branches from the if, else and case points of the data file
awk -F"'" -v line_target=$line_target -v branch_target=$branch_target 'FNR == 1 { pass++ }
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
  if (lt == 0 || bt == 0) { print "no line or branch coverage points of rtl/ found"; exit 1 }
  printf "line coverage %.1f%% (%d of %d), target %d%%\n", 100 * lh / lt, lh, lt, line_target
  printf "branch coverage %.1f%% (%d of %d), target %d%%\n", 100 * bh / bt, bh, bt, branch_target
  print "least covered files (line %, branch %):"
  for (f in lines)
    printf "%6.1f %6.1f  %s\n", 100 * lines_hit[f] / lines[f], \
      branches[f] ? 100 * branches_hit[f] / branches[f] : 100, f | "sort -n | head -5"
  close("sort -n | head -5")
  exit (100 * lh < line_target * lt || 100 * bh < branch_target * bt) ? 1 : 0
}' "$out/merged.info" "$out/merged.dat"
code_rc=$?

# cover points: every bin of every covergroup, hit or excluded with a reason
# An excluded bin that a run hits fails as well, because the data contradict its reason.
awk -F"'" 'FNR == 1 { pass++ }
pass == 1 && !/^[ \t]*(#|$)/ {
  name = $0; sub(/[ \t].*/, "", name); reason = $0; sub(/^[^ \t]+[ \t]*/, "", reason)
  if (reason == "") { printf "exclusion without a reason: %s\n", name; bad++ }
  excluded[name] = reason; used[name] = 0
}
pass == 2 && /^C / {
  n = split($2, key, "\001"); type = ""; name = ""; kind = ""
  for (i = 1; i <= n; i++) {
    split(key[i], kv, "\002")
    if (kv[1] == "t") type = kv[2]; else if (kv[1] == "h") name = kv[2]; else if (kv[1] == "bin_type") kind = kv[2]
  }
  if (type != "covergroup" || kind != "") next
  count = $3 + 0; total++
  if (name in excluded && count > 0) {
    used[name] = 1; contradicted[name] = count; status = "EXCLUDED BUT HIT, " excluded[name]
  }
  else if (name in excluded) { used[name] = 1; exc++; status = "excluded, " excluded[name] }
  else if (count > 0) { hit++; status = "" }
  else { unhit++; status = "UNHIT" }
  printf "%10d  %s%s\n", count, name, status == "" ? "" : "  (" status ")" | "sort -k2"
}
END {
  close("sort -k2")
  for (name in used) if (!used[name]) { printf "exclusion names no cover point: %s\n", name; bad++ }
  for (name in contradicted) {
    printf "excluded bin hit %d times, so its reason does not hold: %s\n", contradicted[name], name; bad++
  }
  if (total == 0) { print "no cover points found in the coverage data"; exit 1 }
  printf "cover points: %d of %d bins hit, %d excluded, %d unhit\n", hit, total, exc, unhit
  exit (unhit > 0 || bad > 0) ? 1 : 0
}' "$exclusions" "$out/merged.dat" > "$out/cover_points.txt"
cover_rc=$?
grep -v '^ *[0-9]' "$out/cover_points.txt"
grep 'UNHIT' "$out/cover_points.txt"
echo "cover-point report: $out/cover_points.txt"

[ $tests_rc -eq 0 ] && [ $code_rc -eq 0 ] && [ $cover_rc -eq 0 ]
