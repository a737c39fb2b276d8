#!/usr/bin/env bash
# Top-level tests of dv/tests/tests.list: one testbench build per variant, then the tests spread over the cores.
# A failing test named in the README's known-issues list is reported but does not fail the run. A line
# "@skip <variant> <reason>" in the list skips every test of that variant and prints the reason.
set -u
build=$(realpath -m "${BUILD:-build}/top")
jobs=${JOBS:-$(nproc)}
test_jobs=${TEST_JOBS:-$(nproc)}
list=dv/tests/tests.list
mkdir -p "$build"

known=$(sed -n '/^## Known issues/,/^## /p' README.md | grep -o '`[a-z0-9_]*`' | tr -d '`' | sort -u)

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

# One build per variant, the variants side by side and sharing the jobs. The build is instrumented for
# line and branch coverage, and every test writes its own data for make coverage.
declare -A builder
variant_jobs=$((jobs / ${#needed[@]}))
[[ $variant_jobs -lt 1 ]] && variant_jobs=1
for variant in "${!needed[@]}"; do
  param=0
  [[ "$variant" == md ]] && param=1
  JOBS=$variant_jobs dv/build_tb.sh "$build/$variant" --coverage-line --coverage-user dv/coverage/tb.vlt -GVARIANT=$param \
    -f "rtl/wf_$variant.f" -f rtl/wf_chk.f -f dv/tb/tb.f --top-module tb_top > "$build/$variant.build.log" 2>&1 &
  builder[$variant]=$!
done
for variant in "${!builder[@]}"; do
  if ! wait "${builder[$variant]}"; then
    wait
    tail -30 "$build/$variant.build.log"
    echo "top-level testbench for $variant does not build"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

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
export -f run_one
export build
mkdir -p "$build/cov" "$build/time"

printf '%s\n' "${selected[@]}" | xargs -P "$test_jobs" -L 1 bash -c 'run_one "$@"' _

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
