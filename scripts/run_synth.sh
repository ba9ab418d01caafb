#!/usr/bin/env bash
# full-size synthesis with the stock flow, then timing of the netlist at the slow corner
set -euo pipefail
out=$(realpath -m "$1")
root=$(pwd)
mkdir -p "$out"
export PHC_ROOT=$root
export PHC_FILES="$(scripts/flatten_f.sh syn/asap7/asap7.f | sed "s|^|$root/|" | tr '\n' ' ')"
export TMPDIR=/tmp
cores=${NUM_CORES:-$(nproc)}
export YOSYS_MAX_THREADS=$cores
cd "$out"
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/asap7/config.mk" WORK_HOME="$out" \
  FLOW_VARIANT=base NUM_CORES="$cores" synth > "$out/synth.log" 2>&1 || { tail -30 "$out/synth.log"; exit 1; }
netlist=$(find "$out/results" -name 1_synth.v -o -name 1_2_yosys.v | head -1)
[ -n "$netlist" ] || { echo "no synthesized netlist"; exit 1; }
PHC_NETLIST=$netlist PHC_SDC=$root/syn/asap7/constraints.sdc PHC_OUT=$out \
  openroad -no_init -exit "$root/syn/asap7/timing.tcl" > "$out/timing.rpt" 2>&1 || { tail -30 "$out/timing.rpt"; exit 1; }
python3 "$root/scripts/synth_units.py" "$(find "$out/reports" -name synth_stat.txt | head -1)"
grep -A2 -E '^worst slack' "$out/timing.rpt"
cat "$out/timing_summary.txt" "$out/timing_named.txt"
