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
# the unit list of make pnr must not reach the flow's own make
unset MAKEFLAGS MAKEOVERRIDES MFLAGS MAKELEVEL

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
  start=$(date +%s)
  echo "$(date '+%F %T') $unit started" >> "$out/runs.log"
  if PHC_UNIT=$unit PHC_FILES=$(tr '\n' ' ' <<< "$unit_files") \
    make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/asap7/config.mk" WORK_HOME="$work" \
    FLOW_VARIANT=base NUM_CORES="${NUM_CORES:-4}" $target > "$work/flow.log" 2>&1; then
    result="flow finished"
  else
    result="flow failed, see $work/flow.log"
  fi
  echo "$(date '+%F %T') $unit $result after $(( ($(date +%s) - start) / 60 )) min" >> "$out/runs.log"
done

python3 scripts/pnr_report.py "$out" "$@"
