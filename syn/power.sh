#!/usr/bin/env bash
# Power of a synthesized netlist with activity from the top-level testbench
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

# Take the activity of a unit netlist from its instance in the top level
scope=tb_top/u_dut
part_prefix=
if [[ $design != snp_top ]]; then
  part_prefix=u_${design#snp_}
  scope=$scope/$part_prefix
  grep -q "^ *$design $part_prefix (" rtl/snp_top.v || { echo "power: no instance $part_prefix of $design in snp_top"; exit 1; }
fi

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
    # One 20 ms period from slot 3, with DRX sleep around the SSB job of slot 21
    case_file=dv/tests/cases/power_ssb.json
    plusargs=(+test=search +seed=41 +power_writes=0c0=0000066c,0c4=00000000,0bc=00001000,0b8=00000001
      +power_reads=0cc,0a4)
    window_start=24064
    window_cycles=1536000
    ;;
  *) echo "power: unknown schedule $schedule (full or ssb)"; exit 1 ;;
esac
# Run the schedule of a unit in a folder of its own, because its record differs
out=$work
if [[ $design != snp_top ]]; then
  out=$work/$design
  work=$out
fi
mkdir -p "$out"
rm -f "$out"/power.txt "$out"/summary.txt "$out"/propagated/power.txt

# Ask the flow for the typical libraries, in a folder of this tree when the netlist is elsewhere
flow_home=$syn_work/$design
if [[ -n ${NETLIST:-} ]]; then
  netlist=$(realpath -m "$NETLIST")
  flow_home=$PWD/build/power/flow
fi
flow_variable() {
  make -s --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk" \
    DESIGN="$design" WORK_HOME="$flow_home" "print-$1" | sed -n "s/^$1: //p"
}
netlist=${netlist:-$(flow_variable RESULTS_DIR)/1_2_yosys.v}
TYP_LIB_FILES=$(flow_variable TYP_LIB_FILES)
TECH_LEF=$(flow_variable TECH_LEF)
SC_LEF=$(flow_variable SC_LEF)
ADDITIONAL_LEFS=$(flow_variable ADDITIONAL_LEFS)
[[ -n $TYP_LIB_FILES && -n $TECH_LEF && -n $SC_LEF ]] || { echo "power: the flow gave no typical libraries or LEF files"; exit 1; }
[[ -f $netlist ]] || { echo "power: no netlist at $netlist (run make synth DESIGN=$design or set NETLIST)"; exit 1; }

# Check that the netlist comes from the RTL simulated here
netlist_commit=${NETLIST_COMMIT:-$(git -C "$(dirname "$netlist")" log -1 --format=%h -- :/rtl 2>/dev/null || true)}
[[ -n $netlist_commit ]] || { echo "power: cannot tell the RTL commit of $netlist (set NETLIST_COMMIT)"; exit 1; }
git diff --quiet "$netlist_commit" -- rtl || { echo "power: the RTL here differs from commit $netlist_commit of the netlist"; exit 1; }
echo "power: netlist $netlist from RTL commit $netlist_commit"

# Build the traced testbench and run the schedule, unless the same run is complete
python3 syn/power.py build --build-dir "$PWD/build/power/tb_top"
run=(build/power/tb_top/sim +verilator+rand+reset+2 +verilator+seed+12345 +max_cycles=2500000
  +case=$case_file "${plusargs[@]}" +root=$PWD +stim_out=$work/stim
  +power_dump=$work/activity.saif +power_start=$window_start +power_cycles=$window_cycles)
# Record the ports of a unit in the same run, for its netlist replay
record=$out/ports.txt
[[ $design == snp_top ]] || run+=(+gl_unit=${design#snp_} +gl_unit_record=$record)
if [[ -f $work/activity.saif && $(head -1 "$work/sim.log" 2>/dev/null) == "${run[*]}" &&
  $work/sim.log -nt build/power/tb_top/sim && $work/sim.log -nt $case_file ]] &&
  grep -q "power: window closes" "$work/sim.log" &&
  { [[ $design == snp_top ]] || tail -1 "$record" 2>/dev/null | grep -q "^# end"; }; then
  echo "power: the simulation of $case_file is up to date"
else
  rm -f "$work/activity.saif"
  echo "power: simulating $case_file, window of $window_cycles cycles from sample $window_start"
  echo "${run[*]}" > "$work/sim.log"
  "${run[@]}" >> "$work/sim.log" 2>&1 || { tail -20 "$work/sim.log"; echo "power: simulation failed"; exit 1; }
fi
if grep -q -e "ERROR" -e "%Error" -e "TEST FAILED" "$work/sim.log"; then
  grep -m 5 -e "ERROR" -e "%Error" -e "TEST FAILED" "$work/sim.log"
  echo "power: the simulation reported errors"
  exit 1
fi
grep "power: window" "$work/sim.log"

# Name the activity of every RTL signal bit
python3 syn/power.py activity --saif "$work/activity.saif" --log "$work/sim.log" --scope $scope \
  --out "$out/activity.txt" --ports-saif "$out/ports.saif" --window "$out/window.txt"

# Replay a unit netlist with the recorded ports, and name the activity of its nets
replay_args=()
if [[ $design != snp_top ]]; then
  bash syn/gl_replay.sh "$design" "$netlist" "$record" "$work/sim.log" "$out/replay"
  python3 syn/power.py activity --saif "$out/replay/netlist.saif" --log "$work/sim.log" \
    --scope tb_gl_unit/u_dut --names "$out/replay/names.txt" --out "$out/netlist_activity.txt" \
    --ports-saif "$out/netlist_ports.saif" --window "$out/window.txt"
  replay_args=(--propagated "$out/propagated/power.txt" --replay "$out/replay/result.txt")
fi

# Annotate and report in OpenROAD, once from each source of activity
slew_cap=${POWER_SLEW_CAP:-0.5}
export TYP_LIB_FILES TECH_LEF SC_LEF ADDITIONAL_LEFS DESIGN=$design NETLIST=$netlist
export SDC_FILE=$PWD/syn/constraint.sdc POWER_SLEW_CAP=$slew_cap
measure() {
  local mode=$1 folder=$2
  mkdir -p "$folder"
  echo "power: reading $netlist at the typical corner, $mode activity"
  POWER_MODE=$mode POWER_DIR=$folder ACTIVITY=$3 PORTS_SAIF=$4 SAIF_SCOPE=$5 \
    openroad -no_init -exit syn/power.tcl > "$folder/sta.log" 2>&1 || {
    tail -20 "$folder/sta.log"
    echo "power: OpenROAD failed"
    exit 1
  }
  grep "^power:" "$folder/sta.log" || true
}
if [[ $design == snp_top ]]; then
  measure rtl "$out" "$out/activity.txt" "$out/ports.saif" $scope
else
  measure rtl "$out/propagated" "$out/activity.txt" "$out/ports.saif" $scope
  measure netlist "$out" "$out/netlist_activity.txt" "$out/netlist_ports.saif" tb_gl_unit/u_dut
fi

# Compare with the budget
python3 syn/power.py report --dir "$out" --schedule "$schedule" --netlist "$netlist" \
  --commit "$netlist_commit" --liberty $TYP_LIB_FILES --reference "${out/\/ssb/\/full}/summary.txt" \
  --part-prefix "$part_prefix" --slew-cap "$slew_cap" "${replay_args[@]}"
