#!/usr/bin/env bash
# reset from X of the synthesized netlist in Icarus, with the PDK's own cell models
set -euo pipefail
synth=$(realpath -m "$1") out=$(realpath -m "$2")
netlist=$(find "$synth/results" -name 1_synth.v -o -name 1_2_yosys.v 2>/dev/null | sort | tail -1)
[ -n "$netlist" ] || { echo "no synthesized netlist under $synth, run make synth first"; exit 1; }
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=$(ls "$cells"/asap7sc7p5t_*RVT*.v "$cells"/empty.v)
mkdir -p "$out"

# Icarus reports the conditional timing paths of the sequential cells as unsupported and ignores them,
# which leaves the functional models intact.
iverilog -g2012 -o "$out/phc_gate_x.vvp" -s phc_gate_x_tb dv/gate/phc_gate_x_tb.sv "$netlist" \
  syn/asap7/sim/fakeregfile_64x64.v $models > "$out/iverilog.log" 2>&1 || { grep -v 'sorry: ifnone' "$out/iverilog.log" | tail -20; exit 1; }
start=$(date +%s)
vvp -n "$out/phc_gate_x.vvp" > "$out/gate_x.log" 2>&1 || true
grep -E '^(known|UNKNOWN|gate-x)' "$out/gate_x.log" || tail -20 "$out/gate_x.log"
echo "netlist $netlist, ran in $(($(date +%s) - start)) s"
grep -q '^gate-x PASS' "$out/gate_x.log"
