#!/usr/bin/env bash
# Elaborate the design in Yosys and check its structure
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

for tool in yosys python3; do
  command -v "$tool" >/dev/null || { echo "elab: $tool not found"; exit 1; }
done
macros=${PDK_ROOT:-}/ihp-sg13g2/libs.ref/sg13g2_sram/lib
shopt -s nullglob
libs=("$macros"/RM_IHPSG13_*_typ_1p20V_25C.lib)
if [[ ${#libs[@]} -eq 0 ]]; then
  echo "elab: no SRAM macro libraries under $macros (is PDK_ROOT set?)"
  exit 1
fi

out=build/elab
mkdir -p "$out"

# Pick the full top level, or every unit that has a file list
lists=()
tops=()
if [[ -f rtl/snp_top.f ]]; then
  lists+=(rtl/snp_top.f)
  tops+=(snp_top)
else
  echo "elab: rtl/snp_top.f does not exist yet, elaborating the units one by one"
  for folder in rtl/*/; do
    unit=$(basename "$folder")
    [[ -f $folder$unit.f && $unit != common ]] || continue
    lists+=("$folder$unit.f")
    tops+=("$unit")
  done
fi

# Add the common modules at their default sizes
lists+=(rtl/common/common.f)
for file in $(python3 scripts/flist.py rtl/common/common.f); do
  [[ $file == *.v ]] && tops+=("$(basename "$file" .v)")
done
python3 scripts/flist.py "${lists[@]}" >"$out/design.f"
echo "elab: tops ${tops[*]}"

# Latches are allowed only inside snp_clk_gate, whose copies keep its name as a prefix.
# Initial values are refused because synthesis drops them.
{
  for lib in "${libs[@]}"; do echo "read_liberty -lib $lib"; done
  echo "read_slang -D SYNTHESIS --best-effort-hierarchy -f $out/design.f$(printf ' --top %s' "${tops[@]}")"
  echo "setattr -mod -unset top *"
  echo "hierarchy -check"
  echo "proc"
  echo "tee -o $out/latches.txt select -list */t:\$*latch*"
  echo "tee -o $out/latch_nets.txt select -list */t:\$*latch* %x:+[Q] */t:\$*latch* %d"
  echo "select -assert-none */t:\$*latch* snp_clk_gate/t:\$*latch* %d snp_clk_gate\$*/t:\$*latch* %d"
  echo "tee -o $out/initial.txt select -list */a:init"
  echo "select -assert-none */a:init"
  echo "flatten"
  echo "tee -o $out/check.txt check -assert"
  echo "tee -o $out/stat.txt stat"
} >"$out/elab.ys"

rm -f "$out"/*.txt
if ! yosys -q -l "$out/yosys.log" "$out/elab.ys" >/dev/null 2>&1; then
  grep -E "^ERROR|^Warning:|: error:" "$out/yosys.log" | head -40 || true
  if [[ -s $out/initial.txt ]]; then
    echo "elab: registers with an initial value, which synthesis drops:"
    sed 's/^/elab:   /' "$out/initial.txt"
  fi
  if [[ -s $out/latch_nets.txt ]]; then
    echo "elab: latch outputs:"
    sed 's/^/elab:   /' "$out/latch_nets.txt"
  fi
  echo "elab: FAIL, see $out/yosys.log"
  exit 1
fi

for report in latches latch_nets check stat; do
  [[ -s $out/$report.txt ]] || { echo "elab: FAIL, report $report missing"; exit 1; }
done
latches=$(grep -c . "$out/latches.txt" || true)
echo "elab: hierarchy complete, every module and macro found"
echo "elab: $latches latch cells, all inside snp_clk_gate, driving:"
sed 's/^/elab:   /' "$out/latch_nets.txt"
echo "elab: no register with an initial value"
grep -q "Found and reported 0 problems" "$out/check.txt" || { echo "elab: FAIL, check found problems"; exit 1; }
echo "elab: no combinational loop, undriven or multiply driven net"

# Flatten snp_top around its clock gates, whose test_en pins must all sit on the port test_en
{
  for lib in "${libs[@]}"; do echo "read_liberty -lib $lib"; done
  echo "read_slang -D SYNTHESIS --best-effort-hierarchy -f $out/design.f --top snp_top"
  echo "hierarchy -check -top snp_top"
  echo "proc"
  echo "setattr -mod -set keep_hierarchy 1 snp_clk_gate*"
  echo "flatten"
  echo "opt_clean"
  echo "select -set gates snp_top/t:snp_clk_gate*"
  echo "select -set held snp_top/w:test_en %x:+[test_en] @gates %i"
  echo "tee -o $out/gates.txt select -list @gates"
  echo "tee -o $out/gates_held.txt select -list @held"
  echo "tee -o $out/gates_loose.txt select -list @gates @held %d"
} >"$out/gates.ys"

if ! yosys -q -l "$out/gates.log" "$out/gates.ys" >/dev/null 2>&1; then
  grep -E "^ERROR|: error:" "$out/gates.log" | head -40 || true
  echo "elab: FAIL, clock gate check did not run, see $out/gates.log"
  exit 1
fi
for report in gates gates_held gates_loose; do
  [[ -f $out/$report.txt ]] || { echo "elab: FAIL, report $report missing"; exit 1; }
done
gates=$(grep -c "/" "$out/gates.txt" || true)
held=$(grep -c "/" "$out/gates_held.txt" || true)
loose=$(grep -c "/" "$out/gates_loose.txt" || true)
if [[ $gates -eq 0 || $held -ne $gates || $loose -ne 0 ]]; then
  echo "elab: FAIL, $held of $gates clock gates take test_en from the port, $loose do not, first of them:"
  head -20 "$out/gates_loose.txt" | sed 's/^/elab:   /'
  exit 1
fi
echo "elab: $gates clock gates in snp_top, every one held open by test_en"
awk -v ticks="$(getconf CLK_TCK)" -v wall=$SECONDS \
  '{ printf "elab: time %d s, %d s CPU\n", wall, ($16 + $17) / ticks }' "/proc/$$/stat"
echo "elab: pass"
