#!/usr/bin/env bash
# Applies each mutant of mutants.tsv to a copy of the tree and runs the test named in its row.
# A mutant is killed when that test fails; a build error is not a kill.
# Usage: dv/mutants/run.sh [unit ...]  (default: the units listed in dv/mutants/units.ci)
set -u
table=dv/mutants/mutants.tsv
build=${BUILD:-build}/mutants
units=${*:-$(grep -v '^#' dv/mutants/units.ci)}
mkdir -p "$build"
killed=0
survived=0
broken=0
while IFS=$'\t' read -r id file line class old new test; do
  [[ "$id" == id ]] && continue
  grep -qw -- "$test" <<< "$units" || continue
  work="$build/$id"
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl dv Makefile README.md "$work"/
  current=$(sed -n "${line}p" "$file" | sed 's/^\s*//')
  if [[ "$current" != "$old" ]]; then
    echo "GONE     $id $file:$line (line changed)"
    broken=$((broken + 1))
    continue
  fi
  indent=$(sed -n "${line}p" "$file" | grep -oP '^\s*')
  NEW="$indent$new" perl -i -pe "\$_ = \"\$ENV{NEW}\\n\" if \$. == $line" "$work/$file"
  if [[ "$test" == top ]]; then
    target=top-tests
  else
    target=unit-$test
  fi
  timeout 1200 make -C "$work" BUILD="$work/build" "$target" > "$work/run.log" 2>&1
  status=$?
  if [[ $status -eq 124 ]]; then
    echo "TIMEOUT  $id $file:$line (wall clock, not a kill)"
    survived=$((survived + 1))
  elif grep -q -e 'does not build' -e '%Error' "$work/run.log" && ! grep -q -e ' failed' -e 'FAIL' "$work/run.log"; then
    echo "NOBUILD  $id $file:$line"
    broken=$((broken + 1))
  elif [[ $status -ne 0 ]]; then
    echo "KILLED   $id $file:$line by $test"
    killed=$((killed + 1))
  else
    echo "SURVIVED $id $file:$line ($test)"
    survived=$((survived + 1))
  fi
done < "$table"
echo "mutants: $killed killed, $survived survived, $broken not built or gone"
[[ $survived -eq 0 && $broken -eq 0 ]]
