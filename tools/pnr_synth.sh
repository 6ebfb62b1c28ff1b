#!/usr/bin/env bash
# =============================================================================
# pnr_synth.sh
# Synthesis of one layout unit for placement and routing
# =============================================================================
#
# Usage: tools/pnr_synth.sh TOP CFG FILELIST OUTDIR
# CFG is an assignment pattern of shm_cfg_t, or empty for the module default.
set -euo pipefail

top=$1
cfg=$2
filelist=$3
outdir=$4

platform=${PLATFORM_DIR:-/opt/orfs/flow/platforms/asap7}
lib_dir=$platform/lib/NLDM

if [[ ! -d $lib_dir ]]; then
  echo "pnr_synth.sh: no ASAP7 library folder at $lib_dir (set PLATFORM_DIR)" >&2
  exit 1
fi

# =============================================================================
# Libraries
# =============================================================================

# Standard cells first because the first library sets the time unit (ps).
libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=(--lib "$lib_dir/asap7sc7p5t_$group")
done
for macro in ${SHM_MACROS:-}; do
  libs+=(--lib "$lib_dir/$macro.lib")
done

params=()
if [[ -n $cfg ]]; then
  params+=(-G "CFG=$cfg")
fi

# =============================================================================
# Run
# =============================================================================

# The stages guide the equivalence check of the routed netlist.
rm -rf "$outdir/stages"
mkdir -p "$outdir"
gatesyn --run-record "$outdir/run.json" \
  --top "$top" "${params[@]}" -D SHM_ASAP7_MACROS \
  "${libs[@]}" \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --sdc syn/constraints.sdc \
  --same-polarity \
  --stages "$outdir/stages" \
  --threads "${SYNTH_THREADS:-2}" \
  --stat "$outdir/area.txt" \
  -o "$outdir/$top.v" \
  -f "$filelist" > "$outdir/synth.log" 2>&1 || {
  tail -n 30 "$outdir/synth.log"
  echo "pnr_synth.sh: synthesis of $top failed, see $outdir/synth.log" >&2
  exit 1
}
grep -E 'slack|cells' "$outdir/synth.log" | tail -n 5 || true
