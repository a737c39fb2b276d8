#!/usr/bin/env bash
# Merges the coverage data left by the last make test, removes the exclusions of waivers.tsv and checks
# the goals: 90% of RTL lines and of RTL branches, and every cover bin of the test plan hit.
# Usage: BUILD=build UNITS='secded fabric ...' dv/coverage/report.sh
set -euo pipefail
build=$(realpath -m "${BUILD:-build}")
out=$build/coverage
waivers=dv/coverage/waivers.tsv
list=dv/tests/tests.list
goal=90
rm -rf "$out"
mkdir -p "$out/norm"

# Inputs: every top-level test of the list that is not skipped, and every unit testbench
declare -A skip
while read -r name variant reason; do
  [[ "$name" == @skip ]] && skip[$variant]=1
done < "$list"
inputs=()
missing=()
while read -r name variant args; do
  [[ -z "$name" || "$name" == \#* || "$name" == @* || -n "${skip[$variant]:-}" ]] && continue
  if [[ -s "$build/top/cov/$name.dat" ]]; then
    inputs+=("$build/top/cov/$name.dat")
  else
    missing+=("$name")
  fi
done < "$list"
for unit in ${UNITS:-}; do
  if [[ -s "$build/unit/$unit/coverage.dat" ]]; then
    inputs+=("$build/unit/$unit/coverage.dat")
  else
    missing+=("unit:$unit")
  fi
done
if [[ ${#missing[@]} -ne 0 ]]; then
  echo "coverage: no data from ${missing[*]}; make test writes it"
  exit 1
fi

# Exclusions: whole files, single source lines found again by their text, and cover bins by name
: > "$out/lines.txt"
: > "$out/bins.txt"
while IFS=$'\t' read -r file line text reason; do
  [[ -z "$file" || "$file" == \#* || "$file" == file ]] && continue
  if [[ -z "$reason" ]]; then
    echo "coverage: exclusion of $file $line has no reason"
    exit 1
  fi
  if [[ "$line" == bin ]]; then
    printf '%s\n' "$text" >> "$out/bins.txt"
    continue
  fi
  found=0
  for path in $file; do
    [[ -f "$path" ]] || continue
    found=1
    if [[ "$line" == '*' ]]; then
      echo "$path *" >> "$out/lines.txt"
      continue
    fi
    current=$(sed -n "${line}p" "$path" | sed 's/^\s*//')
    if [[ "$current" != "$text" ]]; then
      line=$(grep -nF -- "$text" "$path" | cut -d: -f1 |
        awk -v want="$line" '{d = $1 - want; d = d < 0 ? -d : d; if (NR == 1 || d < best) {best = d; hit = $1}} END {print hit}')
    fi
    if [[ -z "$line" ]]; then
      echo "coverage: exclusion of $file no longer matches its line: $text"
      exit 1
    fi
    echo "$path $line" >> "$out/lines.txt"
  done
  if [[ $found -eq 0 ]]; then
    echo "coverage: exclusion names no file: $file"
    exit 1
  fi
done < "$waivers"

# Points are keyed by source location only, so that a line run by a unit testbench and by the top
# level, or by two parameter sets of one module, counts once. Only rtl/ is measured.
for input in "${inputs[@]}"; do
  name=$(basename "$(dirname "$input")")_$(basename "$input")
  awk -v lines="$out/lines.txt" -v bins="$out/bins.txt" '
    BEGIN {
      while ((getline entry < lines) > 0) { split(entry, part, " "); skip[part[1] " " part[2]] = 1 }
      while ((getline pattern < bins) > 0) {
        gsub(/\./, "\\.", pattern); gsub(/\*/, ".*", pattern); binpat[++nbins] = "^" pattern "$"
      }
    }
    /^C / {
      key = substr($0, 4, length($0) - 3); sub(/'"'"' [0-9]+$/, "", key)
      count = $NF
      n = split(key, field, "\001")
      delete value
      for (i = 2; i <= n; i++) { split(field[i], kv, "\002"); value[kv[1]] = kv[2]; order[i] = kv[1] }
      if (value["t"] == "covergroup") {
        for (b = 1; b <= nbins; b++) if (value["h"] ~ binpat[b]) next
        print; next
      }
      if (value["f"] !~ /^rtl\//) next
      if ((value["f"] " *") in skip) next
      if (!("S" in value)) value["S"] = value["l"]
      ranges = split(value["S"], range, ",")
      for (r = 1; r <= ranges; r++) {
        split(range[r], end, "-"); if (!(2 in end)) end[2] = end[1]
        for (l = end[1]; l <= end[2]; l++) if ((value["f"] " " l) in skip) next
        delete end
      }
      unit = value["f"]; sub(/^.*\//, "", unit); sub(/\.sv$/, "", unit)
      value["h"] = unit
      sub(/\/.*$/, "/" unit, value["page"])
      out = ""
      for (i = 2; i <= n; i++) out = out "\001" order[i] "\002" value[order[i]]
      printf "C '"'"'%s'"'"' %s\n", out, count
      next
    }
    { print }
  ' "$input" > "$out/norm/$name"
done
verilator_coverage --write "$out/merged.dat" "$out"/norm/*
rm -rf "$out/norm"
grep -v $'\001t\002covergroup' "$out/merged.dat" > "$out/rtl.dat"
{ grep '^#' "$out/merged.dat"; grep $'\001t\002covergroup' "$out/merged.dat" || true; } > "$out/bins.dat"
verilator_coverage --annotate "$out/annotated" "$out/rtl.dat" > /dev/null
verilator_coverage --write-info "$out/rtl.info" "$out/rtl.dat"

# Per file and total
verilator_coverage --report summary,hier "$out/rtl.dat" > "$out/rtl_report.txt"
awk '
  /^Coverage Summary:/ { section = "total"; next }
  /^Hierarchy Coverage Summary:/ { section = "hier"; next }
  /^Design Unit Coverage Summary:/ { section = "unit"; next }
  section == "hier" { next }
  /^ +(line|branch) +:/ {
    kind = $1; ratio = $0; sub(/^.*\( */, "", ratio); sub(/\).*$/, "", ratio); split(ratio, hc, "/")
    who = section == "total" ? "total" : current
    hit[who, kind] = hc[1] + 0; all[who, kind] = hc[2] + 0
    if (!(who in seen)) { seen[who] = 1; names[++count] = who }
    next
  }
  section == "unit" && /^  [^ ]/ { current = $1 }
  function cell(who, kind) {
    if (all[who, kind] == 0) return sprintf("%18s", "-")
    return sprintf("%6.1f%% %5d/%-5d", 100 * hit[who, kind] / all[who, kind], hit[who, kind], all[who, kind])
  }
  END {
    printf "%-22s %18s  %18s\n", "file", "lines", "branches"
    for (i = 1; i <= count; i++) if (names[i] != "total") printf "%-22s %s  %s\n", "rtl/" names[i] ".sv", cell(names[i], "line"), cell(names[i], "branch")
    printf "%-22s %s  %s\n", "total", cell("total", "line"), cell("total", "branch")
  }
' "$out/rtl_report.txt" | tee "$out/summary.txt"

# The largest blocks never run, by the number of source lines behind the point
awk '
  /^C / && $NF == 0 {
    key = $0; file = key; sub(/^.*\001f\002/, "", file); sub(/\001.*$/, "", file)
    line = key; sub(/^.*\001l\002/, "", line); sub(/\001.*$/, "", line)
    span = key; if (span !~ /\001S\002/) next
    sub(/^.*\001S\002/, "", span); sub(/\001.*$/, "", span); sub(/'"'"'.*$/, "", span)
    size = 0; n = split(span, range, ",")
    for (i = 1; i <= n; i++) { m = split(range[i], end, "-"); size += m == 2 ? end[2] - end[1] + 1 : 1 }
    printf "%5d  %s:%s\n", size, file, line
  }
' "$out/rtl.dat" | sort -k1,1nr -k2 | uniq > "$out/uncovered.txt"
echo "largest blocks not run (source lines, file:line); all of them in $out/uncovered.txt"
head -15 "$out/uncovered.txt"

# Cover bins of the test plan
verilator_coverage --report summary "$out/bins.dat" > "$out/bins_report.txt"
awk '/^C / && $NF == 0 { name = $0; sub(/^.*\001h\002/, "", name); sub(/[\001'"'"'].*$/, "", name); print name }' \
  "$out/bins.dat" | sort > "$out/holes.txt"
bins_ratio=$(grep -m1 'covergroup *:' "$out/bins_report.txt" | sed 's/^.*( *//; s/).*$//; s/ //g' || true)
echo "cover bins hit: $bins_ratio, $(wc -l < "$out/holes.txt") not hit and not excluded (listed in $out/holes.txt)"
awk -F. '{print $1 "." $2}' "$out/holes.txt" | sort | uniq -c | sed 's/^/  /'

# Goals
status=0
for kind in lines branches; do
  read -r hit all < <(awk -v kind="$kind" '$1 == "total" { split(kind == "lines" ? $3 : $5, hc, "/"); print hc[1], hc[2] }' "$out/summary.txt")
  if [[ -z "$all" || "$all" -eq 0 || $((hit * 100)) -lt $((goal * all)) ]]; then
    echo "coverage: RTL $kind below $goal%"
    status=1
  fi
done
if [[ -z "$bins_ratio" ]]; then
  echo "coverage: the data holds no cover bins"
  status=1
elif [[ -s "$out/holes.txt" ]]; then
  # bins not hit fail the goal unless the README lists them as a known issue, as run_tests.sh does
  # for a failing test
  if sed -n '/^## Known issues/,/^## /p' README.md | grep -q '`cover_bins`'; then
    echo "coverage: cover bins of the test plan not hit, listed in the README's known issues"
  else
    echo "coverage: cover bins of the test plan not hit"
    status=1
  fi
fi
[[ $status -eq 0 ]] && echo "coverage: goals met"
exit $status
