#!/usr/bin/env bash
# one top-level test on the synthesized netlist, cell functions read from the liberty files of synthesis
set -euo pipefail
synth=$(realpath -m "$1") out=$(realpath -m "$2") test=$3 seed=$4 jobs=$5
root=$(pwd)
export TMPDIR=/tmp
netlist=$(find "$synth/results" -name 1_synth.v -o -name 1_2_yosys.v 2>/dev/null | sort | tail -1)
[ -n "$netlist" ] || { echo "no synthesized netlist under $synth, run make synth first"; exit 1; }
mkdir -p "$out"
cd "$out"
build_start=$(date +%s)

# the standard-cell libraries exactly as the flow lists them, the macro's own model instead of its liberty
libs=$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/asap7/config.mk" WORK_HOME="$out" \
  FLOW_VARIANT=base print-LIB_FILES | sed -n 's/^LIB_FILES: *//p')
reads=""
for lib in $libs; do
  case "$(basename "$lib")" in
    fakeregfile_*) ;;
    *) reads+="read_liberty -ignore_miss_func $lib; " ;;
  esac
done
[ -n "$reads" ] || { echo "the flow listed no liberty files"; exit 1; }

# flatten inlines the cells, and the units that synthesis kept apart stay modules
yosys -q -l yosys.log -p "$reads read_verilog -lib $root/syn/asap7/sim/fakeregfile_64x64.v;
  read_verilog $netlist; hierarchy -check -top phc_top; flatten; check -assert;
  write_verilog -noattr phc_top_gate.v" || { tail -20 yosys.log; exit 1; }

# the bound checkers name RTL modules, so the gate build leaves them out
# -fno-dedup: the gate pass's duplicate-logic search is two thirds of the conversion and merges nothing here
cd "$root"
verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style -fno-dedup -Irtl/include \
  +define+PHC_GATE \
  "$out/phc_top_gate.v" syn/asap7/sim/fakeregfile_64x64.v -f dv/tb/dev.f -f dv/tb/tb.f -f dv/tb/regs_dpi.f \
  --top-module phc_tb_top -Mdir "$out/obj" -o phc_tb > "$out/build.log" 2>&1 || { tail -30 "$out/build.log"; exit 1; }
# The netlist's 280 MB of C++ is compiled without optimisation, which takes a fraction of the
# optimised build time and leaves a short test fast enough.
make -C "$out/obj" -f Vphc_tb_top.mk -f "$root/scripts/tb_build.mk" -j "$jobs" OPT_FAST=-O0 OPT_SLOW=-O0 \
  OPT_GLOBAL=-O0 >> "$out/build.log" 2>&1 \
  || { tail -30 "$out/build.log"; exit 1; }
echo "gate-level build took $(($(date +%s) - build_start)) s"

log=$out/${test}_${seed}.log
start=$(date +%s)
# the netlist keeps the reset value of INIT.RESET_HOLD whatever the test
"$out/obj/phc_tb" +TEST="$test" +SEED="$seed" +FULL_RESET_HOLD +verilator+rand+reset+2 +verilator+seed+"$seed" \
  > "$log" 2>&1 || true
tail -3 "$log"
echo "gate-level $test seed $seed ran in $(($(date +%s) - start)) s"
grep -qE '^[1-9][0-9]* passed, 0 failed' "$log"
