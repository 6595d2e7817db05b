#!/usr/bin/env bash
# Power of the synthesized top level with activity from simulation
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

design=${DESIGN:-snp_top}
schedule=${1:-full}
syn_work=$(realpath -m "${SYN_WORK:-build/syn}")
work=$(realpath -m build/power/$schedule)
for tool in verilator openroad make python3 git; do
  command -v "$tool" >/dev/null || { echo "power: $tool not found"; exit 1; }
done
[[ -n ${FLOW_HOME:-} ]] || { echo "power: FLOW_HOME is not set"; exit 1; }
[[ $design == snp_top ]] || { echo "power: the activity comes from the top-level testbench, so DESIGN must be snp_top"; exit 1; }

# Select the schedule. A sample is ten cycles, a slot 7,680 samples.
case $schedule in
  full)
    # One slot from the first sample of slot 1
    case_file=dv/tests/cases/power_full.json
    plusargs=(+test=case +ready=quarter +seed=40)
    window_start=8704
    window_cycles=76800
    ;;
  ssb)
    # One 20 ms period from slot 3, which holds the SSB job of slot 21 and
    # the sleep around it. The wake lead is 1,644 samples (three symbols) for
    # snp_fe and zero for the other units, and the block sleeps when the next
    # dispatch is more than 4,096 samples away. DRX_SLEPT and MEAS_STATUS are
    # read around the window.
    case_file=dv/tests/cases/power_ssb.json
    plusargs=(+test=search +seed=41 +power_writes=0c0=0000066c,0c4=00000000,0bc=00001000,0b8=00000001
      +power_reads=0cc,0a4)
    window_start=24064
    window_cycles=1536000
    ;;
  *) echo "power: unknown schedule $schedule (full or ssb)"; exit 1 ;;
esac
mkdir -p "$work"
rm -f "$work"/*.txt "$work"/*.tcl "$work"/power.rpt "$work"/ports.saif build/power/summary.txt

# Ask the flow for the typical libraries and the views of the macros, in a
# folder of this tree, so that a netlist elsewhere is only read
flow=(make -s --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk"
  DESIGN="$design" WORK_HOME="$syn_work/$design")
flow_variable() {
  "${flow[@]}" "print-$1" | sed -n "s/^$1: //p"
}
if [[ -n ${NETLIST:-} ]]; then
  netlist=$(realpath -m "$NETLIST")
  flow=(make -s --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk"
    DESIGN="$design" WORK_HOME="$PWD/build/power/flow")
else
  results=$(flow_variable RESULTS_DIR)
  [[ -n $results ]] || { echo "power: the flow gave no result folder for $design"; exit 1; }
  netlist=$results/1_2_yosys.v
fi
TYP_LIB_FILES=$(flow_variable TYP_LIB_FILES)
TECH_LEF=$(flow_variable TECH_LEF)
SC_LEF=$(flow_variable SC_LEF)
ADDITIONAL_LEFS=$(flow_variable ADDITIONAL_LEFS)
[[ -n $TYP_LIB_FILES && -n $TECH_LEF && -n $SC_LEF ]] || { echo "power: the flow gave no typical libraries or LEF files for $design"; exit 1; }
[[ -f $netlist ]] || { echo "power: no netlist at $netlist (run make synth DESIGN=$design or set NETLIST)"; exit 1; }

# The netlist must come from the RTL that is simulated here
netlist_commit=${NETLIST_COMMIT:-$(git -C "$(dirname "$netlist")" rev-parse --short HEAD 2>/dev/null || true)}
[[ -n $netlist_commit ]] || { echo "power: cannot tell the RTL commit of $netlist (set NETLIST_COMMIT)"; exit 1; }
git diff --quiet "$netlist_commit" -- rtl || { echo "power: the RTL here differs from commit $netlist_commit of the netlist"; exit 1; }
tree_commit=$(git rev-parse --short HEAD)
echo "power: netlist $netlist from RTL commit $netlist_commit, testbench at $tree_commit"

# Build the traced testbench
python3 syn/power.py build --build-dir "$PWD/build/power/tb_top"

# Run the schedule, unless the same run is already complete
run=(build/power/tb_top/sim +verilator+rand+reset+2 +verilator+seed+12345 +max_cycles=2500000
  +case=$case_file "${plusargs[@]}" +root=$PWD +stim_out=$work/stim
  +power_dump=$work/activity.saif +power_start=$window_start +power_cycles=$window_cycles)
if [[ -f $work/sim.log && -f $work/activity.saif && $(head -1 "$work/sim.log") == "${run[*]}" &&
  $work/sim.log -nt build/power/tb_top/sim && $work/sim.log -nt $case_file ]] &&
  grep -q "power: window closes" "$work/sim.log"; then
  echo "power: the simulation of $case_file is up to date"
else
  rm -f "$work/activity.saif"
  echo "power: simulating $case_file, window of $window_cycles cycles from sample $window_start"
  echo "${run[*]}" > "$work/sim.log"
  "${run[@]}" >> "$work/sim.log" 2>&1 || { tail -20 "$work/sim.log"; echo "power: simulation failed"; exit 1; }
fi
if grep -q -e "ERROR" -e "%Error" -e "TEST FAILED" "$work/sim.log"; then
  grep -m 5 -e "ERROR" -e "%Error" -e "TEST FAILED" "$work/sim.log"
  if grep -q "power: write .* returned pslverr" "$work/sim.log"; then
    echo "power: the design refused a register write of the $schedule schedule, so it has no such feature yet"
  fi
  echo "power: the simulation reported errors"
  exit 1
fi
grep -q "power: window closes" "$work/sim.log" || { tail -20 "$work/sim.log"; echo "power: the run ended before the window closed"; exit 1; }
grep "power: window" "$work/sim.log"

# Map the simulated activity to the netlist
python3 syn/power.py activity --saif "$work/activity.saif" --log "$work/sim.log" \
  --netlist "$netlist" --liberty $TYP_LIB_FILES \
  --out "$work/activity.tcl" --stats "$work/activity_stats.txt" --ports-saif "$work/ports.saif"

# Report power in OpenROAD, before and after removing the synthesis buffers
echo "power: reading $netlist at the typical corner"
export TYP_LIB_FILES TECH_LEF SC_LEF ADDITIONAL_LEFS DESIGN=$design NETLIST=$netlist SDC_FILE=$PWD/syn/constraint.sdc
export POWER_DIR=$work POWER_REPORT=$work/power_report.txt ACTIVITY_TCL=$work/activity.tcl
export SAIF=$work/ports.saif SAIF_SCOPE=tb_top/u_dut POWER_SLEW_CAP=${POWER_SLEW_CAP:-0.5}
openroad -no_init -exit syn/power.tcl > "$work/sta.log" 2>&1 || { tail -20 "$work/sta.log"; echo "power: OpenROAD failed"; exit 1; }
grep "^power:" "$work/sta.log" || true

# Charge the power to units and register groups, and estimate the clock tree
python3 syn/power.py breakdown --dir "$work" --netlist "$netlist" --liberty $TYP_LIB_FILES \
  || { echo "power: breakdown failed"; exit 1; }

status=0
python3 syn/power.py summary --dir "$work" --schedule "$schedule" --case "$case_file" \
  --netlist "$netlist" --commit "$netlist_commit" --reference build/power/full/summary.txt --slew-cap "$POWER_SLEW_CAP" \
  > "$work/summary.txt" || status=$?
cp "$work/summary.txt" build/power/summary.txt
cat build/power/summary.txt
[[ $status -eq 0 ]] || echo "power: summary check failed"
exit $status
