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
tree=$(pwd)
self=$(realpath "$0")

# The line of a row as it stands, found again by its text when it moved (the nearest match to its
# drawn number), or nothing when the text is gone
locate() {
  local file=$1 line=$2 old=$3 current
  current=$(sed -n "${line}p" "$file" | sed 's/^\s*//')
  if [[ "$current" == "$old" ]]; then
    echo "$line"
    return
  fi
  grep -nF -- "$old" "$file" | cut -d: -f1 |
    awk -v want="$line" '{d = $1 - want; d = d < 0 ? -d : d; if (NR == 1 || d < best) {best = d; hit = $1}} END {print hit}'
}

# The row's line written so that the copy takes the new text only in a run given +mutant_<id>, and
# the old text otherwise. Prints nothing for a line of another form, which then gets a copy of its own.
# The switch is a package bit set once from the plusarg, so that the expression does not scan the
# arguments each time it is evaluated.
switched() {
  OLD=$1 NEW=$2 ID=$3 perl -e '
    my ($old, $new, $id) = @ENV{qw(OLD NEW ID)};
    my $on = "wf_mutant_pkg::${id}_on";
    my $lhs = qr/[A-Za-z_][\w.]*(?:\[[^\]]*\])*(?:\.\w+(?:\[[^\]]*\])*)*/;
    if ($old =~ /^assign\s+($lhs)\s*=\s*(.*);$/) {
      my ($target, $was) = ($1, $2);
      print "assign $target = $on ? ($1) : ($was);\n" if $new =~ /^assign\s+\Q$target\E\s*=\s*(.*);$/;
    } elsif ($old =~ /^((?:end\s+else\s+)?if\s*)\((.*)\)(\s*begin)?$/) {
      my ($head, $was, $tail) = ($1, $2, $3 // "");
      print "$head($on ? ($1) : ($was))$tail\n" if $new =~ /^\Q$head\E\((.*)\)\Q$tail\E$/;
    } elsif ($old =~ /^$lhs\s*<?=(?!=).*;$/ && $new =~ /^$lhs\s*<?=(?!=).*;$/) {
      print "begin if ($on) $new else $old end\n";
    } elsif ($old =~ /^[!~(].*;$/ && $new =~ /^[!~(].*;$/) {
      s/;$// for $old, $new;
      print "($on ? ($new) : ($old));\n";
    }'
}

# Replaces one line of a copy, keeping the line's indent
put_line() {
  local copy=$1 file=$2 line=$3 text=$4 indent
  indent=$(sed -n "${line}p" "$tree/$file" | grep -oP '^\s*')
  NEW="$indent$text" LINE=$line perl -i -pe '$_ = "$ENV{NEW}\n" if $. == $ENV{LINE}' "$copy/$file"
}

new_copy() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r "$tree/rtl" "$tree/dv" "$tree/sw" "$tree/syn" "$tree/Makefile" "$tree/README.md" "$1"/
}

# A unit testbench built from a copy, without coverage, which a kill does not need
build_unit() {
  local copy=$1 unit=$2
  shift 2
  (cd "$copy" && JOBS=0 timeout 1800 dv/build_tb.sh "$copy/obj" dv/coverage/tb.vlt "$@" \
    -f "dv/unit/$unit/$unit.f" --top-module "tb_wf_$unit") > "$copy/build.log" 2>&1
}

# The unit's own pass line, as make run-unit asks for it
unit_passed() {
  grep -q "^$1: [0-9]* passed, 0 failed" "$2"
}

# The line that a unit testbench prints when it adds to a failure count that is never cleared, so
# that the first such line fails the run: a failed check, or in fabric and tracker, whose check
# counts start again with each test, a failed test
declare -A first_failure=(
  [atomic]='^FAIL cycle [0-9]+: '
  [data_buf]='^FAIL @[0-9]+: '
  [dir_pipe]='^[0-9]+ FAIL '
  [fabric]='^\[[0-9]+\] fail '
  [io_order]='^FAIL cycle [0-9]+: '
  [md]='^FAIL @[0-9]+: '
  [mem_if]='^FAIL @[0-9]+: '
  [secded]='^FAIL '
  [tracker]='^FAIL [a-z0-9_]+ \([0-9]+ errors\)$'
)

# Runs a unit testbench in a copy. A run that prints one of those lines is stopped there, because its
# test can no longer pass, and a mutant that stalls the unit would otherwise wait for the watchdog.
# The log is written line by line so that the line is seen when it is printed.
run_unit() {
  local copy=$1 unit=$2 log=$3 pid status
  shift 3
  rm -f "$log.stopped"
  (cd "$copy" && exec timeout 1800 stdbuf -oL obj/tb "$@") > "$log" 2>&1 &
  pid=$!
  if [[ -n "${first_failure[$unit]:-}" ]]; then
    (tail -n +1 --pid="$pid" -F "$log" 2> /dev/null | grep -qm1 -E "${first_failure[$unit]}" &&
      touch "$log.stopped" && kill "$pid" 2> /dev/null) &
  fi
  wait "$pid"
  status=$?
  wait
  [[ -f "$log.stopped" ]] && status=1
  return $status
}

# Verdict of a finished run from its exit status and whether its test failed
verdict() {
  local id=$1 where=$2 test=$3 status=$4 failed=$5
  if [[ $status -eq 124 ]]; then
    echo "TIMEOUT  $id $where"
  elif [[ $failed -eq 0 ]]; then
    echo "SURVIVED $id $where by $test"
  else
    echo "KILLED   $id $where by $test"
  fi
}

# One unit's copy with every one of its switched rows in it, built once
if [[ "${1:-}" == --build ]]; then
  unit=$2
  copy=$build/$unit
  new_copy "$copy"
  echo "package wf_mutant_pkg;" > "$copy/wf_mutant_pkg.sv"
  while IFS=$'\t' read -r id file line old new test text; do
    put_line "$copy" "$file" "$line" "$text"
    echo "  bit ${id}_on = \$test\$plusargs(\"mutant_$id\");" >> "$copy/wf_mutant_pkg.sv"
  done < <(awk -F'\t' -v unit="$unit" '$6 == unit && $7 != ""' "$build/rows.tsv")
  echo "endpackage" >> "$copy/wf_mutant_pkg.sv"
  build_unit "$copy" "$unit" wf_mutant_pkg.sv && [[ -x "$copy/obj/tb" ]] && touch "$copy/built"
  exit 0
fi

# The unit's test on that copy with no mutant named, which must pass for its kills to count
if [[ "${1:-}" == --base ]]; then
  unit=$2
  copy=$build/$unit
  [[ -f "$copy/built" ]] || exit 0
  (cd "$copy" && timeout 1800 obj/tb > base.log 2>&1)
  unit_passed "$unit" "$copy/base.log" && touch "$copy/base.passed"
  exit 0
fi

# One row: a run of its unit's copy, or a copy of its own for a top-level test or a line that has no
# switched form
if [[ "${1:-}" == --row ]]; then
  id=$2
  IFS=$'\t' read -r id file line old new test text < <(awk -F'\t' -v id="$id" '$1 == id' "$build/rows.tsv")
  unit=${test%%:*}
  where=$file:$line
  result=$build/$id.result
  if [[ -n "$text" ]]; then
    copy=$build/$unit
    if [[ ! -f "$copy/built" ]]; then
      echo "NOBUILD  $id $where (the unit's switched copy does not build)" > "$result"
      exit 0
    fi
    run_unit "$copy" "$unit" "$copy/$id.log" "+mutant_$id"
    status=$?
    unit_passed "$unit" "$copy/$id.log"
    verdict "$id" "$where" "$test" "$status" $? > "$result"
    exit 0
  fi

  copy=$build/$id
  new_copy "$copy"
  put_line "$copy" "$file" "$line" "$new"
  if [[ "$unit" == top ]]; then
    # The clean top-level build seeds the copy, so the mutant costs only the files its line reaches
    mkdir -p "$copy/build/top"
    for variant in sf md; do
      [[ -d "$build_root/top/$variant" ]] && cp -a "$build_root/top/$variant" "$copy/build/top/"
    done
    (cd "$copy" && timeout 1800 env BUILD="$copy/build" JOBS=2 TEST_JOBS=2 TESTS="${test#top:}" \
      dv/run_tests.sh) > "$copy/run.log" 2>&1
    status=$?
    if grep -q 'does not build' "$copy/run.log"; then
      echo "NOBUILD  $id $where" > "$result"
    else
      verdict "$id" "$where" "$test" "$status" $((status != 0)) > "$result"
    fi
  elif ! build_unit "$copy" "$unit" || [[ ! -x "$copy/obj/tb" ]]; then
    echo "NOBUILD  $id $where" > "$result"
  else
    run_unit "$copy" "$unit" "$copy/run.log"
    status=$?
    unit_passed "$unit" "$copy/run.log"
    verdict "$id" "$where" "$test" "$status" $? > "$result"
  fi
  rm -rf "$copy/build" "$copy/obj"
  exit 0
fi

units=$(printf "%s\n" ${*:-$(grep -v "^#" dv/mutants/units.ci)})
rm -rf "$build"
mkdir -p "$build"
if [[ $(grep -c '^M' dv/mutants/waivers.tsv) -gt 2 ]]; then
  echo "mutants: more than two waivers in dv/mutants/waivers.tsv"
  exit 1
fi

# Rows of the selected units, in the order of their units in the list
grep '^M' "$table" | while IFS=$'\t' read -r id file line class old new test; do
  [[ "$test" == *:eqy ]] && continue
  rank=$(grep -nwx -- "${test%%:*}" <<< "$units" | cut -d: -f1)
  [[ -n "$rank" ]] && printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$rank" "$id" "$file" "$line" "$old" "$new" "$test"
done | sort -t$'\t' -k1,1n -s | cut -f2- > "$build/drawn.tsv"

# A line that two rows share is switched for the first of them only
: > "$build/rows.tsv"
declare -A taken
while IFS=$'\t' read -r id file line old new test; do
  line=$(locate "$file" "$line" "$old")
  if [[ -z "$line" ]]; then
    echo "GONE     $id $file" > "$build/$id.result"
    continue
  fi
  text=""
  if [[ "$test" != top:* && -z "${taken[$test:$file:$line]:-}" ]]; then
    text=$(switched "$old" "$new" "$id")
    [[ -n "$text" ]] && taken[$test:$file:$line]=$id
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$old" "$new" "$test" "$text" >> "$build/rows.tsv"
done < "$build/drawn.tsv"

# Every unit's copy is built once and its rows run as soon as it is built. Under make ci this make
# takes its jobs, and the compile jobs of the builds, from make ci's own pool, which make 4.4 hands
# to every recipe as a named pipe.
{
  echo "all: $(cut -f1 "$build/rows.tsv" | paste -sd' ') $(awk -F'\t' '$7 != "" {print "base-" $6}' "$build/rows.tsv" | sort -u | paste -sd' ')"
  awk -F'\t' '$7 != "" {print $6}' "$build/rows.tsv" | sort -u | while read -r unit; do
    printf 'build-%s:\n\t+@"%s" --build %s\n' "$unit" "$self" "$unit"
    printf 'base-%s: build-%s\n\t+@"%s" --base %s\n' "$unit" "$unit" "$self" "$unit"
  done
  while IFS=$'\t' read -r id file line old new test text; do
    if [[ -n "$text" ]]; then
      printf '%s: build-%s\n' "$id" "$test"
    else
      printf '%s:\n' "$id"
    fi
    printf '\t+@"%s" --row %s\n' "$self" "$id"
  done < "$build/rows.tsv"
  echo ".PHONY: all $(cut -f1 "$build/rows.tsv" | paste -sd' ') $(awk -F'\t' '$7 != "" {print "build-" $6, "base-" $6}' "$build/rows.tsv" | sort -u | paste -sd' ')"
} > "$build/rows.mk"
export BUILD="$build_root"
if [[ "${MAKEFLAGS:-}" == *jobserver-auth=fifo:* ]]; then
  make -s -f "$build/rows.mk" all
else
  make -s -j "${MUTANT_JOBS:-$(nproc)}" -f "$build/rows.mk" all
fi

# A unit's kills count only when its switched copy passes the unit's test with no mutant named
results=$(for result in "$build"/*.result; do
  [[ -f "$result" ]] || continue
  read -r kind id rest < "$result"
  unit=$(awk -F'\t' -v id="$id" '$1 == id && $7 != "" {print $6}' "$build/rows.tsv")
  if [[ -n "$unit" && "$kind" == KILLED && ! -f "$build/$unit/base.passed" ]]; then
    echo "NOBASE   $id $rest (the unit's switched copy fails its test with no mutant named)"
  else
    cat "$result"
  fi
done)
for id in $(cut -f1 "$build/drawn.tsv"); do
  [[ -f "$build/$id.result" ]] || results+=$'\n'"NORESULT $id"
done
sort <<< "$results" | sed '/^$/d'
killed=$(grep -c '^KILLED' <<< "$results")
other=$(grep -vc -e '^KILLED' -e '^$' <<< "$results")
# Survivors whose id opens an item of the README's known-issues list (in backquotes right after
# "- ") or waived in waivers.tsv are reported but do not fail the run
known=$({
  sed -n '/^## Known issues/,/^## /s/^- `\(M[0-9]*\)`.*/\1/p' README.md
  grep -o '^M[0-9]*' dv/mutants/waivers.tsv
})
unknown=$(grep -v -e '^KILLED' -e '^$' <<< "$results" | awk '{print $2}' | grep -vxF -f <(echo "${known:-none}") | wc -l)
echo "mutants: $killed killed, $other not killed, $((other - unknown)) of them known issues"
[[ $unknown -eq 0 && $killed -gt 0 ]]
