#!/usr/bin/env bash
# Time a synthesized netlist at both corners
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

design=${1:-snp_top}
work=$PWD/build/syn/$design
for tool in sta make python3; do
  command -v "$tool" >/dev/null || { echo "sta: $tool not found"; exit 1; }
done
[[ -n ${FLOW_HOME:-} ]] || { echo "sta: FLOW_HOME is not set"; exit 1; }

# Ask the flow for its library lists and result folder
flow_variable() {
  make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk" DESIGN="$design" \
    WORK_HOME="$work" "print-$1" | sed -n "s/^$1: //p"
}
SLOW_LIB_FILES=$(flow_variable SLOW_LIB_FILES)
FAST_LIB_FILES=$(flow_variable FAST_LIB_FILES)
results=$(flow_variable RESULTS_DIR)
[[ -n $SLOW_LIB_FILES && -n $FAST_LIB_FILES && -n $results ]] || { echo "sta: the flow gave no libraries for $design"; exit 1; }
export SLOW_LIB_FILES FAST_LIB_FILES DESIGN=$design
export NETLIST=$results/1_2_yosys.v SDC_FILE=$PWD/syn/constraint.sdc STA_DIR=$work
[[ -f $NETLIST ]] || { echo "sta: no netlist at $NETLIST (run make synth DESIGN=$design)"; exit 1; }

echo "sta: timing $design at the slow and fast corners"
sta -no_init -exit syn/sta.tcl > "$work/sta.log" 2>&1 || { tail -20 "$work/sta.log"; echo "sta: OpenSTA failed"; exit 1; }
python3 syn/summary.py "$work/sta.log" "$results/mem.json" | tee "$work/summary.txt"
