#!/usr/bin/env bash
# Power of the synthesized top level with activity from simulation
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

design=${DESIGN:-snp_top}
schedule=${1:-full}
syn_work=$(realpath -m "${SYN_WORK:-build/syn}")
work=$(realpath -m build/power/$schedule)
for tool in verilator sta make python3; do
  command -v "$tool" >/dev/null || { echo "power: $tool not found"; exit 1; }
done
[[ -n ${FLOW_HOME:-} ]] || { echo "power: FLOW_HOME is not set"; exit 1; }
[[ $design == snp_top ]] || { echo "power: the activity comes from the top-level testbench, so DESIGN must be snp_top"; exit 1; }

# Select the schedule. The window starts on the first sample of slot 1 and
# lasts one slot, 7,680 samples at one strobe in ten cycles.
case $schedule in
  full)
    case_file=dv/tests/cases/power_full.json
    plusargs=(+ready=quarter +seed=40)
    window_start=8704
    window_cycles=76800
    ;;
  ssb)
    echo "power: the SSB-measurement-only schedule needs SSB jobs and DRX sleep, which the design does not have yet"
    exit 1
    ;;
  *) echo "power: unknown schedule $schedule (full or ssb)"; exit 1 ;;
esac
mkdir -p "$work"
rm -f "$work"/*.txt "$work"/*.saif "$work"/*.tcl "$work"/power.rpt build/power/summary.txt

# Ask the flow for the typical libraries and the netlist
flow=(make -s --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk"
  DESIGN="$design" WORK_HOME="$syn_work/$design")
flow_variable() {
  "${flow[@]}" "print-$1" | sed -n "s/^$1: //p"
}
TYP_LIB_FILES=$(flow_variable TYP_LIB_FILES)
results=$(flow_variable RESULTS_DIR)
[[ -n $TYP_LIB_FILES && -n $results ]] || { echo "power: the flow gave no typical libraries for $design"; exit 1; }
netlist=$results/1_2_yosys.v
[[ -f $netlist ]] || { echo "power: no netlist at $netlist (run make synth DESIGN=$design)"; exit 1; }

# Build and run the traced testbench
python3 syn/power.py build --build-dir "$PWD/build/power/tb_top"
echo "power: simulating $case_file, window of $window_cycles cycles from sample $window_start"
run=(build/power/tb_top/sim +verilator+rand+reset+2 +verilator+seed+12345 +max_cycles=600000
  +test=case +case=$case_file "${plusargs[@]}" +root=$PWD +stim_out=$work/stim
  +power_dump=$work/activity.saif +power_start=$window_start +power_cycles=$window_cycles)
echo "${run[*]}" > "$work/sim.log"
"${run[@]}" >> "$work/sim.log" 2>&1 || { tail -20 "$work/sim.log"; echo "power: simulation failed"; exit 1; }
grep -q "power: window closes" "$work/sim.log" || { tail -20 "$work/sim.log"; echo "power: the run ended before the window closed"; exit 1; }
if grep -q -e "ERROR" -e "%Error" "$work/sim.log"; then
  grep -m 5 -e "ERROR" -e "%Error" "$work/sim.log"
  echo "power: the simulation reported errors"
  exit 1
fi
grep "power: window" "$work/sim.log"

# Map the simulated activity to the netlist
python3 syn/power.py activity --saif "$work/activity.saif" --log "$work/sim.log" \
  --netlist "$netlist" --liberty $TYP_LIB_FILES \
  --out "$work/activity.tcl" --stats "$work/activity_stats.txt" --ports-saif "$work/ports.saif"

# Report power in OpenSTA
echo "power: reading $netlist at the typical corner"
export TYP_LIB_FILES DESIGN=$design NETLIST=$netlist SDC_FILE=$PWD/syn/constraint.sdc
export POWER_DIR=$work POWER_REPORT=$work/power_report.txt ACTIVITY_TCL=$work/activity.tcl
export SAIF=$work/ports.saif SAIF_SCOPE=tb_top/u_dut
sta -no_init -exit syn/power.tcl > "$work/sta.log" 2>&1 || { tail -20 "$work/sta.log"; echo "power: OpenSTA failed"; exit 1; }
status=0
python3 syn/power.py summary --dir "$work" --schedule "$schedule" --case "$case_file" \
  --netlist "$netlist" > "$work/summary.txt" || status=$?
cp "$work/summary.txt" build/power/summary.txt
cat build/power/summary.txt
[[ $status -eq 0 ]] || echo "power: summary check failed"
exit $status
