#!/usr/bin/env bash
# Verilator with reuse of unchanged objects

set -u

"${VERILATOR_REAL:-verilator}" "$@" || exit

# Find the output folder of a C++ run
mdir=
while [ $# -gt 0 ]; do
  [ "$1" = -Mdir ] && mdir=$2
  shift
done
reference=${MUTANT_OBJECTS:-}
[ -n "$mdir" ] && [ -n "$reference" ] && [ -d "$reference" ] || exit 0

# Reuse nothing unless every header matches, because each object includes them
for header in "$mdir"/*.h; do
  cmp -s "$header" "$reference/$(basename "$header")" || exit 0
done
[ "$(ls "$mdir"/*.h | wc -l)" = "$(ls "$reference"/*.h | wc -l)" ] || exit 0

# Take the precompiled headers first, so that the objects copied after them stay newer
for gch in "$reference"/*.gch; do
  [ -f "$gch" ] && cp "$gch" "$mdir/"
done

# Copy the object of every source that is unchanged
reused=0
for source in "$mdir"/*.cpp; do
  name=$(basename "$source" .cpp)
  if [ -f "$reference/$name.o" ] && cmp -s "$source" "$reference/$name.cpp"; then
    cp "$reference/$name.o" "$mdir/"
    [ -f "$reference/$name.d" ] && cp "$reference/$name.d" "$mdir/"
    reused=$((reused + 1))
  fi
done

# Copy the runtime library objects, which depend only on Verilator and the flags
for object in "$reference"/verilated*.o; do
  [ -f "$object" ] && cp "$object" "$mdir/" && reused=$((reused + 1))
done
echo "verilator_reuse: reused $reused objects of $reference"
