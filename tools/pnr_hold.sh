#!/bin/bash
# ============================================================================
# pnr_hold.sh : layout up to the clock tree and its hold report
# ============================================================================

# Usage: tools/pnr_hold.sh NETLIST WORK [THREADS]
# NETLIST is the synthesized netlist of make pnr and WORK an empty folder.
# The flow stops after clock tree synthesis and keeps the snapshot taken
# before hold repair. syn/layout_hold_report.tcl then reports both steps.

set -euo pipefail

if [ $# -lt 2 ]; then
  echo "usage: tools/pnr_hold.sh NETLIST WORK [THREADS]" >&2
  exit 2
fi

here=$(cd "$(dirname "$0")" && pwd)
syn=$(cd "$here/../syn" && pwd)
netlist=$(cd "$(dirname "$1")" && pwd)/$(basename "$1")
mkdir -p "$2"
work=$(cd "$2" && pwd)
threads=${3:-2}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
results=$work/results/asap7/cghn/base
reports=$work/reports/asap7/cghn/base

# The flow takes the netlist as it is and starts at floorplan.
mkdir -p "$results"
cp "$netlist" "$results/1_2_yosys.v"
cp "$syn/cghn.sdc" "$results/1_2_yosys.sdc"

flow() {
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f "$flow_home/Makefile" \
    WORK_HOME="$work" OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$threads" \
    DESIGN_CONFIG="$syn/config.mk" CGHN_NETLIST="$netlist" CGHN_SYN="$syn" \
    -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" "$@"
}

echo "pnr_hold: layout to the clock tree, log in $work/flow.log"
flow CTS_SNAPSHOTS=1 cts > "$work/flow.log" 2>&1 \
  || { tail -n 40 "$work/flow.log"; exit 1; }

status=0
for stage in 4_1_pre_repair_hold_setup 4_cts; do
  echo "pnr_hold: hold report of $stage, log in $work/$stage.hold.log"
  rm -f "$reports/$stage.hold.txt"
  flow CGHN_HOLD_STAGE=$stage CGHN_HOLD_REPORT="$reports/$stage.hold.txt" \
    RUN_SCRIPT="$syn/layout_hold_report.tcl" RUN_LOG_NAME_STEM=$stage.hold run \
    > "$work/$stage.hold.log" 2>&1 || true
  if [ -s "$reports/$stage.hold.txt" ]; then
    cp "$reports/$stage.hold.txt" "$work/$stage.hold.txt"
    cat "$work/$stage.hold.txt"
  else
    tail -n 40 "$work/$stage.hold.log"
    echo "pnr_hold: FAILED, no report of $stage"
    status=1
  fi
done

# The repair's own lines on the buffers it added
grep -E -i 'hold (buffer|repair)|inserted [0-9]+ hold' "$work/flow.log" \
  > "$work/repair_lines.txt" || true
cat "$work/repair_lines.txt"
exit $status
