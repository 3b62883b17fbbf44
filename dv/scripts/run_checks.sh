#!/usr/bin/env bash
# =============================================================================
# run_checks.sh : run make targets and summarize against known issues
# =============================================================================
# usage: run_checks.sh JOBS TARGET...
# A target listed in dv/known_issues.txt may fail without failing the run.
# Every other target must pass. The last line counts passes and failures.
set -u
jobs=$1; shift
root=$(pwd)
results=$(mktemp -d)
known=$(grep -v '^#' "$root/dv/known_issues.txt" 2>/dev/null | awk 'NF {print $1}')

run_one() {
    target=$1
    log="$results/$target.log"
    start=$(date +%s)
    if make --no-print-directory "$target" >"$log" 2>&1; then
        status=pass
    else
        status=fail
    fi
    echo "$status $(( $(date +%s) - start ))" >"$results/$target.status"
}
export -f run_one
export results

printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_one {}'

passed=0; failed=0; known_failed=0
for target in "$@"; do
    read -r status seconds <"$results/$target.status"
    if [ "$status" = pass ]; then
        passed=$((passed + 1))
        echo "PASS   $target (${seconds} s)"
    elif echo "$known" | grep -qx "$target"; then
        known_failed=$((known_failed + 1))
        echo "KNOWN  $target (${seconds} s) fails as listed in dv/known_issues.txt"
    else
        failed=$((failed + 1))
        echo "FAIL   $target (${seconds} s)"
        tail -n 25 "$results/$target.log" | sed 's/^/    /'
    fi
done
echo "known issues: $known_failed listed targets failed"
echo "checks: $passed passed, $failed failed"
rm -rf "$results"
[ "$failed" -eq 0 ]
