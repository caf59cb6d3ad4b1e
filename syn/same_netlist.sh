#!/usr/bin/env bash
# Compare a unit netlist with an earlier commit's
set -euo pipefail
cd "$(dirname "$0")/.."

# Pick the unit, its build of bx_pkg and the commit to compare with
usage="usage: syn/same_netlist.sh UNIT BUILD COMMIT"
unit=${1:?$usage}
build=${2:?$usage}
commit=$(git rev-parse --short "${3:?$usage}^{commit}")
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"

nickname=${unit}_${build,,}
work=${WORK_HOME:-$PWD/build/same}/$nickname

# Copy rtl/ and syn/ of the commit
old=$(mktemp -d)
trap 'rm -rf "$old"' EXIT
git archive "$commit" rtl syn | tar -x -C "$old"

# Run the flow's Yosys step in one tree, with that tree's own config.mk
synthesize() {
  local root=$1 home=$work/$2
  local netlist=$home/results/asap7/$nickname/base/1_2_yosys.v
  local stat=$home/reports/asap7/$nickname/base/synth_stat.txt
  local flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$home"
              DESIGN_NAME="$unit" BX_CFG="$build")
  if [[ -n ${NUM_CORES:-} ]]; then
    flow+=(NUM_CORES="$NUM_CORES")
  fi

  echo "same_netlist: synthesizing $unit ($build build) at $2"
  rm -rf "$home"
  mkdir -p "$home"
  start=$SECONDS
  # Run from the tree's root, which the netlist's source attributes are relative to
  # ABC reads standard input, so keep it away from a caller's input
  if ! (cd "$root" && "${flow[@]}" "$netlist" < /dev/null > "$home/make.log" 2>&1); then
    tail -n 20 "$home/make.log" >&2
    echo "same_netlist: synthesis at $2 failed, see $home/make.log" >&2
    exit 1
  fi
  echo "same_netlist: $2 synthesized in $((SECONDS - start)) s, $(awk '/ cells$/ {print $1; exit}' "$stat") cells"
  cp "$netlist" "$work/$2.v"
}
synthesize "$old" "$commit"
synthesize "$PWD" tree

# Compare
if diff "$work/$commit.v" "$work/tree.v" > "$work/netlist.diff"; then
  echo "same"
else
  echo "same_netlist: $unit ($build build) differs between $commit and the working tree ($(grep -c '^[<>]' "$work/netlist.diff") lines)"
  head -n 40 "$work/netlist.diff"
  echo "same_netlist: whole difference in $work/netlist.diff"
  exit 1
fi
