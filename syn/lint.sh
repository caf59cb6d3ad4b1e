#!/usr/bin/env bash
# Lint every unit and the shipped builds with Verilator and slang
set -euo pipefail
cd "$(dirname "$0")/.."

waivers=syn/lint_waivers.vlt
packages=(rtl/bx_pkg.sv $(find rtl -name '*_pkg.sv' ! -name bx_pkg.sv | sort))
search=()
for dir in $(find rtl -name '*.sv' -printf '%h\n' | sort -u); do
  search+=(-y "$dir")
done
failed=()

# Run both tools on one top
check() {
  local name=$1 top=$2
  shift 2
  echo "lint: $name"
  verilator --lint-only -Wall --quiet-stats "$waivers" --top-module "$top" "$@" || failed+=("$name (verilator)")
  slang -q -Werror --libext .sv --top "$top" "${@/#+define+/-D}" || failed+=("$name (slang)")
}

# Check each unit as its own top
for file in $(grep -l -E '^module bx_' $(find rtl -name '*.sv' ! -name '*_pkg.sv' ! -name bx_top.sv | sort)); do
  top=$(basename "$file" .sv)
  check "$top" "$top" "${packages[@]}" "${search[@]}" "$file"
done

# Check the RAM wrappers on macros
for shape in "76 512" "20 3000"; do
  set -- $shape
  check "bx_ram_sp ${1}x${2} on macros" bx_ram_sp +define+BX_FAKERAM -GWIDTH="$1" -GDEPTH="$2" \
    rtl/common/bx_ram_sp.sv syn/models/*.sv
  check "bx_ram_1r1w ${1}x${2} on macros" bx_ram_1r1w +define+BX_FAKERAM -GWIDTH="$1" -GDEPTH="$2" \
    rtl/common/bx_ram_1r1w.sv syn/models/*.sv
done

# Check the 24-link and 4-link builds
if [[ -f rtl/bx_top.sv ]]; then
  check "bx_top (24 links)" bx_top -f rtl/bx_top.f
  check "bx_top_small (4 links)" bx_top_small -f rtl/bx_top.f syn/bx_top_small.sv
else
  echo "lint: rtl/bx_top.sv does not exist yet, skipping the 24-link and 4-link builds"
fi

if ((${#failed[@]})); then
  printf 'lint: FAILED %s\n' "${failed[@]}"
  exit 1
fi
echo "lint: all clean"
