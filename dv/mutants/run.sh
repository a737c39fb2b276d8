#!/usr/bin/env bash
# Applies each mutant of mutants.tsv to a copy of the tree and runs the test named in its row.
# These are deliberate test bugs; the product RTL is never changed. A mutant is killed when
# its test fails (a check, an assertion or the cycle watchdog); a build error or a wall-clock
# time-out is no kill. Rows whose test is <unit>:eqy are proved by eqy.sh instead.
# Usage: dv/mutants/run.sh [unit ...] (default: dv/mutants/units.ci)
set -u
table=dv/mutants/mutants.tsv
build_root=$(realpath -m "${BUILD:-build}")
build=$build_root/mutants
units=$(printf "%s\n" ${*:-$(grep -v "^#" dv/mutants/units.ci)})
parallel=${MUTANT_JOBS:-4}
mkdir -p "$build"
if [[ $(grep -c '^M' dv/mutants/waivers.tsv) -gt 2 ]]; then
  echo "mutants: more than two waivers in dv/mutants/waivers.tsv"
  exit 1
fi

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local work=$build/$id
  local current indent unit status
  rm -rf "$work"
  mkdir -p "$work/build"
  cp -r rtl dv syn Makefile README.md "$work"/

  # A line that moved is found again by its text, the nearest match to its drawn number
  current=$(sed -n "${line}p" "$file" | sed 's/^\s*//')
  if [[ "$current" != "$old" ]]; then
    line=$(grep -nF -- "$old" "$file" | cut -d: -f1 |
      awk -v want="$line" '{d = $1 - want; d = d < 0 ? -d : d; if (NR == 1 || d < best) {best = d; hit = $1}} END {print hit}')
    if [[ -z "$line" ]]; then
      echo "GONE     $id $file"
      return
    fi
  fi
  indent=$(sed -n "${line}p" "$file" | grep -oP '^\s*')
  NEW="$indent$new" LINE=$line perl -i -pe '$_ = "$ENV{NEW}\n" if $. == $ENV{LINE}' "$work/$file"

  # The clean build's objects seed the copy, so the mutant costs only the files its line reaches
  unit=${test%%:*}
  if [[ "$unit" == top ]]; then
    mkdir -p "$work/build/top"
    for variant in sf md; do
      [[ -d "$build_root/top/$variant" ]] && cp -a "$build_root/top/$variant" "$work/build/top/"
    done
    timeout 1800 env BUILD="$work/build" JOBS=2 TEST_JOBS=2 TESTS="${test#top:}" \
      bash -c "cd '$work' && dv/run_tests.sh" > "$work/run.log" 2>&1
    status=$?
    if grep -q 'does not build' "$work/run.log"; then
      echo "NOBUILD  $id $file:$line"
      return
    fi
  else
    mkdir -p "$work/build/unit/$unit"
    [[ -d "$build_root/unit/$unit/obj" ]] && cp -a "$build_root/unit/$unit/obj" "$work/build/unit/$unit/"
    if ! timeout 1800 make -C "$work" BUILD="$work/build" JOBS=2 "build-unit-$unit" > "$work/build.log" 2>&1; then
      echo "NOBUILD  $id $file:$line"
      return
    fi
    timeout 1800 make -C "$work" BUILD="$work/build" "run-unit-$unit" > "$work/run.log" 2>&1
    status=$?
  fi

  if [[ $status -eq 124 ]]; then
    echo "TIMEOUT  $id $file:$line"
  elif [[ $status -ne 0 ]]; then
    echo "KILLED   $id $file:$line by $test"
  else
    echo "SURVIVED $id $file:$line by $test"
  fi
  rm -rf "$work/build"
}
export -f run_one
export build build_root

# Rows start in the order of their units in the list, so the slow unit testbenches listed first
# do not end the run alone
results=$(grep '^M' "$table" | while IFS=$'\t' read -r id file line class old new test; do
  [[ "$test" == *:eqy ]] && continue
  rank=$(grep -nwx -- "${test%%:*}" <<< "$units" | cut -d: -f1)
  [[ -n "$rank" ]] && printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$rank" "$id" "$file" "$line" "$old" "$new" "$test"
done | sort -t$'\t' -k1,1n -s | while IFS=$'\t' read -r rank id file line old new test; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 6 -P "$parallel" bash -c 'run_one "$@"' _)
sort <<< "$results"
killed=$(grep -c '^KILLED' <<< "$results")
other=$(grep -vc -e '^KILLED' -e '^$' <<< "$results")
# Survivors named in the README's known-issues list or waived in waivers.tsv are reported but do not
# fail the run
known=$({
  sed -n '/^## Known issues/,/^## /p' README.md | grep -o '`M[0-9]*`' | tr -d '`'
  grep -o '^M[0-9]*' dv/mutants/waivers.tsv
})
unknown=$(grep -v -e '^KILLED' -e '^$' <<< "$results" | awk '{print $2}' | grep -vxF -f <(echo "${known:-none}") | wc -l)
echo "mutants: $killed killed, $other not killed, $((other - unknown)) of them known issues"
[[ $unknown -eq 0 && $killed -gt 0 ]]
