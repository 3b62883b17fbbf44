#!/usr/bin/env bash
# =============================================================================
# run_sim.sh : compile and run one testbench in the simulator
# =============================================================================
# usage: run_sim.sh BUILD_DIR SEED FILELIST TOP [C_FILE ...] [-- EXTRA_ARGS ...]
# Passes only when the simulator exits 0 and the log holds "TEST PASSED".
# SIM_THREADS sets the simulator's threads.
set -u
build=$1; seed=$2; flist=$3; top=$4; shift 4
cfiles=(); extra=()
while [ $# -gt 0 ]; do
    if [ "$1" = "--" ]; then shift; extra=("$@"); break; fi
    cfiles+=("$1"); shift
done
root=$(pwd)
mkdir -p "$build"
log="$build/sim_seed$seed.log"

# One thread by default, because make runs many tests side by side and more
# threads cost about a quarter more processor time for no gain there.
threads=${SIM_THREADS:-1}

# Files in the list are relative to the repository root.
( cd "$root" && poppy sim -f "$flist" "${cfiles[@]}" --top "$top" --seed "$seed" \
    --threads "$threads" --build-threads "$threads" \
    --timescale 1ns/1ps +incdir+rtl/include "${extra[@]}" ) >"$log" 2>&1
rc=$?
if [ $rc -ne 0 ] || ! grep -q "TEST PASSED" "$log"; then
    tail -n 40 "$log"
    echo "FAIL: $top seed $seed (exit $rc), log $log"
    exit 1
fi
grep -E "^(INFO|RESULT|MEASURE)" "$log" || true
echo "PASS: $top seed $seed"
