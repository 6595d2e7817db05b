#!/usr/bin/env bash
# Netlist replay of one unit in Verilator, for the power flow
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

design=$1
netlist=$(realpath -m "$2")
record=$(realpath -m "$3")
sim_log=$(realpath -m "$4")
work=$(realpath -m "$5")
jobs=${POWER_JOBS:-2}
compile_limit=${GL_COMPILE_LIMIT:-5400}
run_limit=${GL_RUN_LIMIT:-10800}

fail() {
  echo "gl replay: FAIL, $*"
  exit 1
}

for tool in verilator make python3 timeout /usr/bin/time; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done
[[ -n ${PDK_ROOT:-} ]] || fail "PDK_ROOT is not set"
cells=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
for file in "$netlist" "$record" "$sim_log" "$cells/sg13g2_stdcell.v"; do
  [[ -f $file ]] || fail "no file $file"
done
tail -1 "$record" | grep -q "^# end" || fail "the record $record is incomplete"
# Share the build between the schedules
build=$(realpath -m "${GL_REPLAY_BUILD:-build/power/replay/$design}")
mkdir -p "$work" "$build"
rm -f "$work/result.txt" "$work/replay.log" "$work/netlist.saif"

# Compile the netlist with its cells written as primitives, the sequential
# ones as the two-state models of tb_gl_cells.v. The C++ is compiled at -O1,
# which builds a large netlist several times faster than -O2 for a slower run.
verilate=(verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style --x-assign unique
  --x-initial unique --timescale 1ns/1ps --trace-saif --trace-underscore --trace-max-width 4096
  --output-split 20000 --output-split-cfuncs 2000 -CFLAGS -O1 -j "$jobs"
  --top-module tb_gl_unit -Mdir "$build/obj" -o sim
  "$build/tb_gl_unit.sv" "$build/netlist.v" dv/tb/gl/tb_gl_cells.v dv/tb/gl/tb_gl_sram.v)

# Build the replay unless the netlist, the record's columns and the scripts are unchanged
key=$({
  echo "$netlist $(stat -c '%s %Y' "$netlist")"
  head -1 "$record"
  echo "${verilate[*]}"
  cat syn/gl_netlist.py syn/gl_unit.py dv/tb/gl/tb_gl_sram.v dv/tb/gl/tb_gl_cells.v
} | md5sum)
if [[ -x $build/obj/sim && -f $build/build.key && $(cat "$build/build.key") == "$key" ]]; then
  echo "gl replay: reusing $build/obj/sim"
else
  rm -rf "$build/obj" "$build/build.key"
  python3 syn/gl_netlist.py --cells "$cells/sg13g2_stdcell.v" --rename "$build/names.txt" \
    --generic-macros --remove-buffers "$netlist" "$build/netlist.v" || fail "cannot convert $netlist"
  python3 syn/gl_unit.py bench --design "$design" --netlist "$netlist" --record "$record" \
    --out "$build/tb_gl_unit.sv" || fail "cannot write the replay bench"

  echo "gl replay: building $design in Verilator"
  started=$(date +%s)
  /usr/bin/time -v -o "$build/build.time" timeout "$compile_limit" "${verilate[@]}" \
    > "$build/build.log" 2>&1 || { tail -20 "$build/build.log"; fail "the Verilator build failed (log $build/build.log)"; }
  echo "gl replay: built in $(($(date +%s) - started)) s, peak $(($(sed -n 's/.*Maximum resident set size (kbytes): //p' "$build/build.time") / 1024)) MB"
  echo "$key" > "$build/build.key"
fi
cp "$build/names.txt" "$work/names.txt"

# Replay up to the end of the power window, dumping the window. Every
# variable starts at one, so that rst_n falls at the first edge and the
# asynchronous resets of the netlist take effect.
read -r window_begin window_end < <(python3 -c "
import sys
sys.path.insert(0, 'syn')
import power
window = power.window_of('$sim_log')
print(window['begin'], window['end'])")
echo "gl replay: replaying $record on $netlist"
started=$(date +%s)
code=0
/usr/bin/time -v -o "$work/run.time" timeout "$run_limit" "$build/obj/sim" +verilator+rand+reset+1 \
  +record="$record" +window_begin="$window_begin" +window_end="$window_end" \
  +dump="$work/netlist.saif" > "$work/replay.log" 2>&1 || code=$?
seconds=$(($(date +%s) - started))
grep -E '^(gl replay: (window|PASS|FAIL)|FAIL)' "$work/replay.log" | head -30 || true
((code == 0)) || fail "the replay exited with $code after $seconds s (log $work/replay.log)"
grep -q "^FAIL" "$work/replay.log" && fail "the netlist outputs differ from the RTL run (log $work/replay.log)"
verdict=$(grep "^gl replay: PASS" "$work/replay.log") || fail "no verdict in $work/replay.log"
[[ -s $work/netlist.saif ]] || fail "no activity dump"
echo "replay of the netlist: ${verdict#gl replay: }, in $seconds s" | tee "$work/result.txt"
