#!/usr/bin/env bash
# Time a synthesized or placed design at both corners
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

design=${1:-snp_top}
stage=${2:-synth}
syn_work=$(realpath -m "${SYN_WORK:-build/syn}")
case $stage in
  synth) work=$syn_work/$design ;;
  place | route) work=$syn_work/pnr_${design#snp_} ;;
  *) echo "sta: unknown stage $stage (synth, place or route)"; exit 1 ;;
esac
for tool in sta openroad make python3; do
  command -v "$tool" >/dev/null || { echo "sta: $tool not found"; exit 1; }
done
[[ -n ${FLOW_HOME:-} ]] || { echo "sta: FLOW_HOME is not set"; exit 1; }
flow=(make -s --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk"
  DESIGN="$design" WORK_HOME="$work")

# Ask the flow for its library lists and result folder
flow_variable() {
  "${flow[@]}" "print-$1" | sed -n "s/^$1: //p"
}
SLOW_LIB_FILES=$(flow_variable SLOW_LIB_FILES)
FAST_LIB_FILES=$(flow_variable FAST_LIB_FILES)
results=$(flow_variable RESULTS_DIR)
logs=$(flow_variable LOG_DIR)
[[ -n $SLOW_LIB_FILES && -n $FAST_LIB_FILES && -n $results && -n $logs ]] || { echo "sta: the flow gave no libraries for $design"; exit 1; }
export SLOW_LIB_FILES FAST_LIB_FILES DESIGN=$design STA_DIR=$work
export STA_REPORT=$work/sta_report.txt SDC_FILE=$PWD/syn/constraint.sdc
rm -f "$STA_REPORT"

# Time the netlist in OpenSTA
if [[ $stage == synth ]]; then
  export NETLIST=$results/1_2_yosys.v
  [[ -f $NETLIST ]] || { echo "sta: no netlist at $NETLIST (run make synth DESIGN=$design)"; exit 1; }
  echo "sta: timing the $design netlist at the slow and fast corners"
  sta -no_init -exit syn/sta.tcl > "$work/sta.log" 2>&1 || { tail -20 "$work/sta.log"; echo "sta: OpenSTA failed"; exit 1; }
fi

# Time the placed database in OpenROAD with placement parasitics. The flow's
# run target ends in tee, so a failure shows up as a missing report.
if [[ $stage == place ]]; then
  export PLACED_DB=${PLACED_DB:-3_6_place_repair_timing.odb} PLACED_SDC=3_place.sdc
  [[ -f $results/$PLACED_DB ]] || { echo "sta: no placed design at $results/$PLACED_DB (run make place DESIGN=$design)"; exit 1; }
  echo "sta: timing $PLACED_DB of $design at the slow and fast corners"
  "${flow[@]}" NUM_CORES="${NUM_CORES:-4}" RUN_SCRIPT="$PWD/syn/sta.tcl" RUN_LOG_NAME_STEM=place_sta run \
    > "$work/sta.log" 2>&1 || { tail -20 "$work/sta.log"; echo "sta: OpenROAD failed"; exit 1; }
fi

# Time the routed design with the extracted parasitics of the flow
if [[ $stage == route ]]; then
  export PLACED_DB=6_final.odb PLACED_SDC=6_final.sdc SPEF_FILE=$results/6_final.spef
  for file in "$PLACED_DB" "$PLACED_SDC" 6_final.spef; do
    [[ -f $results/$file ]] || { echo "sta: no $file in $results (run make pnr DESIGN=$design)"; exit 1; }
  done
  echo "sta: timing the routed $design at the slow and fast corners"
  "${flow[@]}" NUM_CORES="${NUM_CORES:-4}" RUN_SCRIPT="$PWD/syn/sta.tcl" RUN_LOG_NAME_STEM=route_sta run \
    > "$work/sta.log" 2>&1 || { tail -20 "$work/sta.log"; echo "sta: OpenROAD failed"; exit 1; }
fi

[[ -s $STA_REPORT ]] || { tail -20 "$work/sta.log"; echo "sta: no timing report from $design"; exit 1; }

# Print the summary, then fail on the checks of this stage
checks=(--stage "$stage")
[[ $stage != route ]] || checks+=(--route-metrics "$logs/5_2_route.json")
python3 syn/summary.py "${checks[@]}" "$STA_REPORT" "$results/mem.json" | tee "$work/summary.txt"
