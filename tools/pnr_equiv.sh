#!/usr/bin/env bash
# =============================================================================
# pnr_equiv.sh : prove a routed unit netlist equal to its RTL
# =============================================================================
# usage: pnr_equiv.sh EQ_DIR TOP NETLIST
# EQ_DIR is the folder that pnr_synth.sh filled. The checker refuses inputs
# in its working folder, so they sit one folder below it, in EQ_DIR/in.
set -euo pipefail
dir=$(cd "$1" && pwd -P); top=$2; netlist=$3
cp "$netlist" "$dir/in/net.v"

{
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    echo "liberty_files: [$(sed "s/.*/'&'/" "$dir/libs.txt" | paste -sd, -)]"
    echo "mode: replace"
    echo "golden_x: free"
    echo "coarse_cells: true"
    echo "clock: ['clk']"
    echo "hints: ['in/stages']"
    echo "budget_wall_s: 1800"
    echo "report_json: 'report.json'"
    echo "log_file: 'equiv.log'"
} >"$dir/job.yaml"

cd "$dir"
rc=0
eqcheck --config job.yaml >equiv.out 2>&1 || rc=$?
tail -n 5 equiv.out
if [ $rc -ne 0 ]; then
    echo "FAIL: $top routed netlist not proved equal (exit $rc), log $dir/equiv.out"
    exit 1
fi
echo "PASS: $top routed netlist equal to the RTL"
