#!/usr/bin/env bash
# Synthesize and time one top on ASAP7
set -euo pipefail
cd "$(dirname "$0")/.."

# Pick bx_top or a unit, a build of bx_pkg, and whether to synthesize first
top=${1:?usage: syn/synth.sh TOP [DEFAULT|SMALL|SHALLOW] [timing]}
build=${2:-DEFAULT}
only_timing=${3:-}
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
if [[ $only_timing != timing ]]; then
  echo "synth: $top ($build build)"
  start=$SECONDS
  # ABC reads standard input, so keep it away from a caller's input
  "${flow[@]}" synth < /dev/null
  echo "synth: $top synthesized in $((SECONDS - start)) s"
fi

# Write the port budgets into the netlist's SDC
# The flow's synth target does not depend on syn/port_delays.tcl, and placement starts from the SDC that target wrote,
# so the step that writes 1_synth.sdc is run again on every call.
echo "synth: writing the port budgets of $top"
"${flow[@]}" do-1_synth < /dev/null |
  { grep --line-buffered '^port_delays:' || true; }

# Time at the slow corner
echo "synth: timing $top at WC"
start=$SECONDS
rm -f "$reports"/timing_wc.txt "$reports"/timing_wc_paths.txt "$reports"/timing_wc_ports.txt
"${flow[@]}" run RUN_SCRIPT="$PWD/syn/timing_report.tcl" RUN_LOG_NAME_STEM=timing_wc < /dev/null |
  { grep --line-buffered '^timing_report:' || true; }
echo "synth: $top timed in $((SECONDS - start)) s"

# Fail on a missing report or section
sections=(
  "^cells [0-9]+ flops [0-9]+ macros [0-9]+$"
  "^area [0-9.]+ um2$"
  "^largest fanout nets as synthesized$"
  "^worst setup slack at WC as synthesized -?[0-9]+ ps$"
  "^failing endpoints as synthesized [0-9]+$"
  "^total negative slack as synthesized -?[0-9]+ ps$"
  "^buffering before timing$"
  "^worst setup slack at WC after buffering -?[0-9]+ ps$"
  "^failing endpoints after buffering [0-9]+$"
  "^total negative slack after buffering -?[0-9]+ ps$"
  "by start and end register"
  "^combinational paths from input ports to output ports$"
)
for file in timing_wc.txt timing_wc_paths.txt timing_wc_ports.txt; do
  if [[ ! -s $reports/$file ]]; then
    echo "synth: $reports/$file is missing or empty, see $logs/timing_wc.log" >&2
    exit 1
  fi
done
for section in "${sections[@]}"; do
  if ! grep -Eq "$section" "$reports/timing_wc.txt"; then
    echo "synth: no line matching '$section' in $reports/timing_wc.txt" >&2
    exit 1
  fi
done
cat "$reports/timing_wc.txt"
echo "synth: paths in $reports/timing_wc_paths.txt and $reports/timing_wc_ports.txt, log in $logs"
