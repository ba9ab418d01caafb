#!/usr/bin/env bash
# layout of the named units with the stock flow, one after the other, then the summary of every run
set -uo pipefail
out=$(realpath -m "$1")
shift
root=$(pwd)
mkdir -p "$out"
files=$(scripts/flatten_f.sh syn/asap7/asap7.f | sed "s|^|$root/|")
export PHC_ROOT=$root
export PHC_QUEUE_DIR=$out
export TMPDIR=/tmp
cores=${NUM_CORES:-$(nproc)}
export YOSYS_MAX_THREADS=$cores
# the unit list of make pnr must not reach the flow's own make
unset MAKEFLAGS MAKEOVERRIDES MFLAGS MAKELEVEL
status=0

# The slang frontend takes a liberty pin as it stands, so a queue abstract that is older than its RTL
# would not be noticed in the scheduler's synthesis. Every pin must match a port of the elaborated queue.
check_abstracts() {
  local queue base result=0
  for queue in phc_sch_rq phc_sch_wq; do
    base=$out/$queue/results/asap7/$queue/base/$queue
    if ! yosys -q -p "read_verilog -Irtl/include rtl/sch/phc_sch_queue.v rtl/sch/$queue.v; \
      hierarchy -top $queue; tee -q -o $1/$queue.ports portlist $queue" > "$1/$queue.yosys.log" 2>&1; then
      echo "$queue: elaboration failed, see $1/$queue.yosys.log"
      result=1
    elif ! python3 scripts/check_abstract.py "$queue" "$1/$queue.ports" "${base}_WC.lib" \
      "${base}_BC.lib"; then
      result=1
    fi
  done
  return $result
}

for unit in "$@"; do
  work=$out/$unit
  rm -rf "$work"
  mkdir -p "$work"
  target=finish
  unit_files=$files
  case $unit in
    phc_sch_rq | phc_sch_wq) target="finish generate_abstract" ;;
    # the queues are cells of the abstracts that their own runs left in $out
    phc_sch) unit_files=$(grep -Ev '/rtl/sch/phc_sch_(rq|wq|queue)\.v$' <<< "$files") ;;
  esac
  if [ "$unit" = phc_sch ] && ! check_abstracts "$work" | tee "$work/abstracts.log"; then
    echo "$(date '+%F %T') $unit not started, a queue abstract is missing or differs from its RTL," \
      "see $work/abstracts.log" >> "$out/runs.log"
    status=1
    continue
  fi
  start=$(date +%s)
  echo "$(date '+%F %T') $unit started" >> "$out/runs.log"
  if PHC_UNIT=$unit PHC_FILES=$(tr '\n' ' ' <<< "$unit_files") \
    make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/asap7/config.mk" WORK_HOME="$work" \
    FLOW_VARIANT=base NUM_CORES="$cores" $target > "$work/flow.log" 2>&1; then
    result="flow finished"
  else
    result="flow failed, see $work/flow.log"
  fi
  echo "$(date '+%F %T') $unit $result after $(( ($(date +%s) - start) / 60 )) min" >> "$out/runs.log"
done

python3 scripts/pnr_report.py "$out" "$@" || status=1
exit $status
