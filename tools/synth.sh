#!/usr/bin/env bash
# =============================================================================
# synth.sh
# Full-size synthesis of one build at the slow corner
# =============================================================================
#
# Usage: tools/synth.sh TOP BUILD FILELIST OUTDIR
set -euo pipefail

top=$1
build=$2
filelist=$3
outdir=$4

platform=${PLATFORM_DIR:-/opt/orfs/flow/platforms/asap7}
lib_dir=$platform/lib/NLDM

if [[ ! -d $lib_dir ]]; then
  echo "synth.sh: no ASAP7 library folder at $lib_dir (set PLATFORM_DIR)" >&2
  exit 1
fi

# =============================================================================
# Libraries
# =============================================================================

# Standard cells first because the first library sets the time unit (ps).
# The macros follow, each once.
libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=(--lib "$lib_dir/asap7sc7p5t_$group")
done
for macro in fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
  fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39; do
  libs+=(--lib "$lib_dir/$macro.lib")
done

# =============================================================================
# Run
# =============================================================================

# Units keep their borders so that cells and registers are reported per unit.
keeps=()
for unit in shm_regs shm_dma shm_search shm_rrec shm_cons shm_cons_store shm_scl shm_enc; do
  keeps+=(--keep "$unit")
done

mkdir -p "$outdir"
gatesyn --run-record "$outdir/run.json" \
  --top "$top" -G "BUILD=$build" -D SHM_ASAP7_MACROS \
  "${libs[@]}" \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --sdc syn/constraints.sdc \
  --same-polarity \
  "${keeps[@]}" \
  --threads "${SYNTH_THREADS:-4}" \
  --stat "$outdir/area.txt" \
  -o "$outdir/$top.v" \
  -f "$filelist" 2>&1 | tee "$outdir/synth.log"

bash tools/synth_units.sh "$outdir/area.txt" | tee "$outdir/units.txt"
