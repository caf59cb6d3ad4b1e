#!/usr/bin/env bash
# Place a synthesized top and time the paths between its units
set -euo pipefail
cd "$(dirname "$0")/.."

# Pick the top, its build, and whether to place first
top=${1:?usage: syn/top_place.sh TOP [DEFAULT|SMALL|SHALLOW] [timing]}
build=${2:-SMALL}
only_timing=${3:-}
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
limit=${TOP_TIMING_SECONDS:-7200}

work=${WORK_HOME:-$PWD/build/syn}
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk" WORK_HOME="$work" DESIGN_NAME="$top" BX_CFG="$build")
if [[ -n ${NUM_CORES:-} ]]; then
  flow+=(NUM_CORES="$NUM_CORES")
fi
nickname=${top}_${build,,}
results=$work/results/asap7/$nickname/base
reports=$work/reports/asap7/$nickname/base
logs=$work/logs/asap7/$nickname/base
deadline=$((SECONDS + limit))

# Run one flow target within what is left of the time limit
# timeout signals the whole process group, so the OpenROAD run under make stops with it.
run_flow() {
  local name=$1
  shift
  local remaining=$((deadline - SECONDS))
  if ((remaining <= 0)); then
    echo "top_place: time limit of $limit s reached before $name" >&2
    exit 1
  fi
  local status=0
  timeout "$remaining" "${flow[@]}" "$@" < /dev/null || status=$?
  if ((status == 124)); then
    echo "top_place: $name stopped at the time limit of $limit s, see $logs" >&2
    exit 1
  elif ((status != 0)); then
    echo "top_place: $name failed with status $status, see $logs" >&2
    exit 1
  fi
}

# Check the netlist
for file in 1_synth.odb 1_synth.sdc; do
  if [[ ! -s $results/$file ]]; then
    echo "top_place: no $results/$file, run syn/synth.sh $top $build first" >&2
    exit 1
  fi
done

# Floorplan and place up to repair_design
# The flow's file targets would synthesize again when a source is newer than the netlist, so each step is called
# through its do- target, which has no prerequisites.
steps=(2_1_floorplan 2_2_floorplan_macro 2_3_floorplan_tapcell 2_4_floorplan_pdn 2_floorplan 2_floorplan.sdc
       3_1_place_gp_skip_io 3_2_place_iop 3_3_place_gp 3_4_place_resized)
if [[ $only_timing != timing ]]; then
  echo "top_place: $top ($build build), time limit $limit s"
  rm -f "$results"/2_*floorplan* "$results"/3_*place*
  for step in "${steps[@]}"; do
    echo "top_place: $step"
    start=$SECONDS
    run_flow "$step" "do-$step" > /dev/null
    echo "top_place: $step done in $((SECONDS - start)) s"
  done
fi
if [[ ! -s $results/3_4_place_resized.odb ]]; then
  echo "top_place: no placed design $results/3_4_place_resized.odb" >&2
  exit 1
fi

# Time the placed design at both corners
echo "top_place: timing $top with placement parasitics"
start=$SECONDS
rm -f "$reports"/top_timing.txt "$reports"/top_timing_paths.txt
run_flow timing run RUN_SCRIPT="$PWD/syn/top_timing.tcl" RUN_LOG_NAME_STEM=top_timing |
  { grep --line-buffered '^top_timing:' || true; }
echo "top_place: $top timed in $((SECONDS - start)) s"

# Fail on a missing report or section
sections=(
  "^design $top build $build$"
  "^cells [0-9]+ macros [0-9]+$"
  "^clock ideal, no clock tree, placement parasitics$"
  "^hold not repaired yet, the flow repairs it after clock tree synthesis$"
  "^asynchronous reset and set pins timed [0-9]+$"
  "^setup slack at WC -?[0-9]+ ps$"
  "^setup slack at BC -?[0-9]+ ps$"
  "^hold slack at WC -?[0-9]+ ps$"
  "^hold slack at BC -?[0-9]+ ps$"
  "^failing endpoints setup at WC [0-9]+$"
  "^failing endpoints hold at WC [0-9]+$"
  "^failing endpoints hold at BC [0-9]+$"
  "^units [0-9]+ glue [0-9]+ ports [0-9]+$"
  "^setup at WC between units$"
  "^hold at WC between units$"
  "^hold at BC between units$"
  "^failing endpoints between units setup at WC [0-9]+$"
  "^failing endpoints between units hold at WC [0-9]+$"
  "^failing endpoints between units hold at BC [0-9]+$"
  "^setup at WC inside units$"
  "^hold at WC inside units$"
  "^hold at BC inside units$"
  "^failing endpoints inside units setup at WC [0-9]+$"
  "^failing endpoints inside units hold at WC [0-9]+$"
  "^failing endpoints inside units hold at BC [0-9]+$"
  "^end of report$"
)
if [[ ! -s $reports/top_timing.txt ]]; then
  echo "top_place: $reports/top_timing.txt is missing or empty, see $logs/top_timing.log" >&2
  exit 1
fi
for section in "${sections[@]}"; do
  if ! grep -Eq "$section" "$reports/top_timing.txt"; then
    echo "top_place: no line matching '$section' in $reports/top_timing.txt" >&2
    exit 1
  fi
done
cat "$reports/top_timing.txt"
echo "top_place: paths in $reports/top_timing_paths.txt, logs in $logs"
