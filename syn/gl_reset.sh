#!/usr/bin/env bash
# Gate-level reset check in Icarus
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

design=${DESIGN:-snp_top}
unit=${design#snp_}
syn_work=$(realpath -m "${SYN_WORK:-build/syn}")
netlist=$(realpath -m "${NETLIST:-$syn_work/$design/results/ihp-sg13g2/$design/base/1_2_yosys.v}")
work=$(realpath -m "${GL_WORK:-build/gl/$design}")
cycles=${GL_CYCLES:-1000}
compile_limit=${GL_COMPILE_LIMIT:-5400}
run_limit=${GL_RUN_LIMIT:-5400}
memory_limit_mb=${GL_MEMORY_LIMIT_MB:-8000}
bench=dv/tb/gl/tb_gl_$unit.v

fail() {
  echo "gl reset: FAIL, $*"
  exit 1
}

# Check the tools, the bench, the netlist and the PDK models
for tool in iverilog vvp timeout /usr/bin/time; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done
[[ -f $bench ]] || fail "no gate-level bench $bench for $design"
[[ -f $netlist ]] || fail "no netlist at $netlist (run make synth DESIGN=$design or set NETLIST)"
[[ -n ${PDK_ROOT:-} ]] || fail "PDK_ROOT is not set"
cells=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
srams=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
models=("$cells/sg13g2_stdcell.v" "$cells/sg13g2_udp.v")
macros=$(grep -o 'RM_IHPSG13_[0-9A-Za-z_]*' "$netlist" | sort -u || true)
if [[ -n $macros ]]; then
  models+=("$srams/RM_IHPSG13_1P_core_behavioral_bm_bist.v" "$srams/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v")
  for macro in $macros; do
    models+=("$srams/$macro.v")
  done
fi
for model in "${models[@]}"; do
  [[ -f $model ]] || fail "no cell or macro model $model"
done
mkdir -p "$work"
rm -f "$work"/*.log "$work"/*.time "$work"/sim.vvp "$work"/summary.txt

netlist_commit=${NETLIST_COMMIT:-$(git -C "$(dirname "$netlist")" rev-parse --short HEAD 2>/dev/null || echo unknown)}
echo "gl reset: $design, netlist $netlist (RTL commit $netlist_commit)"
echo "gl reset: $(grep -c 'sg13g2_' "$netlist") cell instances, $(wc -w <<<"$macros") macro types"

# List a process and its descendants
tree_pids() {
  local child
  echo "$1"
  for child in $(pgrep -P "$1" || true); do
    tree_pids "$child"
  done
}

# Run one step under a time and memory limit, echoing its progress lines
run_limited() {
  local step=$1 limit=$2
  shift 2
  /usr/bin/time -v -o "$work/$step.time" timeout "$limit" "$@" >"$work/$step.log" 2>&1 &
  local time_pid=$! shown=0 lines rss pids
  while kill -0 "$time_pid" 2>/dev/null; do
    sleep 2
    pids=$(tree_pids "$time_pid" | tr '\n' ',' | sed 's/,$//')
    rss=$(ps -o rss= -p "$pids" 2>/dev/null | awk '{sum += $1} END {print sum + 0}')
    if ((rss > memory_limit_mb * 1024)); then
      echo "gl reset: $step passed $memory_limit_mb MB, stopping it"
      for pid in ${pids//,/ }; do
        [[ $pid == "$time_pid" ]] || kill "$pid" 2>/dev/null || true
      done
    fi
    lines=$(wc -l <"$work/$step.log")
    if ((lines > shown)); then
      sed -n "$((shown + 1)),${lines}p" "$work/$step.log" | grep -E '^(gl reset|FAIL)' || true
      shown=$lines
    fi
  done
  local code=0
  wait "$time_pid" || code=$?
  sed -n "$((shown + 1)),\$p" "$work/$step.log" | grep -E '^(gl reset|FAIL)' || true
  local seconds peak
  seconds=$(sed -n 's/.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' "$work/$step.time")
  peak=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$work/$step.time")
  echo "gl reset: $step took $seconds, peak $((${peak:-0} / 1024)) MB, exit $code" | tee -a "$work/summary.txt"
  return "$code"
}

# Compile the bench, the netlist and the models
compile=(iverilog -g2005 -DFUNCTIONAL -I dv/tb/gl -s "tb_gl_$unit" -o "$work/sim.vvp"
  "$bench" "$netlist" "${models[@]}")
echo "gl reset: compiling"
code=0
run_limited compile "$compile_limit" "${compile[@]}" || code=$?
# The cell models give one warning per conditional path without a condition
ignored=$(grep -c 'ifnone with an edge-sensitive path is not supported' "$work/compile.log" || true)
grep -v 'ifnone with an edge-sensitive path is not supported' "$work/compile.log" | head -40 || true
echo "gl reset: $ignored ifnone path warnings of the cell models ignored"
((code == 0)) && [[ -f $work/sim.vvp ]] || fail "compile exited with $code (log $work/compile.log)"

# Run from X
echo "gl reset: running $cycles cycles"
code=0
run_limited run "$run_limit" vvp -n "$work/sim.vvp" "+cycles=$cycles" || code=$?
((code == 0)) || fail "simulation exited with $code (log $work/run.log)"
grep -q '^FAIL' "$work/run.log" && fail "see $work/run.log"
grep -q '^gl reset: PASS' "$work/run.log" || fail "no verdict in $work/run.log"
echo "gl reset: PASS for $design" | tee -a "$work/summary.txt"
