#!/bin/sh
# Object cache for Verilator's run-time library, run as OBJCACHE in front of
# every compile of a test build: cache folder, then the compile command.
#
# Every test build compiles the same run-time sources with one of a few
# flag sets, so such a compile is copied from the cache when the same
# command, compiler and source have been seen. Every other compile runs
# unchanged, since a design's own C++ differs from build to build.
cache=$1
shift
case "$*" in
  *"/include/verilated"*.cpp) ;;
  *) exec "$@" ;;
esac

out=
source=
previous=
for arg in "$@"; do
  [ "$previous" = -o ] && out=$arg
  previous=$arg
  source=$arg
done
[ -n "$out" ] && [ -f "$source" ] || exec "$@"

key=$({ printf '%s\n' "$@"; "$1" --version; stat -c %Y "$source"; } | md5sum | cut -d' ' -f1)
if [ -f "$cache/$key.o" ]; then
  cp "$cache/$key.o" "$out"
  exit
fi
"$@" || exit
mkdir -p "$cache"
cp "$out" "$cache/$key.o.$$" && mv "$cache/$key.o.$$" "$cache/$key.o"
