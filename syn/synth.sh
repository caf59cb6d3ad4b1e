#!/usr/bin/env bash
# Synthesize and time one top on ASAP7
set -euo pipefail
cd "$(dirname "$0")/.."

# Pick bx_top or a unit, and the 24-link (DEFAULT) or 4-link (SMALL) build
top=${1:?usage: syn/synth.sh TOP [DEFAULT|SMALL]}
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

# Synthesize
echo "synth: $top ($build build)"
start=$SECONDS
# ABC reads standard input, so keep it away from a caller's input
"${flow[@]}" synth < /dev/null
echo "synth: $top synthesized in $((SECONDS - start)) s"

# Time at the slow corner
echo "synth: timing $top at WC"
rm -f "$reports/timing_wc.txt"
"${flow[@]}" run RUN_SCRIPT="$PWD/syn/timing_report.tcl" RUN_LOG_NAME_STEM=timing_wc < /dev/null > /dev/null
cat "$reports/timing_wc.txt"
echo "synth: paths in $reports/timing_wc_paths.txt, log in $logs"
