#!/usr/bin/env bash
# Draws mutant lines with shuf across the RTL units and appends them to mutants.tsv.
# Usage: dv/mutants/draw.sh <count> <seed> [file ...]. Half the rows come from control lines.
# Without files the draw covers every source of the SF build. With files it covers only those, which
# must be in a build list and have no row yet, so a later draw adds rows for new units only.
set -eu
count=$1
seed=$2
shift 2
table=dv/mutants/mutants.tsv

if [ $# -eq 0 ]; then
  sources=$(grep -v -e _pkg -e '^#' rtl/wf_sf.f)
else
  sources="$*"
  for file in $sources; do
    [ -f "$file" ] || { echo "draw: $file does not exist"; exit 1; }
    grep -qx -- "$file" rtl/wf_sf.f rtl/wf_md.f || { echo "draw: $file is in no build list"; exit 1; }
    if [ -f "$table" ] && cut -f2 "$table" | grep -qx -- "$file"; then
      echo "draw: $file already has rows"
      exit 1
    fi
  done
fi

# Fault operators: perl pattern, replacement
operators=(
  '==' '!='
  '!=' '=='
  '&&' '||'
  '\|\|' '&&'
  '>=' '>'
  ' < ' ' <= '
  '\+ 1' '- 1'
  "1'b1" "1'b0"
  "1'b0" "1'b1"
  '!(?!=)' ''
  '~' ''
)

random_source() { openssl enc -aes-256-ctr -pass pass:"$1" -nosalt < /dev/zero 2> /dev/null; }

unit_test() {
  case $(basename "$1" .sv) in
    wf_evict*) echo dir_pipe ;;
    wf_atomic*) echo atomic ;;
    wf_io_order*) echo io_order ;;
    wf_dcache_wb*) echo md ;;
    wf_dir_pipe_md*) echo md ;;
    wf_tracker* | wf_trk_*) echo tracker ;;
    wf_dir_* | wf_sram_*) echo dir_pipe ;;
    wf_mem_* | wf_data_buf* | wf_buf_* | wf_rf_*) echo mem_if ;;
    wf_fab_* | wf_ing_* | wf_egr_* | wf_snoop* | wf_snp_* | wf_fifo | wf_rr_arb | wf_credit_cnt) echo fabric ;;
    wf_regs* | wf_ras*) echo regs ;;
    wf_secded_*) echo secded ;;
    wf_atomic* | wf_atm_*) echo atomic ;;
    wf_io_*) echo io_order ;;
    *) echo top ;;
  esac
}

candidates=$(mktemp)
for file in $sources; do
  for ((i = 0; i < ${#operators[@]}; i += 2)); do
    grep -nP -- "${operators[i]}" "$file" | grep -vP '^\d+:\s*(//|assert|assume|cover)' |
      grep -vP '\$|always_ff|localparam|parameter' | cut -d: -f1
  done | sort -nu | while read -r line; do
    class=data
    if sed -n "${line}p" "$file" |
      grep -qP '\bif\b|\bcase\b|valid|ready|state|count|_cnt|credit|grant|pending|busy|stall|full|empty'; then
      class=control
    fi
    printf '%s\t%s\t%s\n' "$file" "$line" "$class"
  done
done > "$candidates"

[ -f "$table" ] || printf 'id\tfile\tline\tclass\told\tnew\ttest\n' > "$table"
next=$(grep -o '^M[0-9]*' "$table" | tr -d M | sort -n | tail -n 1)
next=$((10#${next:-0} + 1))
{
  grep -P '\tcontrol$' "$candidates" | shuf -n $(((count + 1) / 2)) --random-source=<(random_source "$seed-c")
  grep -P '\tdata$' "$candidates" | shuf -n $((count - (count + 1) / 2)) --random-source=<(random_source "$seed-d")
} | while IFS=$'\t' read -r file line class; do
  old=$(sed -n "${line}p" "$file")
  choices=()
  for ((i = 0; i < ${#operators[@]}; i += 2)); do
    grep -qP -- "${operators[i]}" <<< "$old" && choices+=("$i")
  done
  pick=$(printf '%s\n' "${choices[@]}" | shuf -n 1 --random-source=<(random_source "$seed-$file-$line"))
  new=$(PAT="${operators[pick]}" REP="${operators[pick + 1]}" perl -pe 's/$ENV{PAT}/$ENV{REP}/' <<< "$old")
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$file" "$line" "$class" \
    "$(sed 's/^\s*//' <<< "$old")" "$(sed 's/^\s*//' <<< "$new")" "$(unit_test "$file")" >> "$table"
  next=$((next + 1))
done
rm -f "$candidates"
