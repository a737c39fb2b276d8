#!/usr/bin/env bash
# Builds the top-level testbench per variant and runs every test in dv/tests/tests.list.
# A failing test named in the README's known-issues list is reported but does not fail the run.
set -u
build=${BUILD:-build}/top
jobs=${JOBS:-$(nproc)}
list=dv/tests/tests.list
mkdir -p "$build"

known=$(sed -n '/^## Known issues/,/^## /p' README.md | grep -o '`[a-z0-9_]*`' | tr -d '`' | sort -u)

declare -A built
passed=0
failed=0
known_failed=0
while read -r name variant args; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  [[ -n "${TESTS:-}" && ! "$name" =~ ^(${TESTS})$ ]] && continue
  if [[ -z "${built[$variant]:-}" ]]; then
    param=0
    [[ "$variant" == md ]] && param=1
    if ! verilator --binary --timing --assert -j "$jobs" -Wno-fatal -Wno-lint -Wno-style \
        --x-assign unique --x-initial unique --coverage-user \
        -GVARIANT=$param --Mdir "$build/$variant" -f "rtl/wf_$variant.f" -f rtl/wf_chk.f -f dv/tb/tb.f \
        --top-module tb_top -o tb > "$build/$variant.build.log" 2>&1; then
      tail -30 "$build/$variant.build.log"
      echo "top-level testbench for $variant does not build"
      echo "0 passed, 1 failed"
      exit 1
    fi
    built[$variant]=1
  fi
  log="$build/$name.log"
  # shellcheck disable=SC2086
  timeout 600 "$build/$variant/tb" +test="$name" $args +verilator+rand+reset+2 > "$log" 2>&1
  result=$(grep -m1 '^RESULT ' "$log")
  if [[ "$result" == "RESULT $name PASS"* ]]; then
    passed=$((passed + 1))
    echo "PASS  $name"
    grep '^MEASURE ' "$log" | sed 's/^/      /'
  elif grep -qx "$name" <<< "$known"; then
    known_failed=$((known_failed + 1))
    echo "KNOWN $name (${result:-no result line})"
  else
    failed=$((failed + 1))
    echo "FAIL  $name (${result:-no result line})"
  fi
done < "$list"

echo "known issues failing: $known_failed"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
