#!/usr/bin/env bash
# Wall and CPU time of each part of make ci, run one after another
set -u
build=$(realpath -m "${BUILD:-build}")
jobs=${JOBS:-$(nproc)}
out=$build/ci-times
rm -rf "$out"
mkdir -p "$out"
failed=()
rows=()

# One part and everything it starts. Bash's time counts the CPU of the waited-for children, which
# covers the compilers and simulators below make.
part() {
  local name=$1 wall user system
  local TIMEFORMAT='%R %U %S'
  shift
  { time "$@" > "$out/$name.log" 2>&1; } 2> "$out/$name.time" || failed+=("$name")
  read -r wall user system < "$out/$name.time"
  rows+=("$name|$wall|$(awk -v u="$user" -v s="$system" 'BEGIN {print u + s}')")
}

# The steps that dv/build_tb.sh logs for one top-level variant, and the sum of its test times
top_rows() {
  local variant=$1 step wall user system count seconds
  for step in verilate compile; do
    read -r wall user system < <(sed -n "s/^$step: \([0-9.]*\) s wall, \([0-9.]*\) s user, \([0-9.]*\) s system/\1 \2 \3/p" \
      "$build/top/$variant.build.log")
    [[ -n "${wall:-}" ]] && rows+=("  $step $variant|$wall|$(awk -v u="$user" -v s="$system" 'BEGIN {print u + s}')")
  done
  # a test is one single-threaded process, so its wall time is its CPU time
  read -r count seconds < <(awk -v variant="$variant" '$2 == variant {print $1}' "$build/top/selected.txt" |
    while read -r name; do cat "$build/top/time/$name" 2>/dev/null; done |
    awk '{n++; s += $2} END {print n + 0, s + 0}')
  rows+=("  $count $variant tests||$seconds")
}

# The mutants' testbench builds, summed over their copies, and the runs as the rest of the part
mutant_rows() {
  local logs builds total
  logs=$(ls "$build"/mutants/*/build.log 2> /dev/null)
  builds=$(cat $logs /dev/null | sed -n 's/^\(verilate\|compile\): [0-9.]* s wall, \([0-9.]*\) s user, \([0-9.]*\) s system/\2 \3/p' |
    awk '{s += $1 + $2} END {print s + 0}')
  total=$(awk -F'|' '$1 == "mutants-run" {print $3}' <(printf '%s\n' "${rows[@]}"))
  rows+=("  $(wc -w <<< "$logs") mutant builds||$builds")
  rows+=("  mutant and clean runs||$(awk -v t="${total:-0}" -v b="$builds" 'BEGIN {print t - b}')")
}

make_part() {
  part "$1" make --no-print-directory BUILD="$build" JOBS="$jobs" TOP_JOBS="$jobs" "$@"
}

# PARTS picks some of them, for example to time two parts side by side in two build folders
for name in ${PARTS:-mutants-run mutants-eqy lint elab ref-model-selftest unit-tests top-tests coverage formal}; do
  make_part "$name"
  case $name in
    mutants-run) mutant_rows ;;
    top-tests)
      top_rows sf
      top_rows md
      ;;
  esac
done

{
  printf '%-24s %10s %10s\n' part "wall s" "CPU s"
  for row in "${rows[@]}"; do
    IFS='|' read -r name wall cpu <<< "$row"
    printf '%-24s %10s %10s\n' "$name" "$wall" "$cpu"
  done
  printf '%s\n' "${rows[@]}" | awk -F'|' '$1 !~ /^ / {w += $2; c += $3} END {printf "%-24s %10.0f %10.0f\n", "total", w, c}'
  echo "on $(nproc) cores with JOBS=$jobs"
  [[ ${#failed[@]} -eq 0 ]] || echo "failed: ${failed[*]}"
} | tee "$out/table.txt"
[[ ${#failed[@]} -eq 0 ]]
