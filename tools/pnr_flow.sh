#!/usr/bin/env bash
# =============================================================================
# pnr_flow.sh
# Stock OpenROAD flow on the router from a netlist
# =============================================================================
#
# Usage: tools/pnr_flow.sh LAYOUT TOP WORKDIR MACROS CORES
set -euo pipefail

layout=$1
top=$2
work=$(realpath -m "$3")
macros=$4
cores=$5

flow_home=${FLOW_HOME:-/opt/orfs/flow}
router=$(command -v laypnr) || { echo "pnr_flow.sh: laypnr is not on PATH" >&2; exit 1; }
[[ -f $flow_home/Makefile ]] || { echo "pnr_flow.sh: no flow at $flow_home (set FLOW_HOME)" >&2; exit 1; }
[[ -s $work/syn/$top.v ]] || { echo "pnr_flow.sh: no netlist at $work/syn/$top.v" >&2; exit 1; }

# The flow starts from the synthesized netlist and the project SDC.
results=$work/results/asap7/$layout/base
mkdir -p "$results"
cp -p "$work/syn/$top.v" "$results/1_2_yosys.v"
cp -p syn/constraints.sdc "$results/1_2_yosys.sdc"

# The outer make's flags and variables stay out of the flow.
env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS make -f "$flow_home/Makefile" \
  DESIGN_CONFIG="$(realpath syn/config.mk)" \
  WORK_HOME="$work" \
  SHM_LAYOUT="$layout" SHM_TOP="$top" SHM_MACROS="$macros" \
  SYNTH_NETLIST_FILES="$work/syn/$top.v" \
  OPENROAD_EXE="$router" \
  NUM_CORES="$cores" \
  -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" \
  finish > "$work/flow.log" 2>&1 || {
  tail -n 40 "$work/flow.log"
  echo "pnr_flow.sh: the flow failed on $layout, see $work/flow.log" >&2
  exit 1
}
echo "pnr_flow.sh: $layout reached the end of the flow"
