#!/usr/bin/env bash
# Verilates a testbench into <folder> and compiles only the C++ files that changed since the last build there.
# Usage: dv/build_tb.sh <folder> <verilator arguments>
set -eu
obj=$1
shift
generated=$obj.gen

rm -rf "$generated"
verilator --cc --exe --main --prefix Vtb -o tb -f dv/sim.vc --Mdir "$generated" "$@"

# Keep the old time stamp of every unchanged file, so make recompiles only what the change touched. A
# mutant copy starts from the clean build's folder and so costs one or two object files.
mkdir -p "$obj"
for file in "$generated"/*; do
  cmp -s "$file" "$obj/${file##*/}" || cp "$file" "$obj/"
done
rm -rf "$generated"

# The coroutine of the initial block that runs the tests has every test task inlined into one
# function, which gcc needs more than half an hour to optimize. We build its file without
# optimization and without the precompiled header, which carries the optimized flags.
: > "$obj/unoptimized.mk"
for file in $(grep -l '_eval_initial__TOP__Vtiming' "$obj"/*.cpp); do
  name=$(basename "$file" .cpp)
  printf '%s.o: OPT_FAST := -O0\n%s.o: VK_PCH_I_FAST :=\n' "$name" "$name" >> "$obj/unoptimized.mk"
done

make -s -C "$obj" -f Vtb.mk -f unoptimized.mk -j "${JOBS:-2}"
