#!/bin/bash
# Equivalence proofs of mutant rows

set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
here="$root/dv/formal/equiv"
work="$root/build/mutants-work/equiv"
limit=${EQUIV_TIMEOUT:-1800}
export TMPDIR=/tmp

# Pick the rows, one .sby or .eqy file each
if [ $# -gt 0 ]; then
  rows="$*"
else
  rows=$(cd "$here" && ls m[0-9]*.sby m[0-9]*.eqy 2>/dev/null | sed 's/\..*$//' | sort -u)
fi

failed=0
for row in $rows; do
  id=$(echo "$row" | tr 'm' 'M')
  dir="$work/$row"
  echo "equiv: $id, building both copies in ${dir#"$root"/}"
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$dir/gold"
  cp -r "$root/rtl" "$dir/gate"
  cp "$here/$row"[._]* "$dir/"
  cp "$root/dv/formal/snp_clk_gate_formal.sv" "$dir/"

  # Apply the row's fault to the gate copy
  if ! python3 "$root/scripts/mutants.py" apply --row "$id" --tree "$dir/gate" --prefix rtl/; then
    echo "equiv: $id FAIL, fault not applied"
    failed=1
    continue
  fi

  # Run the proof
  start=$(date +%s)
  if [ -f "$dir/$row.eqy" ]; then
    (cd "$dir" && timeout "$limit" eqy -f "$row.eqy" > run.log 2>&1)
  else
    (cd "$dir" && timeout "$limit" sby -f "$row.sby" > run.log 2>&1)
  fi
  seconds=$(($(date +%s) - start))
  if [ -f "$dir/$row/PASS" ]; then
    echo "equiv: $id PASS (${seconds} s)"
  else
    echo "equiv: $id FAIL after ${seconds} s, see ${dir#"$root"/}/run.log"
    grep -a -v "Treating undriven" "$dir/run.log" | tail -5
    failed=1
  fi
done
exit $failed
