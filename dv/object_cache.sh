#!/bin/sh
# Object cache for Verilator test builds, run as OBJCACHE in front of every
# compile: cache folder, what to cache (runtime or all), then the command.
#
# Every test build compiles the same run-time sources with one of a few
# flag sets, so such a compile is copied from the cache when the same
# command, compiler and source have been seen. With all, a generated model
# file is cached too, keyed by its text, every header of the build folder
# and the model files it includes; the mutant runs use this, since a
# one-line fault changes only a few of the files of their model. Every
# other compile runs unchanged.
cache=$1
what=$2
shift 2

out=
source=
previous=
for arg in "$@"; do
  [ "$previous" = -o ] && out=$arg
  previous=$arg
  source=$arg
done
[ -f "$source" ] || exec "$@"

case $what:$source in
  *:*/include/verilated*.cpp)
    text=$(stat -c %Y "$source")
    ;;
  all:V*.cpp)
    out=${out:-${source%.cpp}.o}
    text=$(cat "$source" ./*.h $(sed -n 's/^#include "\(V[^"/]*\.cpp\)"$/\1/p' "$source") | md5sum)
    ;;
  *)
    exec "$@"
    ;;
esac
[ -n "$out" ] || exec "$@"

key=$({ printf '%s\n' "$@"; "$1" --version; echo "$text"; } | md5sum | cut -d' ' -f1)
if [ -f "$cache/$key.o" ]; then
  cp "$cache/$key.o" "$out"
  exit
fi
"$@" || exit
mkdir -p "$cache"
cp "$out" "$cache/$key.o.$$" && mv "$cache/$key.o.$$" "$cache/$key.o"
