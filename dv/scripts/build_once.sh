#!/usr/bin/env bash
# =============================================================================
# build_once.sh : run a build that parallel make calls share
# =============================================================================
# usage: build_once.sh OUTPUT COMMAND...
# Two checks of make ci may ask for one build at the same time. The first
# takes a lock beside OUTPUT and builds. The second waits for the lock, and
# when OUTPUT was written while it waited, it uses that build as it stands.
set -u
output=$1; shift
mkdir -p "$(dirname "$output")"
asked=$(mktemp "$output.asked.XXXXXX")

# Serialize on the output
exec 9>"$output.lock"
flock 9

if [ -e "$output" ] && [ "$output" -nt "$asked" ]; then
    rm -f "$asked"
    echo "using $output, built by a parallel call"
    exit 0
fi

rm -f "$asked"
"$@"
