#!/usr/bin/env bash
# =============================================================================
# rev_equiv.sh
# Equivalence of a unit's netlist and another revision's RTL
# =============================================================================
#
# Usage: tools/rev_equiv.sh REV TOP CFG NETLIST RUNDIR
# The RTL of git revision REV is written out beside RUNDIR and read as the
# reference, so a netlist of this tree's RTL is proved equal to REV's text.
# The stages of synthesis are read from RUNDIR/../syn/stages, as for a routed
# netlist. Only exit 0 of the checker passes.
set -euo pipefail

rev=$1
top=$2
cfg=$3
netlist=$(realpath "$4")
rundir=$(realpath -m "$5")

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/.." && pwd)
tree=$rundir.rtl

# =============================================================================
# Reference sources
# =============================================================================

rm -rf "$tree"
mkdir -p "$tree"
git -C "$root" archive "$rev" rtl | tar -x -C "$tree"

# =============================================================================
# Check
# =============================================================================

cd "$tree"
bash "$here/pnr_equiv.sh" "$top" "$cfg" rtl/shm_top.f "$netlist" "$rundir"
