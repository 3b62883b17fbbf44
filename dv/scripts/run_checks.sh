#!/usr/bin/env bash
# =============================================================================
# run_checks.sh : run make targets and summarize against known issues
# =============================================================================
# usage: run_checks.sh JOBS TARGET...
# Targets start in the order given, so the longest should come first. A
# target listed in dv/known_issues.txt may fail without failing the run. A
# target listed with items (TARGET:ITEM,ITEM) judges its own items, and its
# failure is known only when its log holds the line
# "TARGET: every failure is a listed known issue". A listed target that
# passes, and a listed item that its target reports as passed, are shown as
# listed but passed. The summary gives each target's wall time and CPU time
# (user plus system of make and everything it started), then the totals.
set -u
jobs=$1; shift
root=$(pwd)
results=$(mktemp -d)
entries=$(grep -v '^#' "$root/dv/known_issues.txt" 2>/dev/null | awk 'NF {print $1}')
known=$(echo "$entries" | grep -v ':')
known_items=$(echo "$entries" | grep ':' | cut -d: -f1)
run_start=$(date +%s)

# One target
# The CPU time is the shell's child time after make returns, which holds
# every process below make that was waited for. The builtin must run in
# this shell, not in a command substitution, to see them.
run_one() {
    target=$1
    log="$results/$target.log"
    start=$(date +%s)
    if make --no-print-directory "$target" >"$log" 2>&1; then
        status=pass
    else
        status=fail
    fi
    wall=$(( $(date +%s) - start ))
    times >"$results/$target.times"
    cpu=$(awk 'NR == 2 {
        total = 0
        for (field = 1; field <= 2; field++) {
            split($field, part, "m")
            sub("s", "", part[2])
            total += part[1] * 60 + part[2]
        }
        printf "%d", total + 0.5
    }' "$results/$target.times")
    echo "$status $wall ${cpu:-0}" >"$results/$target.status"
}
export -f run_one
export results

# One job server for every check
# The targets are the prerequisites of one make, so the checks that run jobs
# of their own (coverage, formal, mutants) take their slots from the same
# pool as the tests, and a core freed by a short check goes to whatever
# waits. Inside a make that already runs a job server, as for the proofs of
# make formal within make ci, this make joins that server instead.
checks="$results/checks.mk"
{
    echo "SHELL := /bin/bash"
    printf '.PHONY: all'; printf ' check-%s' "$@"; echo
    printf 'all:'; printf ' check-%s' "$@"; echo
    for target in "$@"; do
        printf 'check-%s:\n\t+@run_one %s\n' "$target" "$target"
    done
} >"$checks"
if [[ "${MAKEFLAGS:-}" == *jobserver-auth* ]]; then
    pool="the caller's job server"
    make --no-print-directory -f "$checks" all
else
    pool="$jobs at a time"
    make --no-print-directory -j "$jobs" -f "$checks" all
fi
run_wall=$(( $(date +%s) - run_start ))

# Summary
passed=0; failed=0; known_failed=0; listed_passed=0; cpu_total=0
minutes() { printf '%d:%02d' $(( $1 / 60 )) $(( $1 % 60 )); }

printf '%-6s %-36s %8s %8s\n' result check wall cpu
for target in "$@"; do
    if ! read -r status seconds cpu <"$results/$target.status" 2>/dev/null; then
        status=fail; seconds=0; cpu=0
        echo "no result" >>"$results/$target.log"
    fi
    cpu_total=$(( cpu_total + cpu ))
    if [ "$status" = pass ]; then
        passed=$((passed + 1))
        label=PASS
    elif echo "$known" | grep -qx "$target"; then
        known_failed=$((known_failed + 1))
        label=KNOWN
    elif echo "$known_items" | grep -qx "$target" &&
        grep -qxF "$target: every failure is a listed known issue" "$results/$target.log"; then
        known_failed=$((known_failed + 1))
        label=KNOWN
    else
        failed=$((failed + 1))
        label=FAIL
    fi
    printf '%-6s %-36s %8s %8s\n' "$label" "$target" "$(minutes "$seconds")" "$(minutes "$cpu")"
    if [ "$label" = PASS ] && echo "$known" | grep -qx "$target"; then
        listed_passed=$((listed_passed + 1))
        echo "    listed but passed"
    fi
    if echo "$known_items" | grep -qx "$target"; then
        while read -r line; do
            listed_passed=$((listed_passed + 1))
            echo "    $line"
        done < <(grep -F "$target: listed but passed: " "$results/$target.log")
    fi
    if [ "$label" = FAIL ]; then
        tail -n 25 "$results/$target.log" | sed 's/^/    /'
    fi
done
printf '%-6s %-36s %8s %8s\n' "" "total ($pool)" "$(minutes "$run_wall")" "$(minutes "$cpu_total")"
echo "known issues: $known_failed listed targets failed, $listed_passed listed targets or items passed (dv/known_issues.txt)"
echo "checks: $passed passed, $failed failed"
rm -rf "$results"
[ "$failed" -eq 0 ]
