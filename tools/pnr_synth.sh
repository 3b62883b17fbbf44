#!/usr/bin/env bash
# =============================================================================
# pnr_synth.sh : one unit's netlist and equivalence reference
# =============================================================================
# usage: pnr_synth.sh OUT_DIR TOP FILELIST SDC THREADS
# Writes OUT_DIR/TOP.v for layout, and the reference, its boxes and the stage
# hints for the equivalence check below OUT_DIR/eq/in.
set -euo pipefail
out=$1; top=$2; flist=$3; sdc=$4; threads=$5
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$out/eq/in"

libs=()
for group in AO INVBUF OA SIMPLE; do
    libs+=(--lib "$(ls "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib* | head -n 1)")
done
libs+=(--lib "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib")
libs+=(--lib "$lib_dir/fakeram7_256x256.lib" --lib "$lib_dir/fakeregfile_128x64.lib")
printf '%s\n' "${libs[@]}" | grep -v '^--lib$' >"$out/eq/libs.txt"

rm -rf "$out/eq/in/stages"
gatesyn --top "$top" "${libs[@]}" --threads "$threads" \
    --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
    --sdc "$sdc" --same-polarity --stages "$out/eq/in/stages" \
    --stat "$out/$top.stat" -o "$out/$top.v" \
    -f "$flist" +incdir+rtl/include >"$out/synth.log" 2>&1 || {
    tail -n 40 "$out/synth.log"; exit 1; }
grep -E "FLOW-04[0246]" "$out/synth.log" || true

gatesyn ref --top "$top" "${libs[@]}" --findings "$out/eq/findings.txt" \
    -o "$out/eq/in/ref.v" -f "$flist" +incdir+rtl/include >"$out/ref.log" 2>&1 || {
    tail -n 40 "$out/ref.log"; exit 1; }
