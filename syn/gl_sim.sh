#!/usr/bin/env bash
# Gate-level simulation in Icarus
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

design=${DESIGN:-snp_top}
unit=${design#snp_}
syn_work=$(realpath -m "${SYN_WORK:-build/syn}")
netlist=$(realpath -m "${NETLIST:-$syn_work/$design/results/ihp-sg13g2/$design/base/1_2_yosys.v}")
work=$(realpath -m "${GL_WORK:-build/gl/$design}")
step=${GL_STEP:-reset}
cycles=${GL_CYCLES:-1000}
source_mode=${GL_SOURCE:-netlist}
buffers=${GL_BUFFERS:-keep}
cells_mode=${GL_CELLS:-inline}
compile_limit=${GL_COMPILE_LIMIT:-5400}
run_limit=${GL_RUN_LIMIT:-5400}
memory_limit_mb=${GL_MEMORY_LIMIT_MB:-8000}
top=tb_gl_$unit
bench=dv/tb/gl/$top.v

fail() {
  echo "gl: FAIL, $*"
  exit 1
}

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
  local name=$1 limit=$2
  shift 2
  /usr/bin/time -v -o "$work/$name.time" timeout "$limit" "$@" >"$work/$name.log" 2>&1 &
  local time_pid=$! shown=0 lines rss pids watched=0 stopped=0
  while kill -0 "$time_pid" 2>/dev/null; do
    sleep 2
    pids=$(tree_pids "$time_pid" | tr '\n' ',' | sed 's/,$//')
    rss=$(ps -o rss= -p "$pids" 2>/dev/null | awk '{sum += $1} END {print sum + 0}')
    ((rss > watched)) && watched=$rss
    if ((rss > memory_limit_mb * 1024)); then
      echo "gl: $name passed $memory_limit_mb MB, stopping it"
      stopped=1
      for pid in ${pids//,/ }; do
        [[ $pid == "$time_pid" ]] || kill "$pid" 2>/dev/null || true
      done
    fi
    lines=$(wc -l <"$work/$name.log")
    if ((lines > shown)); then
      sed -n "$((shown + 1)),${lines}p" "$work/$name.log" | grep -E '^(gl [a-z]+:|FAIL)' || true
      shown=$lines
    fi
  done
  local code=0
  wait "$time_pid" || code=$?
  ((stopped == 0 || code != 0)) || code=137
  sed -n "$((shown + 1)),\$p" "$work/$name.log" | grep -E '^(gl [a-z]+:|FAIL)' || true
  local seconds peak
  seconds=$(sed -n 's/.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' "$work/$name.time")
  peak=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$work/$name.time")
  # A stopped step leaves its peak to the watchdog alone
  ((${peak:-0} > watched)) && watched=$peak
  echo "gl: $name took $seconds, peak $((watched / 1024)) MB, exit $code" | tee -a "$work/summary.txt"
  return "$code"
}

# Check the tools and the bench
for tool in iverilog vvp python3 timeout /usr/bin/time; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done
[[ -f $bench ]] || fail "no gate-level bench $bench for $design"
[[ $source_mode == netlist || $source_mode == rtl ]] || fail "GL_SOURCE must be netlist or rtl"
[[ $buffers == remove || $buffers == keep ]] || fail "GL_BUFFERS must be remove or keep"
[[ $cells_mode == inline || $cells_mode == module ]] || fail "GL_CELLS must be inline or module"

if [[ $source_mode == rtl ]]; then
  # Run the same bench on the RTL, to tell the RTL from synthesis
  file_list=rtl/$design/$design.f
  [[ $design == snp_top ]] && file_list=rtl/snp_top.f
  sources=$(python3 scripts/flist.py "$file_list" | grep -v '^+incdir+') || fail "cannot expand $file_list"
  work=$work/rtl
  mkdir -p "$work"
  rm -f "$work"/*.log "$work"/*.time "$work/sim.vvp" "$work/sim.key"
  echo "gl: $design RTL at commit $(git rev-parse --short HEAD)"
  code=0
  # shellcheck disable=SC2086
  run_limited compile "$compile_limit" iverilog -g2005 -I dv/tb/gl -I rtl/include -s "$top" \
    -o "$work/sim.vvp" "$bench" $sources || code=$?
  ((code == 0)) || fail "compile exited with $code (log $work/compile.log)"
else
  # Check the netlist and the PDK models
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
  rm -f "$work/$step.log" "$work/$step.time"

  netlist_commit=${NETLIST_COMMIT:-$(git -C "$(dirname "$netlist")" rev-parse --short HEAD 2>/dev/null || echo unknown)}
  echo "gl: $design, netlist $netlist (RTL commit $netlist_commit)"
  echo "gl: $(grep -c '^ *sg13g2_' "$netlist") cell instances, $(wc -w <<<"$macros") macro types"

  # Reuse a compiled simulation of the same netlist, bench and models
  key=$({
    echo "$netlist $(stat -c '%s %Y' "$netlist") $buffers $cells_mode $top"
    cat "$bench" dv/tb/gl/*.vh syn/gl_netlist.py
    printf '%s\n' "${models[@]}"
  } | md5sum)
  if [[ -f $work/sim.vvp && -f $work/sim.key && $(cat "$work/sim.key") == "$key" ]]; then
    echo "gl: reusing $work/sim.vvp"
  else
    rm -f "$work/sim.vvp" "$work/sim.key" "$work/netlist_inlined.v" "$work"/compile.*

    # Inline the cell functions as primitives. With one module instance per
    # cell the full top level needs more than 8 GB in the Icarus compiler.
    simulated=$netlist
    if [[ $cells_mode == inline ]]; then
      simulated=$work/netlist_inlined.v
      convert=(python3 syn/gl_netlist.py --cells "$cells/sg13g2_stdcell.v" "$netlist" "$simulated")
      [[ $buffers == remove ]] && convert+=(--remove-buffers)
      "${convert[@]}" || fail "cannot inline the cells of $netlist"
    elif [[ $buffers == remove ]]; then
      fail "GL_BUFFERS=remove needs GL_CELLS=inline"
    fi

    # Compile the bench, the netlist and the models
    echo "gl: compiling"
    code=0
    run_limited compile "$compile_limit" iverilog -g2005 -DFUNCTIONAL -I dv/tb/gl -s "$top" \
      -o "$work/sim.vvp" "$bench" "$simulated" "${models[@]}" || code=$?
    # The cell models give one warning per conditional path without a condition
    ignored=$(grep -c 'ifnone with an edge-sensitive path is not supported' "$work/compile.log" || true)
    grep -v 'ifnone with an edge-sensitive path is not supported' "$work/compile.log" | head -40 || true
    echo "gl: $ignored ifnone path warnings of the cell models ignored"
    ((code == 0)) && [[ -f $work/sim.vvp ]] || fail "compile exited with $code (log $work/compile.log)"
    echo "$key" >"$work/sim.key"
  fi
fi

# Run from X
echo "gl: running $step"
code=0
# shellcheck disable=SC2086
run_limited "$step" "$run_limit" vvp -n "$work/sim.vvp" "+cycles=$cycles" ${GL_PLUSARGS:-} || code=$?
((code == 0)) || fail "simulation exited with $code (log $work/$step.log)"
grep -q '^FAIL' "$work/$step.log" && fail "see $work/$step.log"
grep -Eq "^gl $step: PASS" "$work/$step.log" || fail "no verdict in $work/$step.log"
echo "gl: PASS, $step of $design" | tee -a "$work/summary.txt"
