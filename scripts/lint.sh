#!/usr/bin/env bash
# Lint every shipped build
set -euo pipefail
cd "$(dirname "$0")/.."

for tool in verilator slang python3; do
  command -v "$tool" >/dev/null || { echo "lint: $tool not found"; exit 1; }
done

out=build/lint
mkdir -p "$out"
shopt -s nullglob
vlt=(rtl/lint/*.vlt)
waivers=()
for toml in rtl/lint/*.toml; do waivers+=(--waiver-file "$toml"); done
failed=0
checked=0

# Run both linters on one build, for each of its top modules
lint_build() {
  local name=$1 list=$2
  shift 2
  echo "lint: $name ($list)"
  if ! python3 scripts/flist.py "$list" >"$out/$name.f"; then
    echo "lint: FAIL $name, file list does not expand"
    failed=$((failed + 1))
    return
  fi
  local top
  for top in "$@"; do
    if verilator --lint-only -Wall --top-module "$top" -f "$out/$name.f" "${vlt[@]}" \
      >"$out/$name.$top.verilator.log" 2>&1; then
      echo "lint:   verilator $top clean"
    else
      echo "lint:   FAIL verilator $top"
      cat "$out/$name.$top.verilator.log"
      failed=$((failed + 1))
    fi
    slang --top "$top" -f "$out/$name.f" "${waivers[@]}" >"$out/$name.$top.slang.log" 2>&1 || true
    if grep -q "Build succeeded: 0 errors, 0 warnings" "$out/$name.$top.slang.log"; then
      echo "lint:   slang $top clean"
    else
      echo "lint:   FAIL slang $top"
      cat "$out/$name.$top.slang.log"
      failed=$((failed + 1))
    fi
    checked=$((checked + 1))
  done
}

# Common modules, each one its own top
common_tops=()
for file in $(python3 scripts/flist.py rtl/common/common.f); do
  [[ $file == *.v ]] && common_tops+=("$(basename "$file" .v)")
done
lint_build common rtl/common/common.f "${common_tops[@]}"

# Units that ship a file list
for folder in rtl/*/; do
  unit=$(basename "$folder")
  case $unit in common | include | lint) continue ;; esac
  if [[ -f $folder$unit.f ]]; then
    lint_build "$unit" "$folder$unit.f" "$unit"
  else
    echo "lint: $folder$unit.f does not exist yet, $unit skipped"
  fi
done

# Full top level
if [[ -f rtl/snp_top.f ]]; then
  lint_build snp_top rtl/snp_top.f snp_top
else
  echo "lint: rtl/snp_top.f does not exist yet, top-level build skipped"
fi

echo "lint: $checked tops checked, $failed failures"
awk -v ticks="$(getconf CLK_TCK)" -v wall=$SECONDS \
  '{ printf "lint: time %d s, %d s CPU\n", wall, ($16 + $17) / ticks }' "/proc/$$/stat"
[[ $checked -gt 0 && $failed -eq 0 ]]
