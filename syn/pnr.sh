#!/usr/bin/env bash
# Lay out one top on ASAP7 and check the result
set -euo pipefail
cd "$(dirname "$0")/.."

# Pick bx_top or a unit, and a build of bx_pkg
top=${1:?usage: syn/pnr.sh TOP [DEFAULT|SMALL|SHALLOW]}
build=${2:-DEFAULT}
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"

work=${WORK_HOME:-$PWD/build/syn}
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk" WORK_HOME="$work" DESIGN_NAME="$top" BX_CFG="$build")
if [[ -n ${NUM_CORES:-} ]]; then
  flow+=(NUM_CORES="$NUM_CORES")
fi
nickname=${top}_${build,,}
reports=$work/reports/asap7/$nickname/base
logs=$work/logs/asap7/$nickname/base

# Run the flow to the final layout
echo "pnr: $top ($build build)"
start=$SECONDS
rm -f "$reports/layout.txt" "$reports/layout_paths.txt"
"${flow[@]}" finish < /dev/null
echo "pnr: $top laid out in $((SECONDS - start)) s"

# Time both corners on the extracted layout and check the reports
echo "pnr: sign-off report for $top"
"${flow[@]}" run RUN_SCRIPT="$PWD/syn/layout_report.tcl" RUN_LOG_NAME_STEM=layout < /dev/null > /dev/null
python3 syn/check_layout.py "$reports"
echo "pnr: paths in $reports/layout_paths.txt, logs in $logs"
