#!/usr/bin/env bash
# Top-level tests of dv/tests/tests.list: one testbench build per variant, then the tests spread over the cores.
# WF_CONFIG=small builds the slice from the small configuration's file lists in rtl/cfg/, in top_small/.
# A failing test whose name opens an item of the README's known-issues list (in backquotes right after
# "- ") is reported but does not fail the run. A line "@skip <variant> <reason>" in the list skips
# every test of that variant and prints the reason.
set -u
build=$(realpath -m "${BUILD:-build}/top${WF_CONFIG:+_$WF_CONFIG}")
jobs=${JOBS:-$(nproc)}
test_jobs=${TEST_JOBS:-$(nproc)}
list=dv/tests/tests.list

run_one() {
  local name=$1 variant=$2
  local start
  shift 2
  rm -f "$build/cov/$name.dat"
  start=$(date +%s)
  timeout 600 "$build/$variant/tb" +test="$name" "$@" +verilator+rand+reset+2 \
    +verilator+coverage+file+"$build/cov/$name.dat" > "$build/$name.log" 2>&1
  echo "$name $(($(date +%s) - start))" > "$build/time/$name"
}

# One variant: its build, instrumented for line and branch coverage, then its tests, each of which
# writes its own coverage data. The make below starts one of these per variant.
if [[ "${1:-}" == --variant ]]; then
  variant=$2
  param=0
  [[ "$variant" == md ]] && param=1
  flist=rtl/wf_$variant.f
  [[ -n "${WF_CONFIG:-}" ]] && flist=rtl/cfg/wf_${variant}_$WF_CONFIG.f
  rm -f "$build/$variant.built"
  JOBS=0 dv/build_tb.sh "$build/$variant" --coverage-line --coverage-user dv/coverage/tb.vlt -GVARIANT=$param \
    -f "$flist" -f rtl/wf_chk.f -f dv/tb/tb.f --top-module tb_top > "$build/$variant.build.log" 2>&1 ||
    exit 0
  touch "$build/$variant.built"
  export -f run_one
  export build
  awk -v variant="$variant" '$2 == variant' "$build/selected.txt" | xargs -P "$test_jobs" -L 1 bash -c 'run_one "$@"' _
  exit 0
fi

mkdir -p "$build"
known=$(sed -n '/^## Known issues/,/^## /s/^- `\([a-z0-9_]*\)`.*/\1/p' README.md | sort -u)

# Selection
declare -A skip_reason
while read -r name variant reason; do
  [[ "$name" == @skip ]] && skip_reason[$variant]=$reason
done < "$list"

selected=()
skipped=0
declare -A needed
while read -r name variant args; do
  [[ -z "$name" || "$name" == \#* || "$name" == @* ]] && continue
  [[ -n "${TESTS:-}" && ! "$name" =~ ^(${TESTS})$ ]] && continue
  if [[ -n "${skip_reason[$variant]:-}" ]]; then
    echo "SKIP  $name (${skip_reason[$variant]})"
    skipped=$((skipped + 1))
    continue
  fi
  selected+=("$name $variant $args")
  needed[$variant]=1
done < "$list"
if [[ ${#selected[@]} -eq 0 ]]; then
  echo "no test to run: the list or TESTS='${TESTS:-}' selects none"
  echo "0 passed, 1 failed"
  exit 1
fi

# The variants side by side. Their builds share one pool of JOBS compile jobs through make's
# jobserver, so the build still running gets the jobs the other has finished with, and each
# variant's tests start as soon as its own build is done (the SF tests run while MD compiles).
mkdir -p "$build/cov" "$build/time"
printf '%s\n' "${selected[@]}" > "$build/selected.txt"
{
  echo "all: ${!needed[*]}"
  for variant in "${!needed[@]}"; do
    printf '%s:\n\t+@"%s" --variant %s\n' "$variant" "$(realpath "$0")" "$variant"
  done
  echo ".PHONY: all ${!needed[*]}"
} > "$build/variants.mk"
make -s -j "$jobs" -f "$build/variants.mk" all

for variant in "${!needed[@]}"; do
  if [[ ! -f "$build/$variant.built" ]]; then
    tail -30 "$build/$variant.build.log"
    echo "top-level testbench for $variant does not build"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

# Results in list order
passed=0
failed=0
known_failed=0
for line in "${selected[@]}"; do
  name=${line%% *}
  result=$(grep -m1 '^RESULT ' "$build/$name.log")
  if [[ "$result" == "RESULT $name PASS"* ]]; then
    passed=$((passed + 1))
    echo "PASS  $name"
    grep '^MEASURE ' "$build/$name.log" | sed 's/^/      /'
  elif grep -qx "$name" <<< "$known"; then
    known_failed=$((known_failed + 1))
    echo "KNOWN $name (${result:-no result line})"
  else
    failed=$((failed + 1))
    echo "FAIL  $name (${result:-no result line})"
  fi
done

echo "known issues failing: $known_failed"
echo "skipped: $skipped"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
