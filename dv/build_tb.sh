#!/usr/bin/env bash
# Verilates a testbench into <folder> and compiles only the C++ files that changed since the last build there.
# Usage: dv/build_tb.sh <folder> <verilator arguments>
# JOBS=0 takes the compile jobs from the calling make's jobserver.
set -eu
obj=$1
shift
generated=$obj.gen

# Wall and CPU time of a step, on stderr, where the CI timing finds it in the build log
timed() {
  local TIMEFORMAT="$1: %R s wall, %U s user, %S s system"
  shift
  time "$@"
}

# Functions are split at 1,000 statements and files at 20,000. gcc's time grows faster than the size
# of a function, and one clocked function of the MD slice otherwise held a file that took longer to
# compile than all the others together. Every file loads the precompiled header of the whole model
# (about 100 MB), so the files are not split finer than that.
rm -rf "$generated"
timed verilate verilator --cc --exe --main --prefix Vtb -o tb -f dv/sim.vc --output-split 20000 \
  --output-split-cfuncs 1000 --Mdir "$generated" "$@"

# Keep the old time stamp of every unchanged file, so make recompiles only what the change touched. A
# mutant copy starts from the clean build's folder and so costs one or two object files.
mkdir -p "$obj"
for file in "$generated"/*; do
  cmp -s "$file" "$obj/${file##*/}" || cp "$file" "$obj/"
done
rm -rf "$generated"

# Each test module of the top-level testbench runs its tests from one initial block, which becomes
# one coroutine with all of its tests inlined, up to 48 MB of C++ in one file. gcc takes about four
# times as long over such a function at -Os as at -O0, and the tests spend their time in the design,
# so coroutine files over 2 MB are built without optimization. They take the precompiled header of
# the slow files, which is also built at -O0, because gcc refuses a header built at another level.
# A unit testbench's coroutine is split over files of at most about 1 MB, which stay at -O1: the
# memory interface's checks run in a fifth of the time there for the same compile time. The other
# files are built at -O1 in place of Verilator's -Os, which takes a sixth less time and runs as
# fast. OPT_FAST, when set, replaces -O1.
: > "$obj/unoptimized.mk"
echo "OPT_FAST := ${OPT_FAST:--O1}" >> "$obj/unoptimized.mk"
for file in $(find "$obj" -maxdepth 1 -name '*.cpp' -size +2M -exec grep -l '_eval_initial__TOP__Vtiming' {} +); do
  name=$(basename "$file" .cpp)
  printf '%s.o: OPT_FAST := -O0\n%s.o: VK_PCH_I_FAST = $(VK_PCH_I_SLOW)\n%s.o: $(VK_PCH_H).slow.gch\n' \
    "$name" "$name" "$name" >> "$obj/unoptimized.mk"
done

jobs=(-j "${JOBS:-2}")
[[ "${JOBS:-2}" == 0 ]] && jobs=()
timed compile make -s -C "$obj" -f Vtb.mk -f unoptimized.mk "${jobs[@]}"
