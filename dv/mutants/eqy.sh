#!/usr/bin/env bash
# Proves with eqy that each mutant whose test is <unit>:eqy leaves its module unchanged. Every instance of
# the module in the SF build is compared after elaboration, with its shipped parameters. A proof that
# fails or does not finish fails the run. Usage: dv/mutants/eqy.sh [unit ...] (default: dv/mutants/units.ci)
set -u
table=dv/mutants/mutants.tsv
build=$(realpath -m "${BUILD:-build}/mutants-eqy")
units=${*:-$(grep -v '^#' dv/mutants/units.ci)}
parallel=${MUTANT_JOBS:-2}
tree=$(pwd)
rm -rf "$build"
mkdir -p "$build/gold"
[[ -n "${FLOW_HOME:-}" ]] || { echo "FLOW_HOME is not set, the ASAP7 macro libraries are needed"; exit 1; }
command -v eqy > /dev/null || { echo "required tool not found: eqy"; exit 1; }

prove_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5
  local work=$build/$id
  local module current indent
  module=$(basename "$file" .sv)
  mkdir -p "$work"
  cp -r "$tree/rtl" "$work/"

  current=$(sed -n "${line}p" "$tree/$file" | sed 's/^\s*//')
  if [[ "$current" != "$old" ]]; then
    line=$(grep -nF -- "$old" "$tree/$file" | cut -d: -f1 |
      awk -v want="$line" '{d = $1 - want; d = d < 0 ? -d : d; if (NR == 1 || d < best) {best = d; hit = $1}} END {print hit}')
    if [[ -z "$line" ]]; then
      echo "GONE     $id $file"
      return
    fi
  fi
  indent=$(sed -n "${line}p" "$tree/$file" | grep -oP '^\s*')
  NEW="$indent$new" LINE=$line perl -i -pe '$_ = "$ENV{NEW}\n" if $. == $ENV{LINE}' "$work/$file"

  # Gold is elaborated once per module, under a lock because two mutants may share it
  (
    flock 9
    [[ -f "$build/gold/$module.count" ]] ||
      TREE=$tree MODULE=$module OUT=$build/gold/$module \
        yosys -q -l "$build/gold/$module.log" -c "$tree/dv/mutants/eqy_prep.tcl" > /dev/null 2>&1
  ) 9> "$build/gold/$module.lock"
  if [[ ! -f "$build/gold/$module.count" ]] ||
    ! TREE=$work MODULE=$module OUT=$work/gate \
      yosys -q -l "$work/gate.log" -c "$tree/dv/mutants/eqy_prep.tcl" > /dev/null 2>&1 ||
    ! cmp -s "$build/gold/$module.count" "$work/gate.count"; then
    echo "NOBUILD  $id $file:$line"
    return
  fi

  # Only ports and registers are matched, so every partition is the logic between registers. The PDR
  # engine closes those at once where the SAT strategy stalls on the wide code and data words.
  local count index failed=0
  count=$(cat "$work/gate.count")
  for ((index = 0; index < count; index++)); do
    {
      printf '[gold]\nread_rtlil %s\n\n' "$build/gold/$module.$index.il"
      printf '[gate]\nread_rtlil %s\n\n' "$work/gate.$index.il"
      printf '[match *]\nnodefault\n'
      cat "$build/gold/$module.$index.match"
      printf '\n[strategy pdr]\nuse sby\nengine abc pdr\n'
    } > "$work/$id-$index.eqy"
    if ! (cd "$work" && timeout 1200 eqy -f -j 2 "$id-$index.eqy" > "eqy-$index.log" 2>&1) ||
      ! grep -q 'DONE (PASS' "$work/eqy-$index.log"; then
      failed=1
      break
    fi
  done
  if [[ $failed -eq 0 ]]; then
    echo "PROVED   $id $file:$line, instances: $count"
  else
    echo "UNPROVED $id $file:$line (see $work/eqy-$index.log)"
  fi
}
export -f prove_one
export build tree

# Waived rows are listed but not run
waived=$(grep -o '^M[0-9]*' dv/mutants/waivers.tsv)
results=$(grep '^M' "$table" | while IFS=$'\t' read -r id file line class old new test; do
  [[ "$test" == *:eqy ]] || continue
  if grep -qx "$id" <<< "$waived"; then
    echo "WAIVED   $id $file:$line" >&2
    continue
  fi
  grep -qw -- "${test%%:*}" <<< "$units" && printf '%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new"
done | xargs -0 -n 5 -P "$parallel" bash -c 'prove_one "$@"' _)
if [[ -z "$results" ]]; then
  echo "mutants-eqy: no row to prove for units: $units"
  exit 0
fi
sort <<< "$results"
proved=$(grep -c '^PROVED' <<< "$results")
other=$(grep -vc -e '^PROVED' -e '^$' <<< "$results")
echo "mutants-eqy: $proved proved equivalent, $other not proved"
[[ $other -eq 0 ]]
