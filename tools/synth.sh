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
    libs+=(--lib "$(ls "$lib_dir"/asap7sc7p5t_${group}_RVT_${corner}_nldm_*.lib* | head -n 1)")
done
libs+=(--lib "$lib_dir/asap7sc7p5t_SEQ_RVT_${corner}_nldm_220123.lib")
libs+=(--lib "$lib_dir/fakeram7_256x256.lib" --lib "$lib_dir/fakeregfile_128x64.lib")

gatesyn --top "$top" "${libs[@]}" --threads "$(nproc)" \
    --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
    --sdc "$sdc" --same-polarity \
    --stat "$build/$top.stat" -o "$build/$top.v" \
    -f "$flist" +incdir+rtl/include >"$build/synth.log" 2>&1 || {
    tail -n 40 "$build/synth.log"; exit 1; }
grep -E "FLOW-04[06]" "$build/synth.log" || true
tail -n 25 "$build/$top.stat"
