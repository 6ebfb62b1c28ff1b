#!/usr/bin/env bash
# =============================================================================
# pnr_equiv.sh
# Equivalence of a routed netlist and its RTL
# =============================================================================
#
# Usage: tools/pnr_equiv.sh TOP CFG FILELIST NETLIST RUNDIR
# The stages of synthesis are read from the folder beside the netlist's flow,
# RUNDIR/../syn/stages. Only exit 0 of the checker passes.
set -euo pipefail

top=$1
cfg=$2
filelist=$3
netlist=$4
rundir=$5

platform=${PLATFORM_DIR:-/opt/orfs/flow/platforms/asap7}
lib_dir=$platform/lib/NLDM
stages=$(dirname "$rundir")/syn/stages

[[ -s $netlist ]] || { echo "pnr_equiv.sh: no routed netlist at $netlist" >&2; exit 1; }
[[ -d $stages ]] || { echo "pnr_equiv.sh: no synthesis stages at $stages" >&2; exit 1; }

libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$lib_dir/asap7sc7p5t_$group")
done
for macro in ${SHM_MACROS:-}; do
  libs+=("$lib_dir/$macro.lib")
done

params=()
if [[ -n $cfg ]]; then
  params+=(-G "CFG=$cfg")
fi

# =============================================================================
# Inputs
# =============================================================================

# The checker refuses links and inputs in its own folder, so real copies go
# one folder below the folder it runs in.
rm -rf "$rundir"
mkdir -p "$rundir/in"
rundir=$(realpath "$rundir")
cp "$netlist" "$rundir/in/net.v"
cp -r "$stages" "$rundir/in/stages"

lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done
gatesyn ref --top "$top" "${params[@]}" -D SHM_ASAP7_MACROS "${lib_args[@]}" \
  --findings "$rundir/in/findings.txt" \
  -o "$rundir/in/ref.v" -f "$filelist" > "$rundir/ref.log" 2>&1 || {
  tail -n 20 "$rundir/ref.log"
  echo "pnr_equiv.sh: the reference of $top could not be written" >&2
  exit 1
}
[[ -f $rundir/in/ref.v.boxes ]] || : > "$rundir/in/ref.v.boxes"

# =============================================================================
# Job
# =============================================================================

lib_list=$(printf "'%s', " "${libs[@]}")

# $1: golden_x, free or dont_care
write_job() {
cat > "$rundir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $1
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: ${EQUIV_WALL_S:-3600}
threads: ${EQUIV_THREADS:-2}
report_json: report.json
log_file: eqcheck.log
JOB
}

# $1: golden_x; exit 2 (no answer) fails like a difference
run_check() {
  write_job "$1"
  status=0
  (cd "$rundir" && eqcheck --config job.yaml > "run-$1.log" 2>&1) || status=$?
  cp "$rundir/run-$1.log" "$rundir/run.log"
  grep 'Verdict' "$rundir/run.log" | tail -n 1 || true
  return $status
}

# The strict form first. Only where it gives no answer (exit 2) and the
# reference holds an x (findings of kind x) is it run again with that x
# taken as any value. A difference or any other exit fails the unit.
status=0
run_check free || status=$?
if [[ $status -eq 2 ]] && grep -q '^x ' "$rundir/in/findings.txt"; then
  strict=$status
  status=0
  run_check dont_care || status=$?
  if [[ $status -eq 0 ]]; then
    echo "proved-x-dont-care strict-exit $strict" > "$rundir/result.txt"
    echo "pnr_equiv.sh: $top proved equal to its RTL with its x as don't-care, after strict exit $strict"
    exit 0
  fi
  echo "failed exit $status after strict exit $strict" > "$rundir/result.txt"
  echo "pnr_equiv.sh: $top is not proved equal to its RTL (exit $status after strict exit $strict), see $rundir/run.log" >&2
  exit 1
fi
if [[ $status -ne 0 ]]; then
  echo "failed exit $status" > "$rundir/result.txt"
  echo "pnr_equiv.sh: $top is not proved equal to its RTL (exit $status), see $rundir/run.log" >&2
  exit 1
fi
echo "proved" > "$rundir/result.txt"
echo "pnr_equiv.sh: $top routed netlist proved equal to its RTL"
