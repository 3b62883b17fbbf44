#!/usr/bin/env bash
# =============================================================================
# synth.sh : synthesize and time the design for ASAP7
# =============================================================================
# usage: synth.sh BUILD_DIR TOP FILELIST SDC [CORNER]
set -euo pipefail
build=$1; top=$2; flist=$3; sdc=$4; corner=${5:-SS}
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$build"

libs=()
for group in AO INVBUF OA SIMPLE; do
    libs+=("$(ls "$lib_dir"/asap7sc7p5t_${group}_RVT_${corner}_nldm_*.lib* | head -n 1)")
done
libs+=("$lib_dir/asap7sc7p5t_SEQ_RVT_${corner}_nldm_220123.lib")
libs+=("$lib_dir/fakeram7_256x256.lib" "$lib_dir/fakeregfile_128x64.lib")

start=$(date +%s)
gatesyn tools/synth.tcl "$build" "$top" "$flist" "$sdc" "$(nproc)" "${libs[@]}" >"$build/synth.log" 2>&1 || {
    tail -n 40 "$build/synth.log"; exit 1; }
echo "synthesis of $top took $(( $(date +%s) - start )) s"

# Summary: estimate, worst slack per clock, worst endpoints, area per unit
grep -E "FLOW-04[0126]" "$build/synth.log" || true
python3 tools/synth_summary.py "$build" "$top"
