#!/usr/bin/env bash
# =============================================================================
# objcache.sh : reuse compiled Verilator run-time objects across builds
# =============================================================================
# usage: OBJCACHE_DIR=DIR objcache.sh COMPILER ARGS...
# Every coverage build compiles the same Verilator run-time sources with the
# same options. An object of a source outside the build folder is kept in
# OBJCACHE_DIR under a hash of the options and the source, and later builds
# copy it. Everything else is compiled as usual.
set -u

# Source and object of this call
source=""; object=""; previous=""
for word in "$@"; do
    case "$previous" in
        -o) object=$word ;;
    esac
    case "$word" in
        *.cpp | *.c) source=$word ;;
    esac
    previous=$word
done

if [ -z "${OBJCACHE_DIR:-}" ] || [ -z "$source" ] || [ -z "$object" ] \
    || [ "${source#/}" = "$source" ]; then
    exec "$@"
fi

# Cached copy
key=$( { printf '%s\n' "$@"; cat "$source"; } | sha1sum | cut -c1-40)
kept="$OBJCACHE_DIR/$key"
depend="${object%.o}.d"
if [ -s "$kept.o" ]; then
    cp "$kept.o" "$object"
    [ ! -s "$kept.d" ] || sed "1s|^[^:]*:|$object:|" "$kept.d" >"$depend"
    exit 0
fi

# First build of this object
"$@" || exit $?
mkdir -p "$OBJCACHE_DIR"
cp "$object" "$kept.o.$$" && mv "$kept.o.$$" "$kept.o"
[ ! -s "$depend" ] || { cp "$depend" "$kept.d.$$" && mv "$kept.d.$$" "$kept.d"; }
exit 0
